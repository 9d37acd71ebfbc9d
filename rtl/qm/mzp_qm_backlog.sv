// Queue manager VOQ byte backlog

module mzp_qm_backlog
  import mzp_qm_pkg::*;
#(
    parameter int unsigned QAW   = 8,
    parameter int unsigned VOQ_W = 7
) (
    input logic clk,
    input logic rst_n,

    // Arrival into a VOQ at C, with the occupancy after it
    input logic                 ce_voq,
    input logic [      QAW-1:0] ce_q,
    input logic [QM_BYTE_W-1:0] ce_occ_bytes,

    // Departure from a VOQ at C, with both byte totals after it
    input logic                 cd_voq,
    input logic [      QAW-1:0] cd_q,
    input logic [QM_BYTE_W-1:0] cd_in_bytes,
    input logic [QM_BYTE_W-1:0] cd_out_bytes,
    input logic                 cd_flush,

    // Byte backlog after a change, lane 1 newer than lane 0
    output logic [QM_BACKLOG_LANES-1:0]                   backlog_valid,
    output logic [QM_BACKLOG_LANES-1:0][       VOQ_W-1:0] backlog_voq,
    output logic [QM_BACKLOG_LANES-1:0][QM_BACKLOG_W-1:0] backlog_bytes
);

  localparam int unsigned LANE_ENQ = 0;
  localparam int unsigned LANE_DEQ = 1;

  // Changes registered from C
  logic                 s_enq;
  logic [      QAW-1:0] s_enq_q;
  logic [QM_BYTE_W-1:0] s_enq_bytes;
  logic                 s_deq;
  logic [      QAW-1:0] s_deq_q;
  logic [QM_BYTE_W-1:0] s_deq_in;
  logic [QM_BYTE_W-1:0] s_deq_out;
  logic                 s_deq_flush;

  // Queue flushed by the slot before
  logic                 s_flush;
  logic [      QAW-1:0] s_flush_q;

  logic [QM_BYTE_W-1:0] s_deq_bytes;
  logic                 s_enq_zero;
  logic                 s_deq_zero;

  // Clamp a byte total to the reported width
  function automatic logic [QM_BACKLOG_W-1:0] saturate(logic [QM_BYTE_W-1:0] bytes);
    if (bytes[QM_BYTE_W-1:QM_BACKLOG_W] != '0) return '1;
    return bytes[QM_BACKLOG_W-1:0];
  endfunction

  // Register the changes at C
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_enq <= 1'b0;
      s_enq_q <= '0;
      s_enq_bytes <= '0;
      s_deq <= 1'b0;
      s_deq_q <= '0;
      s_deq_in <= '0;
      s_deq_out <= '0;
      s_deq_flush <= 1'b0;
      s_flush <= 1'b0;
      s_flush_q <= '0;
    end else begin
      s_enq <= ce_voq;
      s_enq_q <= ce_q;
      s_enq_bytes <= ce_occ_bytes;
      s_deq <= cd_voq;
      s_deq_q <= cd_q;
      s_deq_in <= cd_in_bytes;
      s_deq_out <= cd_out_bytes;
      s_deq_flush <= cd_flush;
      s_flush <= s_deq && s_deq_flush;
      s_flush_q <= s_deq_q;
    end
  end

  // A flush empties its queue at the end of the next slot, and that slot's arrival was counted
  // before the flush was known. Report zero for the flushed queue in both slots.
  always_comb begin
    s_deq_bytes = s_deq_in - s_deq_out;
    s_enq_zero  = s_flush && (s_flush_q == s_enq_q);
    s_deq_zero  = s_deq_flush || (s_flush && (s_flush_q == s_deq_q));
  end

  // Register the reports
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      backlog_valid <= '0;
      backlog_voq   <= '0;
      backlog_bytes <= '0;
    end else begin
      backlog_valid[LANE_ENQ] <= s_enq;
      backlog_voq[LANE_ENQ]   <= VOQ_W'(s_enq_q);
      backlog_bytes[LANE_ENQ] <= s_enq_zero ? '0 : saturate(s_enq_bytes);
      backlog_valid[LANE_DEQ] <= s_deq;
      backlog_voq[LANE_DEQ]   <= VOQ_W'(s_deq_q);
      backlog_bytes[LANE_DEQ] <= s_deq_zero ? '0 : saturate(s_deq_bytes);
    end
  end

  // Assertions
  a_voq_range_enq :
  assert property (@(posedge clk) disable iff (!rst_n) ce_voq |-> ((ce_q >> VOQ_W) == '0));
  a_voq_range_deq :
  assert property (@(posedge clk) disable iff (!rst_n) cd_voq |-> ((cd_q >> VOQ_W) == '0));

endmodule
