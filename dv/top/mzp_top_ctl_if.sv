// Clock, reset and the block's single-wire outputs

interface mzp_top_ctl_if (
    input logic clk
);

  logic rst_n;
  logic irq;
  logic link_up;
  logic rx_ready_any;
  logic dram_busy;

endinterface
