// Output queues of one path

module mzp_reasm_outq #(
    parameter int unsigned POOL_DEPTH = 4,
    parameter int unsigned WR_DEPTH = 8,
    parameter int unsigned FIN_DEPTH = 8,
    parameter int unsigned REQ_DEPTH = 4,
    parameter int unsigned REL_DEPTH = REQ_DEPTH,
    localparam int unsigned PCW = $clog2(POOL_DEPTH + 1),
    localparam int unsigned WCW = $clog2(WR_DEPTH + 1),
    localparam int unsigned NCW = $clog2(FIN_DEPTH + 1),
    localparam int unsigned RCW = $clog2(REQ_DEPTH + 1),
    localparam int unsigned LCW = $clog2(REL_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic run,

    // First-chunk pool
    output logic                    pool_want,
    input  logic                    pool_req_sent,
    input  logic                    pool_rsp_valid,
    input  mzp_pkg::mzp_alloc_rsp_t pool_rsp,
    input  logic                    pool_pop,
    output logic                    pool_out_valid,
    output mzp_pkg::mzp_chunk_t     pool_head,
    output logic                    pool_refused,

    // Chunk writes
    input  logic                                                     wr_push0,
    input  mzp_reasm_pkg::mzp_reasm_wr_t                             wr_data0,
    input  logic                                                     wr_push1,
    input  mzp_reasm_pkg::mzp_reasm_wr_t                             wr_data1,
    input  logic                                                     wr_push2,
    input  mzp_reasm_pkg::mzp_reasm_wr_t                             wr_data2,
    output logic                         [                  WCW-1:0] wr_space,
    output logic                         [mzp_reasm_pkg::MARK_W-1:0] wr_pushed,
    output logic                         [mzp_reasm_pkg::MARK_W-1:0] wr_popped,
    output logic                                                     wr_valid,
    input  logic                                                     wr_ready,
    output mzp_reasm_pkg::mzp_reasm_wr_t                             wr,
    output logic                                                     wr_valid1,
    input  logic                                                     wr_ready1,
    output mzp_reasm_pkg::mzp_reasm_wr_t                             wr1,

    // Finished packets, with the write count of their last data write
    input  logic                                                      fin_push0,
    input  mzp_reasm_pkg::mzp_reasm_fin_t                             fin_data0,
    input  logic                          [mzp_reasm_pkg::MARK_W-1:0] fin_mark0,
    input  logic                                                      fin_push1,
    input  mzp_reasm_pkg::mzp_reasm_fin_t                             fin_data1,
    input  logic                          [mzp_reasm_pkg::MARK_W-1:0] fin_mark1,
    output logic                          [                  NCW-1:0] fin_space,
    output logic                                                      fin_valid,
    input  logic                                                      fin_ready,
    output mzp_reasm_pkg::mzp_reasm_fin_t                             fin,
    output logic                          [mzp_reasm_pkg::MARK_W-1:0] fin_mark,
    input  logic                          [                      1:0] err_valid,
    input  mzp_reasm_pkg::mzp_reasm_tag_t                             err_tag  [2],

    // Dropped chains, each behind its writes
    input  logic                                    rel_push,
    input  mzp_reasm_pkg::mzp_reasm_rel_t           rel_data,
    output logic                          [LCW-1:0] rel_space,
    output logic                                    rel_valid,
    input  logic                                    rel_ready,
    output mzp_pkg::mzp_release_t                   rel,

    // Next-chunk requests
    input  logic                                     areq_push,
    input  mzp_reasm_pkg::mzp_reasm_areq_t           areq_data,
    output logic                           [RCW-1:0] areq_space,
    output logic                                     areq_valid,
    input  logic                                     areq_ready,
    output mzp_reasm_pkg::mzp_reasm_areq_t           areq
);

  import mzp_pkg::*;
  import mzp_reasm_pkg::*;

  logic [PCW-1:0] pool_space;
  logic [PCW-1:0] pool_inflight;
  logic [MARK_W-1:0] wr_popped_1;
  logic [MARK_W-1:0] wr_popped_2;
  logic rel_head_valid;
  mzp_reasm_rel_t rel_head;

  // Keep the granted first chunks
  mzp_reasm_fifo2 #(
      .T    (mzp_chunk_t),
      .DEPTH(POOL_DEPTH)
  ) u_pool (
      .clk      (clk),
      .rst_n    (rst_n),
      .push0    (pool_rsp_valid && pool_rsp.ok),
      .data0    (pool_rsp.chunk),
      .push1    (1'b0),
      .data1    (pool_rsp.chunk),
      .out_valid(pool_out_valid),
      .out_ready(pool_pop),
      .out_data (pool_head),
      .space    (pool_space)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_inflight <= '0;
    end else begin
      pool_inflight <= pool_inflight + PCW'(pool_req_sent) - PCW'(pool_rsp_valid);
    end
  end

  // Mark the pool refused from a refused refill up to the next granted one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_refused <= 1'b0;
    end else if (pool_rsp_valid) begin
      pool_refused <= !pool_rsp.ok;
    end
  end

  // Ask for one refill at a time while the pool is refused. A full buffer is then probed about
  // once per allocation round trip, and the next-chunk requests of open packets keep the port.
  assign pool_want = run && (pool_inflight < pool_space) && !(pool_refused && pool_inflight != '0);

  // Add ahead of the grants, which come late from the channel arbiters
  assign wr_popped_1 = wr_popped + 1'b1;
  assign wr_popped_2 = wr_popped + MARK_W'(2);

  // Queue the chunk writes and count them in and out
  mzp_reasm_wrq #(
      .DEPTH(WR_DEPTH)
  ) u_wrq (
      .clk       (clk),
      .rst_n     (rst_n),
      .push0     (wr_push0),
      .data0     (wr_data0),
      .push1     (wr_push1),
      .data1     (wr_data1),
      .push2     (wr_push2),
      .data2     (wr_data2),
      .out_valid (wr_valid),
      .out_ready (wr_ready),
      .out_data  (wr),
      .out_valid1(wr_valid1),
      .out_ready1(wr_ready1),
      .out_data1 (wr1),
      .space     (wr_space)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_pushed <= '0;
      wr_popped <= '0;
    end else begin
      wr_pushed <= wr_pushed + MARK_W'(wr_push0) + MARK_W'(wr_push1) + MARK_W'(wr_push2);
      if (wr_valid1 && wr_ready1) wr_popped <= wr_popped_2;
      else if (wr_valid && wr_ready) wr_popped <= wr_popped_1;
    end
  end

  // Queue the finished packets, whose beat 0 follows their writes through the write queue
  mzp_reasm_finq #(
      .DEPTH(FIN_DEPTH)
  ) u_finq (
      .clk      (clk),
      .rst_n    (rst_n),
      .push0    (fin_push0),
      .data0    (fin_data0),
      .mark0    (fin_mark0),
      .push1    (fin_push1),
      .data1    (fin_data1),
      .mark1    (fin_mark1),
      .out_valid(fin_valid),
      .out_ready(fin_ready && fin_valid),
      .out_data (fin),
      .out_mark (fin_mark),
      .space    (fin_space),
      .err_valid(err_valid),
      .err_tag  (err_tag)
  );

  // A dropped chain is released only after its queued writes have gone out
  mzp_reasm_fifo2 #(
      .T    (mzp_reasm_rel_t),
      .DEPTH(REL_DEPTH)
  ) u_relq (
      .clk      (clk),
      .rst_n    (rst_n),
      .push0    (rel_push),
      .data0    (rel_data),
      .push1    (1'b0),
      .data1    (rel_data),
      .out_valid(rel_head_valid),
      .out_ready(rel_ready && rel_valid),
      .out_data (rel_head),
      .space    (rel_space)
  );

  assign rel_valid = rel_head_valid && mark_reached(wr_popped, rel_head.mark);
  assign rel.direct = 1'b1;
  assign rel.nchunks = rel_head.nchunks;
  assign rel.head = rel_head.head;

  mzp_reasm_fifo2 #(
      .T    (mzp_reasm_areq_t),
      .DEPTH(REQ_DEPTH)
  ) u_areq (
      .clk      (clk),
      .rst_n    (rst_n),
      .push0    (areq_push),
      .data0    (areq_data),
      .push1    (1'b0),
      .data1    (areq_data),
      .out_valid(areq_valid),
      .out_ready(areq_ready),
      .out_data (areq),
      .space    (areq_space)
  );

  // Assertions
  a_pool_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) pool_pop |-> pool_out_valid);
  a_pool_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      pool_rsp_valid |-> pool_inflight <= pool_space);
  a_pool_sent_wanted :
  assert property (@(posedge clk) disable iff (!rst_n) pool_req_sent |-> pool_want);
  a_wr_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(wr_push0) + 32'(wr_push1) + 32'(wr_push2) <= 32'(wr_space) + 32'(wr_valid && wr_ready) +
      32'(wr_valid1 && wr_ready1));
  a_rel_room :
  assert property (@(posedge clk) disable iff (!rst_n) rel_push |-> rel_space != '0);
  a_areq_room :
  assert property (@(posedge clk) disable iff (!rst_n) areq_push |-> areq_space != '0);

endmodule
