// Chunk allocation

module mzp_reasm_alloc #(
    parameter type alloc_req_t = mzp_pkg::mzp_alloc_req_t,
    parameter type alloc_rsp_t = mzp_pkg::mzp_alloc_rsp_t,
    parameter int unsigned TRACK_DEPTH = 16
) (
    input logic clk,
    input logic rst_n,

    // Next-chunk requests of the paths
    input  logic                           areq_valid[mzp_reasm_pkg::NUM_PATHS],
    output logic                           areq_ready[mzp_reasm_pkg::NUM_PATHS],
    input  mzp_reasm_pkg::mzp_reasm_areq_t areq      [mzp_reasm_pkg::NUM_PATHS],

    // First-chunk pools of the paths
    input  logic                    pool_want     [mzp_reasm_pkg::NUM_PATHS],
    input  logic                    pool_refused  [mzp_reasm_pkg::NUM_PATHS],
    output logic                    pool_req_sent [mzp_reasm_pkg::NUM_PATHS],
    output logic                    pool_rsp_valid[mzp_reasm_pkg::NUM_PATHS],
    output mzp_pkg::mzp_alloc_rsp_t pool_rsp,

    // Answers to next-chunk requests, into the slot of the context
    output logic slot_wr[mzp_reasm_pkg::NUM_PATHS],
    output logic [mzp_reasm_pkg::CTX_W-1:0] slot_wr_ctx,
    output mzp_reasm_pkg::mzp_reasm_slot_t slot_wr_data,

    // Buffer manager
    output logic       alloc_req_valid,
    input  logic       alloc_req_ready,
    output alloc_req_t alloc_req,
    input  logic       alloc_rsp_valid,
    input  alloc_rsp_t alloc_rsp
);

  import mzp_pkg::*;
  import mzp_reasm_pkg::*;

  localparam int unsigned NUM_SRC_ALLOC = 2 * NUM_PATHS;
  localparam int unsigned TRACK_CW = $clog2(TRACK_DEPTH + 1);
  localparam int unsigned AREQ_WAIT_MAX = 32;
  localparam int unsigned WAIT_W = $clog2(AREQ_WAIT_MAX + 1);

  // Owner of each outstanding request
  typedef struct packed {
    logic pool;
    logic [PATH_W-1:0] path;
    logic [CTX_W-1:0] ctx;
    logic toggle;
  } track_t;

  logic [NUM_SRC_ALLOC-1:0] alloc_src_valid;
  logic [2:0] alloc_rr;
  logic [2:0] alloc_pick;
  logic alloc_any;
  logic alloc_load;
  logic track_in_ready;
  logic track_out_valid;
  track_t track_in;
  track_t track_head;
  logic [TRACK_CW-1:0] track_count;
  alloc_req_t alloc_req_q;
  logic [WAIT_W-1:0] areq_wait;
  logic areq_any;
  logic areq_granted;
  logic areq_overdue;

  // Refill the pools ahead of next-chunk requests
  // A packet start waits for its pool at once, while a next chunk is asked for several cells
  // before it is needed, so a burst of starts takes the port and the requests queue behind it.
  // Requests that have waited AREQ_WAIT_MAX cycles join the round robin again, so that a stream
  // of starts cannot hold back a long packet for good. A refill that probes a refused pool takes
  // no precedence, so that open packets keep getting their next chunks while the buffer is full.
  always_comb begin
    logic pool_any;
    pool_any = 1'b0;
    for (int p = 0; p < NUM_PATHS; p++) pool_any |= pool_want[p] && !pool_refused[p];
    for (int p = 0; p < NUM_PATHS; p++) begin
      alloc_src_valid[p] = areq_valid[p] && (!pool_any || areq_overdue);
      alloc_src_valid[NUM_PATHS+p] = pool_want[p];
    end
  end

  // Count the cycles that next-chunk requests wait without a grant
  always_comb begin
    areq_any = 1'b0;
    areq_granted = 1'b0;
    for (int p = 0; p < NUM_PATHS; p++) begin
      areq_any |= areq_valid[p];
      areq_granted |= areq_ready[p];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      areq_wait <= '0;
    end else if (areq_granted || !areq_any) begin
      areq_wait <= '0;
    end else if (!areq_overdue) begin
      areq_wait <= areq_wait + 1'b1;
    end
  end
  assign areq_overdue = (32'(areq_wait) >= AREQ_WAIT_MAX);

  always_comb begin
    alloc_any  = 1'b0;
    alloc_pick = alloc_rr;
    for (int i = NUM_SRC_ALLOC - 1; i >= 0; i--) begin
      logic [2:0] s;
      s = 3'((32'(alloc_rr) + 32'(i)) % NUM_SRC_ALLOC);
      if (alloc_src_valid[s]) begin
        alloc_any  = 1'b1;
        alloc_pick = s;
      end
    end
  end

  assign alloc_load = alloc_any && (!alloc_req_valid || alloc_req_ready) &&
      (32'(track_count) + 2 <= TRACK_DEPTH);

  always_comb begin
    for (int p = 0; p < NUM_PATHS; p++) begin
      areq_ready[p] = alloc_load && (alloc_pick == 3'(p));
      pool_req_sent[p] = alloc_load && (alloc_pick == 3'(NUM_PATHS + p));
    end
    if (32'(alloc_pick) < NUM_PATHS) begin
      track_in = '{
          pool: 1'b0,
          path: PATH_W'(alloc_pick),
          ctx: areq[alloc_pick[1:0]].ctx,
          toggle: areq[alloc_pick[1:0]].toggle
      };
    end else begin
      track_in = '{
          pool: 1'b1,
          path: PATH_W'(alloc_pick - 3'(NUM_PATHS)),
          ctx: '0,
          toggle: 1'b0
      };
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_req_valid <= 1'b0;
      alloc_rr <= '0;
    end else begin
      if (alloc_load) begin
        alloc_req_valid <= 1'b1;
        alloc_rr <= (alloc_pick == 3'(NUM_SRC_ALLOC - 1)) ? '0 : alloc_pick + 1'b1;
      end else if (alloc_req_ready) begin
        alloc_req_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_load) begin
      alloc_req_q.first <= !(32'(alloc_pick) < NUM_PATHS);
      alloc_req_q.prev  <= (32'(alloc_pick) < NUM_PATHS) ? areq[alloc_pick[1:0]].prev : '0;
    end
  end
  assign alloc_req = alloc_req_q;

  // Answers come back in request order
  mzp_fifo #(
      .T    (track_t),
      .DEPTH(TRACK_DEPTH)
  ) u_track (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (alloc_load),
      .in_ready (track_in_ready),
      .in_data  (track_in),
      .out_valid(track_out_valid),
      .out_ready(alloc_rsp_valid),
      .out_data (track_head),
      .count    (track_count)
  );

  assign pool_rsp = '{ok: alloc_rsp.ok, chunk: alloc_rsp.chunk};
  assign slot_wr_ctx = track_head.ctx;
  assign slot_wr_data = '{toggle: track_head.toggle, ok: alloc_rsp.ok, chunk: alloc_rsp.chunk};

  always_comb begin
    for (int p = 0; p < NUM_PATHS; p++) begin
      pool_rsp_valid[p] = alloc_rsp_valid && track_head.pool && (track_head.path == PATH_W'(p));
      slot_wr[p] = alloc_rsp_valid && !track_head.pool && (track_head.path == PATH_W'(p));
    end
  end

  // Assertions
  a_track_room :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_load |-> track_in_ready);
  a_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_rsp_valid |-> track_out_valid)
  else $error("allocation response without a request");
  a_alloc_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_req_valid && !alloc_req_ready |=> alloc_req_valid && $stable(
      alloc_req
  ));

endmodule
