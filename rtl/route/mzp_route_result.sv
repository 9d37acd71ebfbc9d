// Route lookup result stage

module mzp_route_result #(
    parameter mzp_pkg::mzp_cfg_t CFG = mzp_pkg::MZP_CFG_DEFAULT,
    parameter type rsp_t = mzp_pkg::mzp_route_rsp_t,
    parameter type result_t = mzp_pkg::mzp_route_result_t,
    parameter int unsigned RAM_ID = mzp_pkg::RAMID_ROUTE_BASE + 8,
    parameter int unsigned WALKS = 24,
    parameter int unsigned WALK_W = 5,
    parameter int unsigned PTR_W = 16,
    parameter int unsigned NUM_BANKS = 6,
    parameter int unsigned RSP_DEPTH = 6,
    localparam int unsigned RESULT_WORDS = CFG.route_node_words,
    localparam int unsigned RESULT_AW = (RESULT_WORDS > 1) ? $clog2(RESULT_WORDS) : 1,
    localparam int unsigned RESULT_W = $bits(result_t)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  mzp_pkg::mzp_ram_ctl_t ram_ctl,
    output mzp_pkg::mzp_ram_err_t ram_err,
    output logic                  init_done,

    // Walk slot taken by a new lookup
    input logic                      alloc_valid,
    input logic [        WALK_W-1:0] alloc_id,
    input logic [mzp_pkg::TAG_W-1:0] alloc_tag,

    // Walks that end at the root
    input logic              root_leave,
    input logic [WALK_W-1:0] root_id,
    input logic              root_hit,
    input logic              root_err,
    input logic [ PTR_W-1:0] root_best,

    // Walks that leave the rotation
    input logic [NUM_BANKS-1:0]             leave_valid,
    input logic [NUM_BANKS-1:0][WALK_W-1:0] leave_id,
    input logic [NUM_BANKS-1:0]             leave_hit,
    input logic [NUM_BANKS-1:0][ PTR_W-1:0] leave_best,
    input logic [NUM_BANKS-1:0]             leave_err,

    // Window access to the result memory
    output logic                    pick_waiting,
    input  logic                    win_grant,
    input  logic                    win_we,
    input  logic    [RESULT_AW-1:0] win_addr,
    input  logic    [ RESULT_W-1:0] win_wdata,
    output result_t                 ram_rdata,
    output logic                    ram_uncorr,

    // Finished lookups
    output logic [WALKS-1:0] release_walk,
    output logic             lookup_done,
    output logic             lookup_hit,
    output logic             lookup_err,
    output logic             corrected,
    output logic             rsp_valid,
    input  logic             rsp_ready,
    output rsp_t             rsp
);

  import mzp_pkg::*;

  typedef struct packed {
    logic              valid;
    logic [WALK_W-1:0] id;
    logic              hit;
    logic              err;
  } result_walk_t;

  typedef struct packed {
    logic              valid;
    logic [WALK_W-1:0] id;
    logic              hit;
    logic              err;
    logic              uncorr;
    result_t           result;
  } result_data_t;

  logic [WALKS-1:0][TAG_W-1:0] tag_table;
  logic [WALKS-1:0] pend_valid;
  logic [WALKS-1:0] pend_hit;
  logic [WALKS-1:0] pend_err;
  logic [WALKS-1:0][PTR_W-1:0] pend_best;
  logic [WALK_W-1:0] rr_ptr;
  logic [WALK_W-1:0] pick_id;
  logic pick_any;
  logic pick_go;
  logic pick_bad;
  logic result_room;
  logic result_rd;
  logic [RESULT_AW-1:0] result_addr;
  result_walk_t result_q;
  result_walk_t result_code_q;
  result_data_t result_data_q;
  logic result_rvalid;
  logic result_corr;
  rsp_t rsp_in;
  logic rsp_push;
  logic rsp_in_ready;
  logic [$clog2(RSP_DEPTH+1)-1:0] rsp_count;

  // Remember the tag of each walk slot
  always_ff @(posedge clk) begin
    if (alloc_valid) tag_table[alloc_id] <= alloc_tag;
  end

  // Park finished walks by slot until the result memory takes them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_valid <= '0;
      pend_hit   <= '0;
      pend_err   <= '0;
      pend_best  <= '0;
    end else begin
      if (pick_go) pend_valid[pick_id] <= 1'b0;
      if (root_leave) begin
        pend_valid[root_id] <= 1'b1;
        pend_hit[root_id]   <= root_hit;
        pend_err[root_id]   <= root_err;
        pend_best[root_id]  <= root_best;
      end
      for (int unsigned s = 0; s < NUM_BANKS; s++) begin
        if (leave_valid[s]) begin
          pend_valid[leave_id[s]] <= 1'b1;
          pend_hit[leave_id[s]]   <= leave_hit[s] && !leave_err[s];
          pend_err[leave_id[s]]   <= leave_err[s];
          pend_best[leave_id[s]]  <= leave_best[s];
        end
      end
    end
  end

  // Pick parked walks round robin
  always_comb begin
    pick_any = 1'b0;
    pick_id  = '0;
    for (int i = 2 * WALKS - 1; i >= 0; i--) begin
      if (pend_valid[i%WALKS] && (i >= int'(rr_ptr))) begin
        pick_any = 1'b1;
        pick_id  = WALK_W'(i % WALKS);
      end
    end
  end

  assign result_room = (32'(rsp_count) + 32'(result_q.valid) + 32'(result_code_q.valid) +
      32'(result_data_q.valid)) < RSP_DEPTH;
  assign pick_waiting = pick_any && result_room;
  assign pick_go = pick_waiting && !win_grant;
  assign result_addr = win_grant ? win_addr : RESULT_AW'(pend_best[pick_id]);
  assign pick_bad = pend_hit[pick_id] && (32'(pend_best[pick_id]) >= RESULT_WORDS);
  assign result_rd = (pick_go && pend_hit[pick_id] && !pend_err[pick_id] && !pick_bad) || win_grant;

  mzp_ram_sp #(
      .DATA_W  (RESULT_W),
      .DEPTH   (RESULT_WORDS),
      .RAM_ID  (RAM_ID),
      .READ_REG(1'b1)
  ) u_result (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (result_rd),
      .we         (win_grant && win_we),
      .addr       (result_addr),
      .wdata      (win_wdata),
      .rvalid     (result_rvalid),
      .rdata      (ram_rdata),
      .rerr_corr  (result_corr),
      .rerr_uncorr(ram_uncorr),
      .ctl        (ram_ctl),
      .err        (ram_err),
      .init_done  (init_done)
  );

  // Follow the result read through the macro and the codeword register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_q      <= '0;
      result_code_q <= '0;
      rr_ptr        <= '0;
    end else begin
      result_q.valid <= pick_go;
      if (pick_go) begin
        result_q.id  <= pick_id;
        result_q.hit <= pend_hit[pick_id] && !pend_err[pick_id] && !pick_bad;
        result_q.err <= pend_err[pick_id] || pick_bad;
        rr_ptr       <= (32'(pick_id) == WALKS - 1) ? '0 : pick_id + 1'b1;
      end
      result_code_q.valid <= result_q.valid;
      if (result_q.valid) begin
        result_code_q.id  <= result_q.id;
        result_code_q.hit <= result_q.hit;
        result_code_q.err <= result_q.err;
      end
    end
  end

  // Register the decoded result word before it is used
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_data_q <= '0;
    end else begin
      result_data_q.valid <= result_code_q.valid;
      if (result_code_q.valid) begin
        result_data_q.id     <= result_code_q.id;
        result_data_q.hit    <= result_code_q.hit;
        result_data_q.err    <= result_code_q.err;
        result_data_q.uncorr <= result_code_q.hit && ram_uncorr;
        result_data_q.result <= ram_rdata;
      end
    end
  end

  assign corrected = result_code_q.valid && result_code_q.hit && result_corr;

  // Form the response and free the walk slot
  always_comb begin
    rsp_in = '0;
    rsp_in.tag = tag_table[result_data_q.id];
    rsp_in.err = result_data_q.err || (result_data_q.hit && result_data_q.uncorr);
    rsp_in.hit = result_data_q.hit && !result_data_q.uncorr;
    if (result_data_q.hit && !result_data_q.uncorr) rsp_in.result = result_data_q.result;
  end

  assign rsp_push = result_data_q.valid;
  assign release_walk = result_data_q.valid ? (WALKS'(1) << result_data_q.id) : '0;
  assign lookup_done = rsp_push;
  assign lookup_hit = rsp_in.hit;
  assign lookup_err = rsp_in.err;

  mzp_fifo #(
      .T    (rsp_t),
      .DEPTH(RSP_DEPTH)
  ) u_rsp (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rsp_push),
      .in_ready (rsp_in_ready),
      .in_data  (rsp_in),
      .out_valid(rsp_valid),
      .out_ready(rsp_ready),
      .out_data (rsp),
      .count    (rsp_count)
  );

  // Assertions
  a_rsp_space :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_push |-> rsp_in_ready);
  a_root_leave_unparked :
  assert property (@(posedge clk) disable iff (!rst_n) root_leave |-> !pend_valid[root_id]);
  for (genvar s = 0; s < NUM_BANKS; s++) begin : g_assert_leave
    a_leave_unparked :
    assert property (@(posedge clk) disable iff (!rst_n)
        leave_valid[s] |-> !pend_valid[leave_id[s]]);
  end
  a_result_read_returns :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_code_q.valid && result_code_q.hit |-> result_rvalid);
  a_one_error_kind :
  assert property (@(posedge clk) disable iff (!rst_n) !(result_corr && ram_uncorr));

endmodule
