// AXI4-Lite control port

interface mzp_axil_if (
    input logic clk,
    input logic rst_n
);

  import mzp_pkg::*;

  logic [CSR_ADDR_W-1:0] awaddr;
  logic awvalid;
  logic awready;
  logic [CSR_DATA_W-1:0] wdata;
  logic [3:0] wstrb;
  logic wvalid;
  logic wready;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [CSR_ADDR_W-1:0] araddr;
  logic arvalid;
  logic arready;
  logic [CSR_DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic rvalid;
  logic rready;

  // Check the slave side of the responses
  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(
      bresp
  ));
  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable(
      {rdata, rresp}
  ));
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {awready, wready, bvalid, arready, rvalid}
  ));

endinterface
