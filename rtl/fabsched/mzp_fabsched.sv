// Fabric scheduler

module mzp_fabsched #(
    parameter mzp_pkg::mzp_cfg_t CFG = mzp_pkg::MZP_CFG_DEFAULT,
    parameter type deq_req_t = mzp_pkg::mzp_deq_req_t,
    parameter type deq_rsp_t = mzp_pkg::mzp_deq_rsp_t,
    parameter type qevent_t = mzp_pkg::mzp_qevent_t,
    parameter type seg_cmd_t = mzp_pkg::mzp_seg_cmd_t,
    parameter type tbl_req_t = mzp_pkg::mzp_tbl_req_t,
    parameter type tbl_rsp_t = mzp_pkg::mzp_tbl_rsp_t,
    parameter int unsigned RAM_ID_BASE = mzp_pkg::RAMID_FABSCHED_BASE,
    parameter int unsigned XCHG_RAM_ID_BASE = mzp_pkg::RAMID_FABSCHED_EXT_BASE,
    localparam int unsigned NUM_RAMS = 4,
    localparam int unsigned NUM_PORTS = CFG.num_fab_ports,
    localparam int unsigned NUM_VOQ = CFG.num_fab_ports * 8,
    localparam int unsigned VOQ_IDX_W = $clog2(NUM_VOQ)
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         run,
    input  mzp_pkg::mzp_ram_ctl_t                        ram_ctl,
    output mzp_pkg::mzp_ram_err_t [        NUM_RAMS-1:0] ram_err,
    output logic                                         init_done,
    input  mzp_pkg::mzp_csr_req_t                        csr_req,
    output mzp_pkg::mzp_csr_rsp_t                        csr_rsp,
    output logic                  [mzp_pkg::NUM_IRQ-1:0] irq_evt,

    // Table window
    input  logic     tbl_req_valid,
    output logic     tbl_req_ready,
    input  tbl_req_t tbl_req,
    output logic     tbl_rsp_valid,
    output tbl_rsp_t tbl_rsp,
    input  logic     tbl_barrier_req,
    output logic     tbl_barrier_done,

    // VOQ events from the queue manager
    input  logic    evt_valid,
    output logic    evt_ready,
    input  qevent_t evt,

    // Dequeue requests and their responses
    output logic     deq_valid,
    input  logic     deq_ready,
    output deq_req_t deq,
    input  logic     rsp_valid,
    input  deq_rsp_t rsp,

    // Output segmentation, fabric stream
    output logic                     cmd_valid,
    input  logic                     cmd_ready,
    output seg_cmd_t                 cmd,
    input  logic     [NUM_PORTS-1:0] dst_credit_ok,
    input  logic     [  NUM_VOQ-1:0] voq_parked,

    // Byte backlog of a VOQ after a change, lane 1 newer than lane 0
    input logic [mzp_fabsched_pkg::FAB_BACKLOG_LANES-1:0] backlog_valid,
    input logic [mzp_fabsched_pkg::FAB_BACKLOG_LANES-1:0][VOQ_IDX_W-1:0] backlog_voq,
    input logic [mzp_fabsched_pkg::FAB_BACKLOG_LANES-1:0][mzp_fabsched_pkg::FAB_BACKLOG_W-1:0] backlog_bytes,

    // Control cells from reassembly and to output segmentation, which keeps one credit per
    // destination for them while the exchange runs (ctrl_keep) and takes one when
    // ctrl_credit_ok is high
    output logic                            ctrl_keep,
    input  logic [           NUM_PORTS-1:0] ctrl_credit_ok,
    input  logic                            ctrl_rx_valid,
    input  logic [ mzp_pkg::CELL_HDR_W-1:0] ctrl_rx_hdr,
    input  logic [mzp_pkg::CELL_DATA_W-1:0] ctrl_rx_data,
    output logic                            ctrl_tx_valid,
    input  logic                            ctrl_tx_ready,
    output logic [ mzp_pkg::CELL_HDR_W-1:0] ctrl_tx_hdr,
    output logic [mzp_pkg::CELL_DATA_W-1:0] ctrl_tx_data,

    // Statistics event: control cells replaced before they were sent
    output mzp_pkg::mzp_stat_evt_t stat_ctrl_lost
);

  import mzp_pkg::*;

  localparam int unsigned FIFO_DEPTH = 4;
  localparam int unsigned FIFO_CW = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned MAX_INFLIGHT = 3;
  localparam int unsigned OUT_W = $clog2(MAX_INFLIGHT + 1);
  localparam int unsigned BUDGET_W = 17;
  localparam logic [15:0] BURST_DEFAULT = 16'd4096;
  localparam logic [1:0] PICK_SETTLE = 2'd2;

  // Commands held for parked VOQs, at most what the FIFO and the dequeues in flight can hold
  localparam int unsigned HOLD_DEPTH = FIFO_DEPTH;
  localparam int unsigned HOLD_SLOT_W = $clog2(HOLD_DEPTH);
  localparam int unsigned HOLD_CW = $clog2(HOLD_DEPTH + 1);
  localparam int unsigned CMD_W = $bits(seg_cmd_t);

  // Cycles after an accepted resume during which the same VOQ is not resumed again, unless its
  // parked flag falls first
  localparam logic [5:0] RESUME_HOLD = 6'd63;

  // Register offsets
  localparam logic [11:0] REG_BURST_BYTES = 12'h000;
  localparam logic [11:0] REG_BURSTS = 12'h010;
  localparam logic [11:0] REG_PKTS = 12'h014;
  localparam logic [11:0] REG_BYTES = 12'h018;
  localparam logic [11:0] REG_RESUMES = 12'h01C;
  localparam logic [11:0] REG_EMPTY_DEQS = 12'h020;
  localparam logic [11:0] REG_XCHG_CTRL = 12'h024;
  localparam logic [11:0] REG_PORT_ID = 12'h028;
  localparam logic [11:0] REG_CAPACITY = 12'h02C;
  localparam logic [11:0] REG_PACE_BURST = 12'h030;
  localparam logic [11:0] REG_PERIOD = 12'h034;
  localparam logic [11:0] REG_CTRL_SENT = 12'h038;
  localparam logic [11:0] REG_CTRL_RCVD = 12'h040;
  localparam logic [11:0] REG_RELEASES = 12'h044;
  localparam logic [11:0] REG_FALLBACKS = 12'h048;
  localparam logic [11:0] REG_ALLOC_CYCLES = 12'h04C;
  localparam logic [11:0] REG_RES_INDEX = 12'h050;
  localparam logic [11:0] REG_RES_RATE = 12'h054;
  localparam logic [1:0] WIN_APPLIED = 2'd2;
  localparam logic [1:0] WIN_ALLOCATED = 2'd3;
  // Leave room on the link for one control cell per period from every other port
  localparam int unsigned LINK_RATE = 32000;
  localparam int unsigned CTRL_CELL_RATE = 65536 / 256;
  localparam logic [15:0] CAPACITY_DEFAULT = 16'(LINK_RATE - CTRL_CELL_RATE * (NUM_PORTS - 1));
  localparam logic [7:0] PACE_BURST_DEFAULT = 8'd4;

  typedef enum logic {
    BURST_PICK,
    BURST_SERVE
  } burst_state_e;

  logic [NUM_VOQ-1:0] voq_active;
  logic [NUM_VOQ-1:0] voq_credit;
  logic [NUM_VOQ-1:0] pace_ok;
  logic [NUM_VOQ-1:0] serve_req;
  logic [NUM_VOQ-1:0] resume_req;
  logic [15:0] burst_bytes;

  // Burst of the current VOQ, and the next burst whose first dequeue is in flight
  burst_state_e burst_state;
  logic [VOQ_IDX_W-1:0] cur_voq;
  logic next_busy;
  logic [VOQ_IDX_W-1:0] next_voq;
  logic [NUM_VOQ-1:0] busy_voqs;
  logic pick_ok;
  logic side_due;
  logic next_start;
  logic promote;
  logic lead_end;
  logic [BUDGET_W-1:0] budget;
  logic [1:0] settle;
  logic [VOQ_IDX_W-1:0] voq_ptr;
  logic serve_pick_valid;
  logic [VOQ_IDX_W-1:0] serve_pick;
  logic burst_start;
  logic burst_open;
  logic first_open;
  logic [OUT_W-1:0] outstanding;
  logic [OUT_W-1:0] outstanding_next;
  logic burst_open_next;

  // Responses in burst order, the next burst's first one held until its turn
  logic rsp_next;
  logic held_valid;
  deq_rsp_t held_rsp;
  logic replay;
  logic burst_rsp_valid;
  deq_rsp_t burst_rsp;

  // Dequeues of the burst
  logic rsp_member;
  logic rsp_extra;
  logic next_inflight;
  logic [BUDGET_W-1:0] rsp_len;
  logic first_fits;
  logic [BUDGET_W-1:0] left_now;
  logic [BUDGET_W:0] next_diff;
  logic [BUDGET_W-1:0] left_next;
  logic voq_ok;
  logic deq_free;
  logic room;
  logic burst_more;
  logic issue_member;
  logic issue_spec_now;
  logic issue_spec_later;
  logic issue;

  // Resumes
  logic [VOQ_IDX_W-1:0] resume_ptr;
  logic resume_pick_valid;
  logic [VOQ_IDX_W-1:0] resume_pick;
  logic resume_want;
  logic [5:0] resume_hold;
  logic [VOQ_IDX_W-1:0] resume_voq;

  // Commands
  seg_cmd_t rsp_cmd;
  logic fifo_in_ready;
  logic fifo_out_valid;
  logic fifo_out_ready;
  seg_cmd_t fifo_out;
  logic [FIFO_CW-1:0] fifo_count;
  logic cmd_free;
  logic load_resume;
  logic load_packet;
  logic head_parked;
  logic [VOQ_IDX_W-1:0] head_voq;
  logic evt_go;

  // Held commands of parked VOQs
  logic [NUM_VOQ-1:0][HOLD_SLOT_W-1:0] hold_base;
  logic [NUM_VOQ-1:0][HOLD_CW-1:0] hold_count;
  logic [NUM_VOQ-1:0] held;
  logic [NUM_VOQ-1:0] hold_req;
  logic [VOQ_IDX_W-1:0] hold_ptr;
  logic hold_pick_valid;
  logic [VOQ_IDX_W-1:0] hold_pick;
  logic move_head;
  logic [HOLD_SLOT_W-1:0] move_slot;
  logic drain_start;
  logic drain_active;
  logic [VOQ_IDX_W-1:0] drain_voq;
  logic fetch;
  logic fetch_pending;
  logic [VOQ_IDX_W-1:0] fetch_voq;
  logic fetch_rvalid;
  logic [CMD_W-1:0] fetch_rdata;
  logic fetch_uncorr;
  logic fetch_corr;
  logic stage_valid;
  logic [VOQ_IDX_W-1:0] stage_voq;
  seg_cmd_t stage_cmd;
  logic draining;
  logic load_held;
  logic hold_pop;
  logic [VOQ_IDX_W-1:0] pop_voq;

  // Cell left open by a burst that ended without burst_last
  logic tail_open;
  logic [VOQ_IDX_W-1:0] tail_voq;
  logic close_want;
  logic load_close;

  logic [31:0] bursts;
  logic [31:0] pkts;
  logic [31:0] bytes_sent;
  logic [31:0] resumes;
  logic [31:0] empty_deqs;

  // Inputs kept for pacing and the rate exchange
  logic unused;
  assign unused = ^{evt.head_len, evt.head_nchunks, burst_rsp.next_nchunks, burst_rsp.ahead_len,
                    burst_rsp.ahead_valid, evt.join_valid, evt.join_len, fetch_corr};

  assign irq_evt = '0;

  assign evt_ready = run;
  assign evt_go = evt_valid && evt_ready;

  // Rate exchange and pacing
  localparam int unsigned RATE_W = mzp_fabsched_pkg::FAB_RATE_W;
  localparam int unsigned BACKLOG_W = mzp_fabsched_pkg::FAB_BACKLOG_W;

  logic xchg_enable;

  assign ctrl_keep = xchg_enable;
  logic pace_enable;
  logic [PORT_W-1:0] port_id;
  logic [RATE_W-1:0] capacity;
  logic [7:0] pace_burst;
  logic [NUM_VOQ-1:0][RATE_W-1:0] reserved;
  logic [NUM_VOQ-1:0][BACKLOG_W-1:0] backlog;
  logic [NUM_VOQ-1:0][RATE_W-1:0] applied;
  logic [NUM_VOQ-1:0][RATE_W-1:0] allocated;
  logic [mzp_fabsched_pkg::FAB_PERIOD_W-1:0] period;
  logic [mzp_fabsched_pkg::FAB_PERIOD_W-1:0] released_num;
  logic released_valid;
  logic ctrl_sent_pulse;
  logic ctrl_lost_pulse;
  logic ctrl_rcvd_pulse;
  logic release_pulse;
  logic fallback_pulse;
  logic [8:0] alloc_cycles;
  logic [31:0] ctrl_sent;
  logic [31:0] ctrl_rcvd;
  logic [31:0] releases;
  logic [31:0] fallbacks;
  logic [7:0] res_index;
  logic res_in_build;
  logic res_csr_write;
  logic res_csr_pending;
  logic [VOQ_IDX_W-1:0] res_csr_voq;
  logic [RATE_W-1:0] res_csr_rate;
  logic res_write;
  logic [VOQ_IDX_W-1:0] res_voq;

  assign res_in_build = 32'(res_index) < NUM_VOQ;

  // Initialization of the held packets' RAM and the exchange's kept sets
  logic hold_init_done;
  logic xchg_init_done;

  assign init_done = hold_init_done && xchg_init_done;

  // Write the lanes in order, so the newer lane wins on one VOQ
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      backlog <= '0;
    end else begin
      for (int lane = 0; lane < mzp_fabsched_pkg::FAB_BACKLOG_LANES; lane++) begin
        if (backlog_valid[lane]) backlog[backlog_voq[lane]] <= backlog_bytes[lane];
      end
    end
  end

  mzp_fabsched_xchg #(
      .CFG        (CFG),
      .RAM_ID_BASE(XCHG_RAM_ID_BASE)
  ) u_xchg (
      .clk           (clk),
      .rst_n         (rst_n),
      .run           (run),
      .ram_ctl       (ram_ctl),
      .ram_err       (ram_err[NUM_RAMS-1:1]),
      .init_done     (xchg_init_done),
      .enable        (xchg_enable),
      .port_id       (port_id),
      .capacity      (capacity),
      .own_reserved  (reserved),
      .own_backlog   (backlog),
      .res_write     (res_write),
      .res_voq       (res_voq),
      .ctrl_valid    (ctrl_tx_valid),
      .ctrl_ready    (ctrl_tx_ready),
      .ctrl_hdr      (ctrl_tx_hdr),
      .ctrl_data     (ctrl_tx_data),
      .dst_credit_ok (ctrl_credit_ok),
      .rx_valid      (ctrl_rx_valid),
      .rx_hdr        (ctrl_rx_hdr),
      .rx_data       (ctrl_rx_data),
      .applied       (applied),
      .period        (period),
      .released_num  (released_num),
      .released_valid(released_valid),
      .set_rate      (allocated),
      .sent_pulse    (ctrl_sent_pulse),
      .lost_pulse    (ctrl_lost_pulse),
      .rcvd_pulse    (ctrl_rcvd_pulse),
      .release_pulse (release_pulse),
      .fallback_pulse(fallback_pulse),
      .alloc_cycles  (alloc_cycles)
  );

  mzp_fabsched_pace #(
      .CFG(CFG)
  ) u_pace (
      .clk          (clk),
      .rst_n        (rst_n),
      .enable       (pace_enable),
      .burst_cells  (pace_burst),
      .applied      (applied),
      .charge_valid (burst_rsp_valid),
      .charge_packet(!burst_rsp.err),
      .charge_last  (rsp_cmd.burst_last),
      .charge_voq   (VOQ_IDX_W'(burst_rsp.qid.index)),
      .charge_len   (burst_rsp.desc.len),
      .pace_ok      (pace_ok)
  );

  always_comb begin
    for (int v = 0; v < NUM_VOQ; v++) voq_credit[v] = dst_credit_ok[v/8];
  end
  // Keep the VOQs of the bursts in flight out of the pick
  always_comb begin
    busy_voqs = '0;
    if (burst_state == BURST_SERVE) busy_voqs[cur_voq] = 1'b1;
    if (next_busy) busy_voqs[next_voq] = 1'b1;
  end

  assign serve_req  = voq_active & voq_credit & ~voq_parked & ~held & ~busy_voqs;
  assign resume_req = voq_parked & voq_credit;

  // Pick the next VOQ to serve and the next parked VOQ to resume
  mzp_rr_pick #(
      .N(NUM_VOQ)
  ) u_serve_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (serve_req),
      .mask      (pace_ok),
      .ptr       (voq_ptr),
      .pick_valid(serve_pick_valid),
      .pick      (serve_pick)
  );

  mzp_rr_pick #(
      .N(NUM_VOQ)
  ) u_resume_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (resume_req),
      .mask      ({NUM_VOQ{1'b1}}),
      .ptr       (resume_ptr),
      .pick_valid(resume_pick_valid),
      .pick      (resume_pick)
  );

  // Start a burst on a picked VOQ that is still eligible
  assign pick_ok = run && (settle == '0) && serve_pick_valid && serve_req[serve_pick] &&
      pace_ok[serve_pick];
  assign burst_start = (burst_state == BURST_PICK) && pick_ok && (fifo_count == '0) &&
      (!deq_valid || deq_ready) && !draining;

  // Hold back the next burst while a resume or held packets wait for the bursts to end
  assign side_due = run && ((resume_pick_valid && resume_req[resume_pick] &&
      !(resume_hold != '0 && resume_voq == resume_pick)) ||
      (hold_pick_valid && hold_req[hold_pick]));

  // Dequeue the next VOQ's first packet in a cycle that the running burst leaves free. Without a
  // response this cycle, the running burst can only issue a speculative dequeue.
  assign next_start = (burst_state == BURST_SERVE) && !burst_rsp_valid && !issue_spec_later &&
      !next_busy && pick_ok && deq_free && room && !side_due;

  // Sort a response to the next burst from those of the running one. The next burst's response
  // waits in a register until the running burst has taken all of its responses, so that the
  // commands, charges and counters see the bursts one after the other.
  assign rsp_next = rsp_valid && next_busy && !held_valid && (rsp.qid.index == QIDX_W'(next_voq));
  assign replay = held_valid && !next_busy;
  assign burst_rsp_valid = replay || (rsp_valid && !rsp_next);
  assign burst_rsp = replay ? held_rsp : rsp;

  // Sort the response into the running burst or a packet dequeued after it ended
  assign rsp_member = burst_rsp_valid && burst_open;
  assign rsp_extra = burst_rsp_valid && !burst_open;
  assign next_inflight = (outstanding > OUT_W'(1));

  // Charge the first packet, whose length only its own response gives
  assign rsp_len = first_open ? BUDGET_W'(burst_rsp.desc.len) : '0;
  assign first_fits = (budget >= rsp_len);
  assign left_now = budget - rsp_len;
  assign next_diff = {1'b0, left_now} - (BUDGET_W + 1)'(burst_rsp.next_len);
  assign left_next = next_diff[BUDGET_W-1:0];

  // Check the VOQ and the room for every response still to come
  assign voq_ok = run && voq_credit[cur_voq] && !voq_parked[cur_voq] && pace_ok[cur_voq];
  assign deq_free = !deq_valid || deq_ready;
  assign room = (32'(fifo_count) + 32'(outstanding) + 32'(next_busy)) < FIFO_DEPTH;

  // Take the new head into the burst while it fits, then keep two dequeues ahead of it. The next
  // burst's dequeue can still hold the port when the member dequeue is due, and the burst then
  // ends here.
  assign burst_more = rsp_member && burst_rsp.next_valid && first_fits && !next_diff[BUDGET_W] &&
      voq_ok && (next_inflight || (room && deq_free));
  assign issue_member = burst_more && !next_inflight;
  assign issue_spec_now = burst_more && next_inflight && (left_next != '0) && deq_free && room;
  assign issue_spec_later = burst_open && !burst_rsp_valid && !first_open &&
      (outstanding != '0) && (outstanding < OUT_W'(MAX_INFLIGHT)) && (budget != '0) && voq_ok &&
      deq_free && room;
  assign issue = burst_start || issue_member || issue_spec_now || issue_spec_later;

  assign outstanding_next = outstanding + OUT_W'(issue) - OUT_W'(burst_rsp_valid);
  assign burst_open_next = burst_start || (burst_open && !(rsp_member && !burst_more));

  // Hand over to the next burst once the running one has ended and its last response is in
  assign lead_end = (burst_state == BURST_SERVE) && !burst_open_next && (outstanding_next == '0);
  assign promote = lead_end && next_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_state <= BURST_PICK;
      cur_voq <= '0;
      next_busy <= 1'b0;
      next_voq <= '0;
      held_valid <= 1'b0;
      held_rsp <= '0;
      budget <= '0;
      settle <= '0;
      voq_ptr <= VOQ_IDX_W'(NUM_VOQ - 1);
      burst_open <= 1'b0;
      first_open <= 1'b0;
      outstanding <= '0;
      deq_valid <= 1'b0;
      deq <= '0;
    end else begin
      if (settle != '0) settle <= settle - 1'b1;

      if (burst_start || next_start) begin
        voq_ptr <= serve_pick;
        settle <= PICK_SETTLE;
        deq.qid.kind <= QK_VOQ;
        deq.qid.index <= QIDX_W'(serve_pick);
      end else if (issue) begin
        deq.qid.kind  <= QK_VOQ;
        deq.qid.index <= QIDX_W'(cur_voq);
      end

      if (burst_start) begin
        cur_voq <= serve_pick;
        budget <= BUDGET_W'(burst_bytes);
        first_open <= 1'b1;
      end else if (promote) begin
        cur_voq <= next_voq;
        budget <= BUDGET_W'(burst_bytes);
        first_open <= 1'b1;
      end else if (rsp_member) begin
        first_open <= 1'b0;
        if (burst_more) budget <= left_next;
      end

      if (next_start) begin
        next_busy <= 1'b1;
        next_voq  <= serve_pick;
      end else if (promote) begin
        next_busy <= 1'b0;
      end

      if (rsp_next) begin
        held_valid <= 1'b1;
        held_rsp   <= rsp;
      end else if (replay) begin
        held_valid <= 1'b0;
      end

      if (issue || next_start) deq_valid <= 1'b1;
      else if (deq_ready) deq_valid <= 1'b0;

      // The next burst brings its one dequeue along
      outstanding <= promote ? OUT_W'(1) : outstanding_next;
      burst_open  <= promote || burst_open_next;

      // Leave the burst once it has ended and its last response is in
      if (burst_start) burst_state <= BURST_SERVE;
      else if (lead_end && !next_busy) burst_state <= BURST_PICK;
    end
  end

  // Learn VOQ state from events, then from the newer responses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      voq_active <= '0;
    end else begin
      if (evt_go && evt.qid.kind == QK_VOQ && 32'(evt.qid.index) < NUM_VOQ) begin
        voq_active[evt.qid.index[VOQ_IDX_W-1:0]] <= evt.nonempty;
      end
      if (rsp_valid && 32'(rsp.qid.index) < NUM_VOQ) begin
        voq_active[rsp.qid.index[VOQ_IDX_W-1:0]] <= rsp.next_valid;
      end
    end
  end

  // Queue each packet with burst_last on the burst's final one
  always_comb begin
    rsp_cmd = '0;
    rsp_cmd.desc = burst_rsp.desc;
    rsp_cmd.qid = burst_rsp.qid;
    rsp_cmd.burst_last = rsp_extra || !burst_more;
  end

  mzp_fifo #(
      .T    (seg_cmd_t),
      .DEPTH(FIFO_DEPTH)
  ) u_cmd_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (burst_rsp_valid && !burst_rsp.err),
      .in_ready (fifo_in_ready),
      .in_data  (rsp_cmd),
      .out_valid(fifo_out_valid),
      .out_ready(fifo_out_ready),
      .out_data (fifo_out),
      .count    (fifo_count)
  );

  // Resume a parked VOQ ahead of queued packets
  assign cmd_free = !cmd_valid || cmd_ready;
  // A resume goes out only between bursts, so that it never splits the cells of a burst
  assign resume_want = run && resume_pick_valid && resume_req[resume_pick] &&
      (burst_state == BURST_PICK) && (!fifo_out_valid || head_parked) && !draining &&
      !(resume_hold != '0 && resume_voq == resume_pick);
  assign load_resume = cmd_free && resume_want;

  // Move a packet of a parked VOQ, and every later one of that VOQ, out of the FIFO into its hold
  assign head_voq = fifo_out.qid.index[VOQ_IDX_W-1:0];
  assign head_parked = voq_parked[head_voq];
  assign move_head = fifo_out_valid && (head_parked || held[head_voq]);
  assign move_slot = hold_base[head_voq] + HOLD_SLOT_W'(hold_count[head_voq]);
  assign load_packet = cmd_free && !load_resume && fifo_out_valid && !move_head;
  assign fifo_out_ready = load_packet || move_head;

  // Send the held packets of a VOQ once it is no longer parked, between bursts
  always_comb begin
    for (int v = 0; v < NUM_VOQ; v++) held[v] = (hold_count[v] != '0);
  end
  assign hold_req = held & ~voq_parked & voq_credit;

  mzp_rr_pick #(
      .N(NUM_VOQ)
  ) u_hold_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (hold_req),
      .mask      ({NUM_VOQ{1'b1}}),
      .ptr       (hold_ptr),
      .pick_valid(hold_pick_valid),
      .pick      (hold_pick)
  );

  // Send a VOQ's held packets back to back, like a burst
  assign drain_start = run && (burst_state == BURST_PICK) && !fifo_out_valid && !drain_active &&
      hold_pick_valid && hold_req[hold_pick];
  assign draining = drain_active || drain_start;
  assign fetch = drain_active && !fetch_pending && !stage_valid && held[drain_voq] &&
      !voq_parked[drain_voq];
  assign load_held = cmd_free && !load_resume && stage_valid && !voq_parked[stage_voq];

  // Drop a held word that reads back uncorrectable, because its descriptor cannot be trusted
  assign hold_pop = load_held || (fetch_rvalid && fetch_uncorr);
  assign pop_voq = load_held ? stage_voq : fetch_voq;

  mzp_ram_tp #(
      .DATA_W(CMD_W),
      .DEPTH (NUM_VOQ * HOLD_DEPTH),
      .RAM_ID(RAM_ID_BASE)
  ) u_hold_ram (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_en      (move_head),
      .wr_addr    ({head_voq, move_slot}),
      .wr_data    (fifo_out),
      .rd_en      (fetch),
      .rd_addr    ({drain_voq, hold_base[drain_voq]}),
      .rvalid     (fetch_rvalid),
      .rdata      (fetch_rdata),
      .rerr_corr  (fetch_corr),
      .rerr_uncorr(fetch_uncorr),
      .ctl        (ram_ctl),
      .err        (ram_err[0]),
      .init_done  (hold_init_done)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_base <= '0;
      hold_count <= '0;
      hold_ptr <= VOQ_IDX_W'(NUM_VOQ - 1);
      drain_active <= 1'b0;
      drain_voq <= '0;
      fetch_pending <= 1'b0;
      fetch_voq <= '0;
      stage_valid <= 1'b0;
      stage_voq <= '0;
      stage_cmd <= '0;
    end else begin
      // Count a move and a pop of one VOQ in the same cycle together
      for (int v = 0; v < NUM_VOQ; v++) begin
        hold_count[v] <= hold_count[v] + HOLD_CW'(move_head && (head_voq == VOQ_IDX_W'(v))) -
            HOLD_CW'(hold_pop && (pop_voq == VOQ_IDX_W'(v)));
      end
      if (hold_pop) hold_base[pop_voq] <= hold_base[pop_voq] + 1'b1;

      // End the drain once the hold is empty or the VOQ parks again
      if (drain_start) begin
        drain_active <= 1'b1;
        drain_voq <= hold_pick;
        hold_ptr <= hold_pick;
      end else if (drain_active && !fetch_pending && !stage_valid &&
                   (!held[drain_voq] || voq_parked[drain_voq])) begin
        drain_active <= 1'b0;
      end

      if (fetch) begin
        fetch_pending <= 1'b1;
        fetch_voq <= drain_voq;
      end else if (fetch_rvalid) begin
        fetch_pending <= 1'b0;
      end

      // Stage the word, and give it up if its VOQ parks again before it is sent
      if (fetch_rvalid && !fetch_uncorr) begin
        stage_valid <= 1'b1;
        stage_voq   <= fetch_voq;
        stage_cmd   <= seg_cmd_t'(fetch_rdata);
      end else if (load_held || (stage_valid && voq_parked[stage_voq])) begin
        stage_valid <= 1'b0;
      end
    end
  end

  // Close a cell that a burst left open when no command of that burst is left to close it
  assign close_want = run && tail_open && (burst_state == BURST_PICK) && !fifo_out_valid &&
      !draining && !voq_parked[tail_voq] && !held[tail_voq];
  assign load_close = cmd_free && !load_resume && close_want;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_valid <= 1'b0;
      cmd <= '0;
      resume_hold <= '0;
      resume_voq <= '0;
      resume_ptr <= VOQ_IDX_W'(NUM_VOQ - 1);
      tail_open <= 1'b0;
      tail_voq <= '0;
    end else begin
      if (load_resume || load_close) begin
        cmd_valid <= 1'b1;
        cmd <= '0;
        cmd.resume <= 1'b1;
        cmd.burst_last <= 1'b1;
        cmd.qid.kind <= QK_VOQ;
        cmd.qid.index <= QIDX_W'(load_resume ? resume_pick : tail_voq);
      end else if (load_packet) begin
        cmd_valid <= 1'b1;
        cmd <= fifo_out;
      end else if (load_held) begin
        cmd_valid <= 1'b1;
        cmd <= stage_cmd;
      end else if (cmd_ready) begin
        cmd_valid <= 1'b0;
      end

      // Remember a packet sent without burst_last, whose cell stays open. A parked VOQ has none.
      if (load_resume || load_close) tail_open <= 1'b0;
      else if (load_packet || load_held) begin
        tail_open <= !(load_packet ? fifo_out.burst_last : stage_cmd.burst_last);
        tail_voq  <= load_packet ? head_voq : stage_voq;
      end else if (tail_open && voq_parked[tail_voq]) begin
        tail_open <= 1'b0;
      end

      if (load_resume) begin
        resume_voq  <= resume_pick;
        resume_ptr  <= resume_pick;
        resume_hold <= RESUME_HOLD;
      end
      // Count the hold down only once the resume has left, and end it when the VOQ unparks
      if (!load_resume && resume_hold != '0 && !(cmd_valid && cmd.resume && !cmd_ready)) begin
        resume_hold <= voq_parked[resume_voq] ? resume_hold - 1'b1 : '0;
      end
    end
  end

  // Count bursts, packets and resumes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bursts <= '0;
      pkts <= '0;
      bytes_sent <= '0;
      resumes <= '0;
      empty_deqs <= '0;
    end else begin
      if (burst_rsp_valid && !burst_rsp.err && rsp_cmd.burst_last) bursts <= bursts + 1'b1;
      if (burst_rsp_valid && !burst_rsp.err) begin
        pkts <= pkts + 1'b1;
        bytes_sent <= bytes_sent + 32'(burst_rsp.desc.len);
      end
      if (burst_rsp_valid && burst_rsp.err) empty_deqs <= empty_deqs + 1'b1;
      if (cmd_valid && cmd_ready && cmd.resume) resumes <= resumes + 1'b1;
    end
  end

  // Register access
  logic csr_hit;
  logic [31:0] csr_rdata;
  logic csr_decoded;

  assign csr_hit = csr_req.valid && (csr_req.addr[15:12] == CSR_BLK_FABSCHED);

  always_comb begin
    csr_decoded = 1'b1;
    csr_rdata   = '0;
    case (csr_req.addr[11:0])
      REG_BURST_BYTES: csr_rdata = 32'(burst_bytes);
      REG_BURSTS: csr_rdata = bursts;
      REG_PKTS: csr_rdata = pkts;
      REG_BYTES: csr_rdata = bytes_sent;
      REG_RESUMES: csr_rdata = resumes;
      REG_EMPTY_DEQS: csr_rdata = empty_deqs;
      REG_XCHG_CTRL: csr_rdata = 32'({pace_enable, xchg_enable});
      REG_PORT_ID: csr_rdata = 32'(port_id);
      REG_CAPACITY: csr_rdata = 32'(capacity);
      REG_PACE_BURST: csr_rdata = 32'(pace_burst);
      REG_PERIOD: csr_rdata = 32'({released_valid, released_num, period});
      REG_CTRL_SENT: csr_rdata = ctrl_sent;
      REG_CTRL_RCVD: csr_rdata = ctrl_rcvd;
      REG_RELEASES: csr_rdata = releases;
      REG_FALLBACKS: csr_rdata = fallbacks;
      REG_ALLOC_CYCLES: csr_rdata = 32'(alloc_cycles);
      REG_RES_INDEX: csr_rdata = 32'(res_index);
      REG_RES_RATE: csr_rdata = res_in_build ? 32'(reserved[VOQ_IDX_W'(res_index)]) : '0;
      default: csr_decoded = 1'b0;
    endcase

    // Windows of one word per VOQ, reading zero past the build's VOQs
    if (csr_req.addr[11:10] == WIN_APPLIED || csr_req.addr[11:10] == WIN_ALLOCATED) begin
      csr_decoded = 1'b1;
      csr_rdata   = '0;
      if (32'(csr_req.addr[9:2]) < NUM_VOQ) begin
        csr_rdata = (csr_req.addr[11:10] == WIN_APPLIED) ?
            32'(applied[VOQ_IDX_W'(csr_req.addr[9:2])]) :
            32'(allocated[VOQ_IDX_W'(csr_req.addr[9:2])]);
      end
    end
  end

  // Event counters of the exchange
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_sent <= '0;
      ctrl_rcvd <= '0;
      releases  <= '0;
      fallbacks <= '0;
    end else begin
      ctrl_sent <= ctrl_sent + 32'(ctrl_sent_pulse);
      ctrl_rcvd <= ctrl_rcvd + 32'(ctrl_rcvd_pulse);
      releases  <= releases + 32'(release_pulse);
      fallbacks <= fallbacks + 32'(fallback_pulse);
    end
  end

  // Table window: table 60 holds the VOQ reservations, 61 to 63 hold nothing. A RES_RATE write
  // lands in the cycle after its request, in which no table access is taken, so that the exchange
  // is told one write per cycle.
  logic tbl_take;
  logic tbl_reserved;

  assign res_csr_write = csr_hit && csr_req.we && csr_req.addr[11:0] == REG_RES_RATE &&
      res_in_build;
  assign tbl_req_ready = run && !res_csr_pending;
  assign tbl_take = tbl_req_valid && tbl_req_ready;
  assign tbl_reserved = (tbl_req.table_id == TBL_FABSCHED_BASE) && (32'(tbl_req.addr) < NUM_VOQ);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_rsp <= '0;
      burst_bytes <= BURST_DEFAULT;
      xchg_enable <= 1'b0;
      pace_enable <= 1'b0;
      port_id <= '0;
      capacity <= CAPACITY_DEFAULT;
      pace_burst <= PACE_BURST_DEFAULT;
      reserved <= '0;
      res_index <= '0;
      res_csr_pending <= 1'b0;
      res_csr_voq <= '0;
      res_csr_rate <= '0;
    end else begin
      csr_rsp.ack   <= csr_hit;
      csr_rsp.err   <= csr_hit && !csr_decoded;
      csr_rsp.rdata <= (csr_hit && !csr_req.we) ? csr_rdata : '0;
      if (csr_hit && csr_req.we) begin
        case (csr_req.addr[11:0])
          REG_BURST_BYTES: burst_bytes <= csr_req.wdata[15:0];
          REG_XCHG_CTRL: {pace_enable, xchg_enable} <= csr_req.wdata[1:0];
          REG_PORT_ID: port_id <= csr_req.wdata[PORT_W-1:0];
          REG_CAPACITY: capacity <= csr_req.wdata[RATE_W-1:0];
          REG_PACE_BURST: pace_burst <= csr_req.wdata[7:0];
          default: ;
        endcase
        if (csr_req.addr[11:0] == REG_RES_INDEX) res_index <= csr_req.wdata[7:0];
      end
      res_csr_pending <= res_csr_write;
      if (res_csr_write) begin
        res_csr_voq  <= VOQ_IDX_W'(res_index);
        res_csr_rate <= csr_req.wdata[RATE_W-1:0];
      end
      if (res_csr_pending) reserved[res_csr_voq] <= res_csr_rate;
      if (tbl_take && tbl_req.we && tbl_reserved) begin
        reserved[VOQ_IDX_W'(tbl_req.addr)] <= tbl_req.wdata[RATE_W-1:0];
      end
    end
  end

  // Tell the exchange of a reservation write in the cycle after it, when reserved holds it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_write <= 1'b0;
      res_voq   <= '0;
    end else begin
      res_write <= res_csr_pending || (tbl_take && tbl_req.we && tbl_reserved);
      res_voq   <= res_csr_pending ? res_csr_voq : VOQ_IDX_W'(tbl_req.addr);
    end
  end

  // Answer the table window
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_rsp_valid <= 1'b0;
      tbl_rsp <= '0;
      tbl_barrier_done <= 1'b0;
    end else begin
      tbl_rsp_valid <= tbl_take;
      tbl_rsp <= '0;
      if (tbl_take) begin
        tbl_rsp.err <= !tbl_reserved;
        if (!tbl_req.we && tbl_reserved) begin
          tbl_rsp.rdata[RATE_W-1:0] <= reserved[VOQ_IDX_W'(tbl_req.addr)];
        end
      end

      // Answer a barrier at once, because nothing looks a reservation up on a request's behalf
      tbl_barrier_done <= tbl_barrier_req;
    end
  end

  // Report the lost control cells to the statistics
  always_comb begin
    stat_ctrl_lost = '0;
    stat_ctrl_lost.packets = STAT_EVT_PKTS_W'(ctrl_lost_pulse);
  end

  // Assertions
  a_tbl_until_run :
  assert property (@(posedge clk) disable iff (!rst_n) !run |-> !tbl_req_ready);
  a_res_write_told :
  assert property (@(posedge clk) disable iff (!rst_n) res_write |-> reserved[res_voq] == $past(
      res_csr_pending ? res_csr_rate : tbl_req.wdata[RATE_W-1:0]
  ));
  a_deq_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      deq_valid && !deq_ready |=> deq_valid && $stable(
      deq
  ));
  a_cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && !cmd_ready |=> cmd_valid && $stable(
      cmd
  ));
  a_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      burst_rsp_valid && !burst_rsp.err |-> fifo_in_ready);
  a_room_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(fifo_count) + 32'(outstanding) + 32'(next_busy) <= FIFO_DEPTH);
  a_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid && !rsp_next |-> outstanding != '0 && rsp.qid.kind == QK_VOQ &&
      rsp.qid.index == QIDX_W'(cur_voq));
  a_replay_alone :
  assert property (@(posedge clk) disable iff (!rst_n) replay |-> !rsp_valid && first_open);
  a_next_port_free :
  assert property (@(posedge clk) disable iff (!rst_n) next_start |-> !issue);
  a_next_other_voq :
  assert property (@(posedge clk) disable iff (!rst_n)
      next_busy |-> burst_state == BURST_SERVE && next_voq != cur_voq);
  a_held_of_next :
  assert property (@(posedge clk) disable iff (!rst_n) held_valid |-> next_busy || replay);
  a_inflight_limit :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(outstanding) <= MAX_INFLIGHT);
  a_open_has_deq :
  assert property (@(posedge clk) disable iff (!rst_n) burst_open |-> outstanding != '0);
  a_serve_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      (burst_open || outstanding != '0) |-> burst_state == BURST_SERVE);
  a_deq_voq :
  assert property (@(posedge clk) disable iff (!rst_n)
      deq_valid |-> deq.qid.kind == QK_VOQ &&
      (deq.qid.index == QIDX_W'(cur_voq) || (next_busy && deq.qid.index == QIDX_W'(next_voq))));
  a_hold_depth :
  assert property (@(posedge clk) disable iff (!rst_n)
      move_head |-> 32'(hold_count[head_voq]) < HOLD_DEPTH);
  a_hold_one_side :
  assert property (@(posedge clk) disable iff (!rst_n) !(move_head && hold_pop));
  a_hold_pop_has_entry :
  assert property (@(posedge clk) disable iff (!rst_n) hold_pop |-> held[pop_voq]);
  a_held_after_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_active |-> burst_state == BURST_PICK && !fifo_out_valid);
  a_stage_of_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_valid |-> drain_active && stage_voq == drain_voq);
  a_fetch_of_drain :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_pending |-> drain_active);
  a_hold_until_run :
  assert property (@(posedge clk) disable iff (!rst_n) !run |-> !evt_ready && !deq_valid);

endmodule
