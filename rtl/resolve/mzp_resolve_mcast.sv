// Multicast groups, copy lists and their window

module mzp_resolve_mcast #(
    parameter int unsigned NUM_GROUPS = 1024,
    parameter type tbl_req_t = mzp_pkg::mzp_tbl_req_t,
    parameter type tbl_rsp_t = mzp_pkg::mzp_tbl_rsp_t,
    parameter int unsigned GROUP_RAM_ID = 40,
    parameter int unsigned LIST_RAM_ID = 41,
    parameter int unsigned PLAN_DEPTH = 8,
    parameter int unsigned BLOCK_DEPTH = 8,
    localparam int unsigned PLAN_CW = $clog2(PLAN_DEPTH + 3)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  mzp_pkg::mzp_ram_ctl_t ram_ctl,
    input  logic                  exception_to_proc,
    output mzp_pkg::mzp_ram_err_t group_err,
    output mzp_pkg::mzp_ram_err_t list_err,
    output logic                  init_done,

    // Table window and barriers
    input  logic     tbl_req_valid,
    output logic     tbl_req_ready,
    input  tbl_req_t tbl_req,
    output logic     tbl_rsp_valid,
    output tbl_rsp_t tbl_rsp,
    input  logic     tbl_barrier_req,
    output logic     tbl_barrier_done,

    // Plans from the merge, and the merge held for a group window access
    input  logic                                             plan_valid,
    input  mzp_resolve_pkg::mzp_resolve_plan_t               plan,
    output logic                                             merge_hold,
    output logic                               [PLAN_CW-1:0] plan_count,

    // Packets whose copy lists have been read
    output logic pkt_valid,
    input logic pkt_ready,
    output mzp_resolve_pkg::mzp_resolve_count_t pkt,
    output logic block_valid,
    input logic block_ready,
    output logic [mzp_pkg::MAX_COPIES*$bits(mzp_pkg::mzp_mc_copy_t)-1:0] block,

    // Packets that finished their copies
    input logic finish_a,
    input logic finish_a_epoch,
    input logic finish_b,
    input logic finish_b_epoch,

    output logic busy
);

  import mzp_pkg::*;
  import mzp_resolve_pkg::*;

  localparam int unsigned NUM_BLOCKS = 2 * NUM_GROUPS;
  localparam int unsigned GROUP_AW = $clog2(NUM_GROUPS);
  localparam int unsigned LIST_DEPTH = NUM_BLOCKS;
  localparam int unsigned LIST_AW = $clog2(LIST_DEPTH);
  localparam int unsigned GROUP_W = $bits(mzp_resolve_group_t);
  localparam int unsigned COPY_W = $bits(mzp_mc_copy_t);
  localparam int unsigned LIST_W = MAX_COPIES * COPY_W;
  localparam int unsigned LIST_LAT = 2;
  localparam int unsigned PKT_DEPTH = 4;
  localparam int unsigned PKT_CW = $clog2(PKT_DEPTH + 1);
  localparam int unsigned BLOCK_CW = $clog2(BLOCK_DEPTH + 1);
  localparam int unsigned FIFO_CW = $clog2(PLAN_DEPTH + 1);
  localparam int unsigned WAIT_W = 3;
  localparam int unsigned HOLD_WAIT = 4;
  localparam int unsigned FORCE_WAIT = 7;
  localparam int unsigned INFLIGHT_W = 7;
  localparam int unsigned BARRIER_W = 3;
  localparam logic [TBL_ID_W-1:0] TBL_GROUPS = TBL_RESOLVE_BASE;
  localparam logic [TBL_ID_W-1:0] TBL_LISTS = TBL_RESOLVE_BASE + TBL_ID_W'(1);

  typedef enum logic [1:0] {
    TGT_NONE  = 2'd0,
    TGT_GROUP = 2'd1,
    TGT_LIST  = 2'd2
  } target_e;

  typedef struct packed {
    logic valid;
    logic we;
    target_e target;
    logic [LIST_AW-1:0] addr;
    logic [LIST_W-1:0] wdata;
    logic [WAIT_W-1:0] wait_count;
  } window_t;

  logic group_init_done;
  logic list_init_done;
  logic group_corr;
  logic list_corr;
  logic unused_corr;

  assign init_done   = group_init_done && list_init_done;
  assign unused_corr = group_corr ^ list_corr;

  // Decode and hold a window access
  window_t window_q;
  window_t window_in;
  logic window_bad;
  logic window_busy;
  logic window_take;
  logic group_grant;
  logic list_grant;
  logic [TBL_DATA_W-1:0] window_rdata;
  logic window_uncorr;
  mzp_resolve_group_t window_group;

  always_comb begin
    window_in = '0;
    window_in.valid = 1'b1;
    window_in.we = tbl_req.we;
    window_in.target = TGT_NONE;
    window_in.addr = LIST_AW'(tbl_req.addr);
    window_bad = 1'b0;
    window_group = '{count: tbl_req.wdata[16+:COUNT_W], block: tbl_req.wdata[BLOCK_W-1:0]};
    if ((tbl_req.table_id == TBL_GROUPS) && (32'(tbl_req.addr) < NUM_GROUPS)) begin
      window_in.target = TGT_GROUP;
      window_in.wdata = LIST_W'(window_group);
      window_bad = tbl_req.we && ((32'(tbl_req.wdata[16+:COUNT_W]) > MAX_COPIES) ||
          (32'(tbl_req.wdata[15:0]) >= NUM_BLOCKS));
    end else if ((tbl_req.table_id == TBL_LISTS) && (32'(tbl_req.addr) < LIST_DEPTH)) begin
      window_in.target = TGT_LIST;
      window_in.wdata  = tbl_req.wdata[LIST_W-1:0];
    end
    if (window_bad) window_in.target = TGT_NONE;
  end

  assign tbl_req_ready = init_done && !window_busy;
  assign window_take   = tbl_req_valid && tbl_req_ready;

  // Answer when the list data of an access would be back
  logic [LIST_LAT-1:0] answer_pipe;
  logic [LIST_LAT-1:0] answer_group;
  logic [LIST_LAT-1:0] answer_list;
  logic [LIST_LAT-1:0] answer_err;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_q      <= '0;
      window_busy   <= 1'b0;
      answer_pipe   <= '0;
      answer_group  <= '0;
      answer_list   <= '0;
      answer_err    <= '0;
      tbl_rsp_valid <= 1'b0;
      tbl_rsp       <= '0;
    end else begin
      if (window_take) begin
        window_q    <= window_in;
        window_busy <= 1'b1;
      end else if (group_grant || list_grant || (window_q.valid && window_q.target == TGT_NONE)) begin
        window_q.valid <= 1'b0;
      end else if (window_q.valid && (window_q.wait_count != WAIT_W'(FORCE_WAIT))) begin
        window_q.wait_count <= window_q.wait_count + 1'b1;
      end

      answer_pipe <= {
        answer_pipe[LIST_LAT-2:0],
        group_grant || list_grant || (window_q.valid && window_q.target == TGT_NONE)
      };
      answer_group <= {answer_group[LIST_LAT-2:0], group_grant && !window_q.we};
      answer_list <= {answer_list[LIST_LAT-2:0], list_grant && !window_q.we};
      answer_err <= {answer_err[LIST_LAT-2:0], window_q.valid && (window_q.target == TGT_NONE)};

      // Answer every access at the same distance from its grant
      tbl_rsp_valid <= answer_pipe[LIST_LAT-1];
      if (answer_pipe[LIST_LAT-1]) begin
        tbl_rsp.rdata <= window_rdata;
        tbl_rsp.err   <= answer_err[LIST_LAT-1] || window_uncorr;
        window_busy   <= 1'b0;
      end
    end
  end

  // Group table, read by the merge's plans and by the window
  logic group_rd;
  logic group_req;
  logic group_rvalid;
  logic [GROUP_W-1:0] group_rdata;
  logic group_uncorr;
  mzp_resolve_group_t group_word;

  assign group_rd = plan_valid && plan.mcast;
  assign group_grant = window_q.valid && (window_q.target == TGT_GROUP) && !group_rd;
  assign group_req = group_rd || group_grant;
  // Hold the merge from the fourth cycle of waiting, so that the gap it leaves reaches the
  // group read by the eighth
  assign merge_hold = window_q.valid && (window_q.target == TGT_GROUP) &&
      (window_q.wait_count >= WAIT_W'(HOLD_WAIT));

  mzp_ram_sp #(
      .DATA_W  (GROUP_W),
      .DEPTH   (NUM_GROUPS),
      .RAM_ID  (GROUP_RAM_ID),
      .READ_REG(1'b1)
  ) u_group_ram (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (group_req),
      .we         (group_grant && window_q.we),
      .addr       (group_rd ? GROUP_AW'(plan.group) : GROUP_AW'(window_q.addr)),
      .wdata      (GROUP_W'(window_q.wdata)),
      .rvalid     (group_rvalid),
      .rdata      (group_rdata),
      .rerr_corr  (group_corr),
      .rerr_uncorr(group_uncorr),
      .ctl        (ram_ctl),
      .err        (group_err),
      .init_done  (group_init_done)
  );

  assign group_word = group_rdata;

  // Count the packets that read the group table, in two epochs for the barriers
  logic epoch;
  logic [1:0][INFLIGHT_W-1:0] inflight;
  logic barrier_active;
  logic [BARRIER_W-1:0] barrier_queued;
  logic barrier_start;

  assign tbl_barrier_done = barrier_active && (inflight[!epoch] == '0);
  assign barrier_start = (!barrier_active || tbl_barrier_done) &&
      ((barrier_queued != '0) || tbl_barrier_req);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch          <= 1'b0;
      inflight       <= '0;
      barrier_active <= 1'b0;
      barrier_queued <= '0;
    end else begin
      for (int unsigned e = 0; e < 2; e++) begin
        inflight[e] <= inflight[e] + INFLIGHT_W'(group_rd && (epoch == 1'(e))) -
            INFLIGHT_W'(finish_a && (finish_a_epoch == 1'(e))) -
            INFLIGHT_W'(finish_b && (finish_b_epoch == 1'(e)));
      end
      if (barrier_start) begin
        epoch <= !epoch;
        barrier_active <= 1'b1;
      end else if (tbl_barrier_done) begin
        barrier_active <= 1'b0;
      end
      barrier_queued <= barrier_queued + BARRIER_W'(tbl_barrier_req) - BARRIER_W'(barrier_start);
    end
  end

  // Take the group word two cycles after the read
  logic m4_valid;
  mzp_resolve_plan_t m4_plan;
  logic m4_reader;
  logic m4_epoch;
  logic m5_valid;
  mzp_resolve_plan_t m5_plan;
  logic m5_reader;
  logic m5_epoch;
  mzp_resolve_pkt_t m5_pkt;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m4_valid  <= 1'b0;
      m4_plan   <= '0;
      m4_reader <= 1'b0;
      m4_epoch  <= 1'b0;
      m5_valid  <= 1'b0;
      m5_plan   <= '0;
      m5_reader <= 1'b0;
      m5_epoch  <= 1'b0;
    end else begin
      m4_valid  <= plan_valid;
      m4_plan   <= plan;
      m4_reader <= group_rd;
      m4_epoch  <= epoch;
      m5_valid  <= m4_valid;
      m5_plan   <= m4_plan;
      m5_reader <= m4_reader;
      m5_epoch  <= m4_epoch;
    end
  end

  always_comb begin
    m5_pkt = '0;
    m5_pkt.plan = m5_plan;
    m5_pkt.reader = m5_reader;
    m5_pkt.epoch = m5_epoch;
    if (m5_reader) begin
      m5_pkt.group_bad = group_uncorr;
      m5_pkt.count = group_word.count;
      m5_pkt.block = group_word.block;
    end
  end

  // Plans wait here for the list reader
  logic plan_fifo_ready;
  logic head_valid;
  logic head_pop;
  mzp_resolve_pkt_t head;
  logic [FIFO_CW-1:0] plan_fifo_count;

  mzp_fifo #(
      .T    (mzp_resolve_pkt_t),
      .DEPTH(PLAN_DEPTH)
  ) u_plan_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (m5_valid),
      .in_ready (plan_fifo_ready),
      .in_data  (m5_pkt),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data (head),
      .count    (plan_fifo_count)
  );

  assign plan_count = PLAN_CW'(plan_fifo_count) + PLAN_CW'(m4_valid) + PLAN_CW'(m5_valid);

  // Read the head packet's list block once, whatever its number of copies
  logic needs_read;
  logic [LIST_LAT-1:0] pipe_read;
  logic [LIST_LAT-1:0] pipe_valid;
  mzp_resolve_pkt_t [LIST_LAT-1:0] pipe_pkt;
  logic [PKT_CW-1:0] pkt_fifo_count;
  logic [BLOCK_CW-1:0] block_fifo_count;
  logic [2:0] pipe_used;
  logic [2:0] reads_in_flight;
  logic pkt_room;
  logic block_room;
  logic want_read;
  logic do_read;
  logic step;
  logic list_force;

  assign needs_read = head.plan.mcast && !head.group_bad && (head.count != '0);

  always_comb begin
    pipe_used = '0;
    reads_in_flight = '0;
    for (int unsigned s = 0; s < LIST_LAT; s++) begin
      pipe_used = pipe_used + 3'(pipe_valid[s]);
      reads_in_flight = reads_in_flight + 3'(pipe_read[s]);
    end
  end

  assign pkt_room = 32'(pkt_fifo_count) + 32'(pipe_used) < PKT_DEPTH;
  assign block_room = 32'(block_fifo_count) + 32'(reads_in_flight) < BLOCK_DEPTH;
  assign list_force = window_q.valid && (window_q.target == TGT_LIST) &&
      (window_q.wait_count == WAIT_W'(FORCE_WAIT));
  assign want_read = head_valid && needs_read && pkt_room && block_room;
  assign list_grant = window_q.valid && (window_q.target == TGT_LIST) && (!want_read || list_force);
  assign do_read = want_read && !list_grant;
  assign step = head_valid && pkt_room && (!needs_read || do_read);
  assign head_pop = step;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_valid <= '0;
      pipe_read  <= '0;
      pipe_pkt   <= '0;
    end else begin
      pipe_valid <= {pipe_valid[LIST_LAT-2:0], step};
      pipe_read  <= {pipe_read[LIST_LAT-2:0], do_read};
      pipe_pkt   <= {pipe_pkt[LIST_LAT-2:0], head};
    end
  end

  logic list_req;
  logic list_rvalid;
  logic [LIST_W-1:0] list_rdata;
  logic list_uncorr;

  assign list_req = do_read || list_grant;

  // A block is one word, which keeps the macros as shallow as the other units' and so
  // initialization no longer, and each packet reads its block once
  mzp_ram_sp #(
      .DATA_W  (LIST_W),
      .DEPTH   (LIST_DEPTH),
      .RAM_ID  (LIST_RAM_ID),
      .READ_REG(1'b1)
  ) u_list_ram (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (list_req),
      .we         (list_grant && window_q.we),
      .addr       (do_read ? LIST_AW'(head.block) : window_q.addr),
      .wdata      (window_q.wdata),
      .rvalid     (list_rvalid),
      .rdata      (list_rdata),
      .rerr_corr  (list_corr),
      .rerr_uncorr(list_uncorr),
      .ctl        (ram_ctl),
      .err        (list_err),
      .init_done  (list_init_done)
  );

  // The block of a packet lands in the cycle that the packet leaves the pipe
  logic arrive;
  logic pkt_fifo_ready;
  logic block_fifo_ready;
  mzp_resolve_pkt_t pipe_out;
  mzp_resolve_count_t counted;

  assign arrive = pipe_read[LIST_LAT-1];

  always_comb begin
    pipe_out = pipe_pkt[LIST_LAT-1];
    pipe_out.list_bad = arrive && list_uncorr;
  end

  // Count the copies here, where the inputs come from registers, and not behind the FIFO
  assign counted = count_packet(pipe_out, exception_to_proc);

  mzp_fifo #(
      .T    (logic [LIST_W-1:0]),
      .DEPTH(BLOCK_DEPTH)
  ) u_block_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (arrive),
      .in_ready (block_fifo_ready),
      .in_data  (list_rdata),
      .out_valid(block_valid),
      .out_ready(block_ready),
      .out_data (block),
      .count    (block_fifo_count)
  );

  mzp_fifo #(
      .T    (mzp_resolve_count_t),
      .DEPTH(PKT_DEPTH)
  ) u_pkt_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pipe_valid[LIST_LAT-1]),
      .in_ready (pkt_fifo_ready),
      .in_data  (counted),
      .out_valid(pkt_valid),
      .out_ready(pkt_ready),
      .out_data (pkt),
      .count    (pkt_fifo_count)
  );

  // Window read data
  always_comb begin
    window_rdata  = '0;
    window_uncorr = 1'b0;
    if (answer_list[LIST_LAT-1]) begin
      window_rdata  = TBL_DATA_W'(list_rdata);
      window_uncorr = list_uncorr;
    end else if (answer_group[LIST_LAT-1]) begin
      window_rdata[BLOCK_W-1:0] = group_word.block;
      window_rdata[16+:COUNT_W] = group_word.count;
      window_uncorr = group_uncorr;
    end
  end

  assign busy = m4_valid || m5_valid || head_valid || (pipe_valid != '0) || pkt_valid || block_valid;

  // Assertions
  a_plan_room :
  assert property (@(posedge clk) disable iff (!rst_n) m5_valid |-> plan_fifo_ready)
  else $error("mzp_resolve_mcast: plan FIFO overflow");
  a_pkt_room :
  assert property (@(posedge clk) disable iff (!rst_n) pipe_valid[LIST_LAT-1] |-> pkt_fifo_ready);
  a_block_room :
  assert property (@(posedge clk) disable iff (!rst_n) arrive |-> block_fifo_ready);
  a_block_with_packet :
  assert property (@(posedge clk) disable iff (!rst_n) arrive |-> pipe_valid[LIST_LAT-1]);
  a_list_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      (arrive || answer_list[LIST_LAT-1]) |-> list_rvalid);
  a_group_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m5_reader || answer_group[LIST_LAT-1]) |-> group_rvalid);
  a_group_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      m5_reader && !group_uncorr |-> (32'(group_word.count) <= MAX_COPIES));
  a_window_one :
  assert property (@(posedge clk) disable iff (!rst_n) !(group_grant && list_grant));
  a_group_served :
  assert property (@(posedge clk) disable iff (!rst_n)
      window_q.valid && (window_q.target == TGT_GROUP) &&
      (window_q.wait_count == WAIT_W'(FORCE_WAIT)) |-> group_grant)
  else $error("mzp_resolve_mcast: group window access not served within eight cycles");
  a_inflight :
  assert property (@(posedge clk) disable iff (!rst_n)
      (finish_a -> (inflight[finish_a_epoch] != '0)) &&
      (finish_b -> (inflight[finish_b_epoch] != '0)));
  a_barrier_queue :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_barrier_req |-> (barrier_queued != '1));
  a_tbl_rsp_stable :
  assert property (@(posedge clk) disable iff (!rst_n) window_take |-> !window_busy);
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {tbl_req_valid, tbl_barrier_req, plan_valid, pkt_ready, block_ready}
  ));

endmodule
