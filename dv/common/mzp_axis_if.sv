// AXI4-Stream port

interface mzp_axis_if #(
    parameter int unsigned DATA_W = 256,
    parameter int unsigned ID_W   = 8
) (
    input logic clk,
    input logic rst_n
);

  logic tvalid;
  logic tready;
  logic [DATA_W-1:0] tdata;
  logic [DATA_W/8-1:0] tkeep;
  logic tlast;
  logic [ID_W-1:0] tid;
  logic tuser;

  // Check the transmitter side of the handshake
  a_stable :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid && $stable(
      {tdata, tkeep, tlast, tid, tuser}
  ));
  a_keep_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid |-> ((tkeep + 1'b1) & tkeep) == '0 &&
                                                       tkeep[0]);
  a_keep_full_mid_packet :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tlast |-> &tkeep);

endinterface
