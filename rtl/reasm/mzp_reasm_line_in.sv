// Line input FIFO and issue stage

module mzp_reasm_line_in #(
    parameter int unsigned NUM_CTX = 256,
    parameter int unsigned IN_DEPTH = 4,
    localparam int unsigned AW = (NUM_CTX > 1) ? $clog2(NUM_CTX) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic run,

    // Beats in
    input  logic                           in_valid,
    output logic                           in_ready,
    input  mzp_reasm_pkg::mzp_reasm_beat_t in_beat,

    // Time-out checks from the scan
    input  logic          tmo_valid,
    input  logic [AW-1:0] tmo_ctx,
    output logic          tmo_done,

    // Context stage, which stalls to replay from the oldest beat not done
    input logic stall,
    input logic s1_done,

    // Context read and the beat or check at the context stage
    output logic                                    issue,
    output logic                           [AW-1:0] issue_ctx,
    output logic                                    s1_valid,
    output logic                                    s1_tmo,
    output logic                           [AW-1:0] s1_ctx,
    output mzp_reasm_pkg::mzp_reasm_beat_t          s1_beat
);

  import mzp_reasm_pkg::*;

  localparam int unsigned IPW = $clog2(IN_DEPTH);

  mzp_reasm_beat_t in_mem[IN_DEPTH];
  logic [IPW:0] in_wr_ptr;
  logic [IPW:0] in_issue_ptr;
  logic [IPW:0] in_commit_ptr;
  logic [IPW:0] in_count;
  logic in_push;
  logic tmo_inflight;
  logic issue_tmo;
  logic issue_beat;
  logic s0_valid;
  logic s0_tmo;
  logic [AW-1:0] s0_ctx;
  mzp_reasm_beat_t s0_beat;

  // Store arriving beats
  assign in_count = in_wr_ptr - in_commit_ptr;
  assign in_ready = run && (in_count < (IPW + 1)'(IN_DEPTH));
  assign in_push  = in_valid && in_ready;

  always_ff @(posedge clk) begin
    if (in_push) in_mem[in_wr_ptr[IPW-1:0]] <= in_beat;
  end

  // Issue a time-out check ahead of the next beat
  assign issue_tmo = run && tmo_valid && !tmo_inflight;
  assign issue_beat = run && !issue_tmo && (in_issue_ptr != in_wr_ptr);
  assign issue = issue_tmo || issue_beat;
  assign issue_ctx = issue_tmo ? tmo_ctx : AW'(in_mem[in_issue_ptr[IPW-1:0]].ctx);

  // Replay from the committed entry after a stall
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_wr_ptr <= '0;
      in_issue_ptr <= '0;
      in_commit_ptr <= '0;
      s0_valid <= 1'b0;
      s0_tmo <= 1'b0;
      s0_ctx <= '0;
      s1_valid <= 1'b0;
      s1_tmo <= 1'b0;
      s1_ctx <= '0;
    end else begin
      if (in_push) in_wr_ptr <= in_wr_ptr + 1'b1;
      if (s1_done && !s1_tmo) in_commit_ptr <= in_commit_ptr + 1'b1;
      if (stall) begin
        in_issue_ptr <= in_commit_ptr;
      end else if (issue_beat) begin
        in_issue_ptr <= in_issue_ptr + 1'b1;
      end
      s0_valid <= issue && !stall;
      s0_tmo   <= issue_tmo;
      s0_ctx   <= issue_ctx;
      s1_valid <= s0_valid && !stall;
      s1_tmo   <= s0_tmo;
      s1_ctx   <= s0_ctx;
    end
  end

  always_ff @(posedge clk) begin
    s0_beat <= in_mem[in_issue_ptr[IPW-1:0]];
    s1_beat <= s0_beat;
  end

  // Track the time-out check in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tmo_inflight <= 1'b0;
    end else begin
      if (issue_tmo && !stall) tmo_inflight <= 1'b1;
      if ((s1_valid && s1_tmo) || (s0_valid && s0_tmo && stall)) tmo_inflight <= 1'b0;
    end
  end

  assign tmo_done = s1_done && s1_tmo;

  // Assertions
  a_in_ready_run :
  assert property (@(posedge clk) disable iff (!rst_n) !run |-> !in_ready);
  a_commit_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      s1_valid && !s1_tmo |-> in_commit_ptr != in_wr_ptr);

endmodule
