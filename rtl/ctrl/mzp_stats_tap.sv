// Statistics taps on the ports

module mzp_stats_tap #(
    parameter type upd_t = mzp_stats_pkg::mzp_stat_upd_t
) (
    input logic clk,
    input logic rst_n,

    // Line ports
    input logic                            line_rx_tvalid,
    input logic                            line_rx_tready,
    input logic [mzp_pkg::LINE_KEEP_W-1:0] line_rx_tkeep,
    input logic                            line_rx_tlast,
    input logic [       mzp_pkg::IF_W-1:0] line_rx_tid,
    input logic                            line_tx_tvalid,
    input logic                            line_tx_tready,
    input logic [mzp_pkg::LINE_KEEP_W-1:0] line_tx_tkeep,
    input logic                            line_tx_tlast,
    input logic [       mzp_pkg::IF_W-1:0] line_tx_tid,

    // Fabric ports
    input logic                           fab_rx_valid,
    input logic [mzp_pkg::CELL_HDR_W-1:0] fab_rx_hdr,
    input logic                           fab_tx_valid,
    input logic [mzp_pkg::CELL_HDR_W-1:0] fab_tx_hdr,

    // Processor ports
    input logic                            proc_rx_tvalid,
    input logic                            proc_rx_tready,
    input logic [mzp_pkg::PROC_KEEP_W-1:0] proc_rx_tkeep,
    input logic                            proc_rx_tlast,
    input logic                            proc_tx_tvalid,
    input logic                            proc_tx_tready,
    input logic [mzp_pkg::PROC_KEEP_W-1:0] proc_tx_tkeep,
    input logic                            proc_tx_tlast,

    output logic [mzp_stats_pkg::NUM_TAPS-1:0] upd_valid,
    output upd_t [mzp_stats_pkg::NUM_TAPS-1:0] upd
);

  import mzp_pkg::*;
  import mzp_stats_pkg::*;

  localparam int unsigned BYTES_W = STAT_BYTES_W;

  logic line_rx_beat;
  logic line_tx_beat;
  logic proc_rx_beat;
  logic proc_tx_beat;
  mzp_cell_hdr_t rx_hdr;
  mzp_cell_hdr_t tx_hdr;
  logic [BYTES_W-1:0] line_tx_sum;
  logic [BYTES_W-1:0] proc_rx_sum;
  logic [BYTES_W-1:0] proc_tx_sum;
  logic [BYTES_W-1:0] line_tx_total;
  logic [BYTES_W-1:0] proc_rx_total;
  logic [BYTES_W-1:0] proc_tx_total;

  // Add a beat's bytes, stopping at the largest count
  function automatic logic [BYTES_W-1:0] add_bytes(logic [BYTES_W-1:0] sum, logic [6:0] beat);
    logic [BYTES_W:0] total;
    total = {1'b0, sum} + (BYTES_W + 1)'(beat);
    return total[BYTES_W] ? '1 : total[BYTES_W-1:0];
  endfunction

  assign line_rx_beat = line_rx_tvalid && line_rx_tready;
  assign line_tx_beat = line_tx_tvalid && line_tx_tready;
  assign proc_rx_beat = proc_rx_tvalid && proc_rx_tready;
  assign proc_tx_beat = proc_tx_tvalid && proc_tx_tready;
  assign rx_hdr = fab_rx_hdr;
  assign tx_hdr = fab_tx_hdr;

  assign line_tx_total = add_bytes(line_tx_sum, 7'($countones(line_tx_tkeep)));
  assign proc_rx_total = add_bytes(proc_rx_sum, 7'($countones(proc_rx_tkeep)));
  assign proc_tx_total = add_bytes(proc_tx_sum, 7'($countones(proc_tx_tkeep)));

  // Sum the packets of the streams that never interleave
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_tx_sum <= '0;
      proc_rx_sum <= '0;
      proc_tx_sum <= '0;
    end else begin
      if (line_tx_beat) line_tx_sum <= line_tx_tlast ? '0 : line_tx_total;
      if (proc_rx_beat) proc_rx_sum <= proc_rx_tlast ? '0 : proc_rx_total;
      if (proc_tx_beat) proc_tx_sum <= proc_tx_tlast ? '0 : proc_tx_total;
    end
  end

  // Count line receive beats one by one, because interfaces interleave there
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_valid <= '0;
      upd       <= '0;
    end else begin
      upd_valid[TAP_LINE_RX] <= line_rx_beat;
      upd[TAP_LINE_RX] <= '{
          index: STAT_LINE_RX + STAT_INDEX_W'(line_rx_tid),
          count: line_rx_tlast,
          bytes: BYTES_W'($countones(line_rx_tkeep))
      };

      upd_valid[TAP_LINE_TX] <= line_tx_beat && line_tx_tlast;
      upd[TAP_LINE_TX] <= '{
          index: STAT_LINE_TX + STAT_INDEX_W'(line_tx_tid),
          count: 1'b1,
          bytes: line_tx_total
      };

      upd_valid[TAP_FAB_RX] <= fab_rx_valid;
      upd[TAP_FAB_RX] <= '{
          index: STAT_FAB_RX + STAT_INDEX_W'(rx_hdr.src),
          count: 1'b1,
          bytes: BYTES_W'(CELL_BYTES)
      };

      upd_valid[TAP_FAB_TX] <= fab_tx_valid;
      upd[TAP_FAB_TX] <= '{
          index: STAT_FAB_TX + STAT_INDEX_W'(tx_hdr.dst),
          count: 1'b1,
          bytes: BYTES_W'(CELL_BYTES)
      };

      upd_valid[TAP_PROC_RX] <= proc_rx_beat && proc_rx_tlast;
      upd[TAP_PROC_RX] <= '{index: STAT_PROC_RX, count: 1'b1, bytes: proc_rx_total};

      upd_valid[TAP_PROC_TX] <= proc_tx_beat && proc_tx_tlast;
      upd[TAP_PROC_TX] <= '{index: STAT_PROC_TX, count: 1'b1, bytes: proc_tx_total};
    end
  end

  // Assertions
  a_taps_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(upd_valid));

endmodule
