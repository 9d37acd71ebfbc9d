// Fabric cell port, both directions

interface mzp_fab_if (
    input logic clk,
    input logic rst_n
);

  import mzp_pkg::*;

  // Cells into the block
  logic rx_valid;
  logic [CELL_HDR_W-1:0] rx_hdr;
  logic [CELL_DATA_W-1:0] rx_data;
  logic rx_credit;

  // Cells out of the block
  logic tx_valid;
  logic [CELL_HDR_W-1:0] tx_hdr;
  logic [CELL_DATA_W-1:0] tx_data;
  logic tx_credit_valid;
  logic [PORT_W-1:0] tx_credit_dst;
  logic link_up;

  a_no_credit_link_down :
  assert property (@(posedge clk) !link_up |-> !rx_credit);
  a_no_cell_link_down :
  assert property (@(posedge clk) !link_up |-> !tx_valid);
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({rx_credit, tx_valid, link_up}));

endinterface
