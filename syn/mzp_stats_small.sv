// Statistics engine at the reduced layout size

module mzp_stats_small
  import mzp_pkg::*;
#(
    localparam int unsigned NUM_SRC = mzp_stats_pkg::NUM_TAPS,
    localparam int unsigned NUM_EVT = mzp_stats_pkg::NUM_EVT
) (
    input logic clk,
    input logic rst_n,

    input  logic                                         run,
    input  mzp_ram_ctl_t                                 ram_ctl,
    output mzp_ram_err_t [mzp_stats_pkg::STAT_BANKS-1:0] ram_err,
    output logic                                         init_done,
    input  mzp_csr_req_t                                 csr_req,
    output mzp_csr_rsp_t                                 csr_rsp,
    output logic         [                  NUM_IRQ-1:0] irq_evt,

    // Counter updates, one per source and cycle, never held back
    input logic                         [NUM_SRC-1:0] upd_valid,
    input mzp_stats_pkg::mzp_stat_upd_t [NUM_SRC-1:0] upd,

    // Unit counter events, one per counter and cycle, never held back
    input mzp_stat_evt_t [NUM_EVT-1:0] evt
);

  logic unit_rst_n;

  // Synchronize the reset as the top does, so that layout times the reset tree of the unit
  mzp_rst_sync u_rst_sync (
      .clk        (clk),
      .rst_n_async(rst_n),
      .rst_n      (unit_rst_n)
  );

  mzp_stats #() u_stats (
      .clk      (clk),
      .rst_n    (unit_rst_n),
      .run      (run),
      .ram_ctl  (ram_ctl),
      .ram_err  (ram_err),
      .init_done(init_done),
      .csr_req  (csr_req),
      .csr_rsp  (csr_rsp),
      .irq_evt  (irq_evt),
      .upd_valid(upd_valid),
      .upd      (upd),
      .evt      (evt)
  );

endmodule
