// Line scheduler best-effort hold of a shaped interface

module mzp_linesched_behold #(
    parameter mzp_pkg::mzp_cfg_t CFG = mzp_pkg::MZP_CFG_DEFAULT,
    parameter type deq_rsp_t = mzp_pkg::mzp_deq_rsp_t,
    parameter int unsigned MAX_PENDING = 5,
    localparam int unsigned NUM_IF = CFG.num_if,
    localparam int unsigned IF_IDX_W = (NUM_IF > 1) ? $clog2(NUM_IF) : 1
) (
    input logic clk,
    input logic rst_n,

    // Turn of the current interface
    input logic                                     turn_start,
    input logic [                     IF_IDX_W-1:0] turn_iface,
    input logic [                     IF_IDX_W-1:0] cur_if,
    input logic [mzp_linesched_pkg::OVERHEAD_W-1:0] overhead,

    // Best-effort packets sent and returned
    input logic     serve,
    input logic     rsp_be,
    input logic     rsp_good,
    input deq_rsp_t rsp,

    // Tokens of the current interface
    input  logic                                         shaped,
    input  logic signed [mzp_linesched_pkg::TOKEN_W-1:0] tokens,
    output logic                                         hold
);

  import mzp_pkg::*;
  import mzp_linesched_pkg::*;

  localparam int unsigned PENDING_W = 3;

  logic [PENDING_W-1:0] be_pending;
  logic [PENDING_W-1:0] be_pending_next;
  logic [LEN_W-1:0] be_len_est;
  logic be_len_seen;
  logic [NUM_IF-1:0][LEN_W-1:0] be_len_max;
  logic [NUM_IF-1:0] be_len_known;
  logic [LEN_W-1:0] be_len_next;
  logic [LEN_W-1:0] be_len_store;
  logic be_head_valid;
  logic [LEN_W-1:0] be_head_len;
  logic [PENDING_W+LEN_W:0] be_need;

  // Hold a shaped interface's next decision while its bucket cannot pay for the best-effort
  // packets still uncharged, each taken at the longest one the interface has returned or been
  // told of as the next head of a queue. Without this the dequeues in flight leave together and
  // the interface runs three packets ahead of its rate. A shorter estimate, such as the last
  // returned length, falls short whenever a long packet follows short ones. The next head's
  // length is stored a cycle after its response and counts from the cycle after that, which keeps
  // a second comparison off the path into the hold.
  assign be_pending_next = be_pending + PENDING_W'(serve) - PENDING_W'(rsp_be);
  always_comb begin
    be_len_next = be_len_est;
    if (turn_start) begin
      be_len_next = be_len_known[turn_iface] ? be_len_max[turn_iface] : LEN_W'(MAX_PKT_BYTES);
    end else if (rsp_be && rsp_good && (!be_len_seen || rsp.desc.len > be_len_est)) begin
      be_len_next = rsp.desc.len;
    end
    be_len_store = be_len_next;
    if (!turn_start && be_head_valid && ((!be_len_seen && !(rsp_be && rsp_good)) ||
                                         be_head_len > be_len_next)) begin
      be_len_store = be_head_len;
    end
  end
  assign be_need = (PENDING_W + LEN_W + 1)'(be_pending_next) *
      (PENDING_W + LEN_W + 1)'((LEN_W + 1)'(be_len_next) + (LEN_W + 1)'(overhead));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      be_pending <= '0;
      be_len_est <= '0;
      be_len_seen <= 1'b0;
      be_len_max <= '0;
      be_len_known <= '0;
      be_head_valid <= 1'b0;
      be_head_len <= '0;
      hold <= 1'b0;
    end else begin
      be_head_valid <= rsp_be && rsp_good && rsp.next_valid;
      be_head_len <= rsp.next_len;
      be_pending <= be_pending_next;
      be_len_est <= be_len_store;
      if (turn_start) begin
        be_len_seen <= be_len_known[turn_iface];
      end else if ((rsp_be && rsp_good) || be_head_valid) begin
        be_len_seen <= 1'b1;
        be_len_max[cur_if] <= be_len_store;
        be_len_known[cur_if] <= 1'b1;
      end
      hold <= shaped && (be_pending_next != '0) && ((tokens >>> TOKEN_FRAC) < $signed(
          TOKEN_W'(be_need)
      ));
    end
  end

  // Fields of the response that the hold does not read
  logic unused;
  assign unused = ^rsp;

  // Assertions
  a_pending_bounds :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(be_pending) <= MAX_PENDING);

endmodule
