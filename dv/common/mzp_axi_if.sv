// AXI4 DRAM channel

interface mzp_axi_if (
    input logic clk,
    input logic rst_n
);

  import mzp_pkg::*;

  logic [MEM_ID_W-1:0] awid;
  logic [MEM_ADDR_W-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awvalid;
  logic awready;
  logic [MEM_DATA_W-1:0] wdata;
  logic [MEM_STRB_W-1:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [MEM_ID_W-1:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [MEM_ID_W-1:0] arid;
  logic [MEM_ADDR_W-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arvalid;
  logic arready;
  logic [MEM_ID_W-1:0] rid;
  logic [MEM_DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;

  // Check the master side of every handshake
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      {arid, araddr, arlen, arsize, arburst}
  ));
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      {awid, awaddr, awlen, awsize, awburst}
  ));
  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb, wlast}
  ));
  a_master_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {awvalid, wvalid, arvalid, bready, rready}
  ));

endinterface
