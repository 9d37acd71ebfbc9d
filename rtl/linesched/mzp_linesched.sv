// Line scheduler

module mzp_linesched #(
    parameter mzp_pkg::mzp_cfg_t CFG = mzp_pkg::MZP_CFG_DEFAULT,
    parameter type deq_req_t = mzp_pkg::mzp_deq_req_t,
    parameter type deq_rsp_t = mzp_pkg::mzp_deq_rsp_t,
    parameter type qevent_t = mzp_pkg::mzp_qevent_t,
    parameter type seg_cmd_t = mzp_pkg::mzp_seg_cmd_t,
    parameter type tbl_req_t = mzp_pkg::mzp_tbl_req_t,
    parameter type tbl_rsp_t = mzp_pkg::mzp_tbl_rsp_t,
    parameter int unsigned RAM_ID_BASE = mzp_pkg::RAMID_LINESCHED_BASE,
    parameter int unsigned RAM_ID_EXT = mzp_pkg::RAMID_LINESCHED_EXT_BASE,
    localparam int unsigned NUM_RAMS = 8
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

    // Queue events from the queue manager
    input  logic    evt_valid,
    output logic    evt_ready,
    input  qevent_t evt,

    // Dequeue requests and their responses
    output logic     deq_valid,
    input  logic     deq_ready,
    output deq_req_t deq,
    input  logic     rsp_valid,
    input  deq_rsp_t rsp,

    // Output segmentation, line and processor streams
    output logic     line_cmd_valid,
    input  logic     line_cmd_ready,
    output seg_cmd_t line_cmd,
    output logic     proc_cmd_valid,
    input  logic     proc_cmd_ready,
    output seg_cmd_t proc_cmd,

    // Processor window credits from resolution
    input  logic                     proc_credit_valid,
    output logic                     proc_credit_ready,
    input  logic [mzp_pkg::PQ_W-1:0] proc_credit_queue,
    input  logic [              3:0] proc_credit_count,

    // Statistics event: window credits beyond the packets outstanding
    output mzp_pkg::mzp_stat_evt_t stat_excess
);

  import mzp_pkg::*;
  import mzp_linesched_pkg::*;

  localparam int unsigned NUM_IF = CFG.num_if;
  localparam int unsigned NUM_FLOWS = CFG.num_flows;
  localparam int unsigned NUM_CL = NUM_FLOWS + NUM_IF;
  localparam int unsigned CL_W = $clog2(NUM_CL);
  localparam int unsigned NUM_BEQ = NUM_IF * 4;
  localparam int unsigned NUM_PQ = CFG.num_proc_queues;
  localparam int unsigned IF_IDX_W = (NUM_IF > 1) ? $clog2(NUM_IF) : 1;
  localparam int unsigned PQ_IDX_W = (NUM_PQ > 1) ? $clog2(NUM_PQ) : 1;
  localparam int unsigned BEQ_IDX_W = $clog2(NUM_BEQ);

  // Requests in flight and FIFO depths
  localparam int unsigned LINE_DEPTH = 3;
  localparam int unsigned PROC_DEPTH = 2;
  localparam int unsigned MAX_INFLIGHT = (LINE_DEPTH > PROC_DEPTH) ? LINE_DEPTH : PROC_DEPTH;
  localparam int unsigned INFLIGHT_W = $clog2(MAX_INFLIGHT + 1);
  localparam int unsigned FIFO_DEPTH = 4;
  localparam int unsigned FIFO_CW = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned CMD_DEPTH = 8;
  localparam int unsigned CMD_CW = $clog2(CMD_DEPTH + 1);
  localparam int unsigned DEBT_W = 16;
  localparam int unsigned SLOTS = 4;
  localparam int unsigned HELD_DEPTH = 2;
  localparam int unsigned FLOW_IDX_W = $clog2(NUM_FLOWS);

  // Bytes that an aggregate sent again can have uncharged: its debt, the response of the cycle
  // and the packets in flight
  localparam int unsigned LEAD_BYTES = (LINE_DEPTH + 2) * MAX_PKT_BYTES;

  localparam int unsigned CARRY_W = 16;

  // A rate quantum stays below 2^17 bytes, so that it fits the deficit
  localparam logic [3:0] ROUND_SHIFT_MAX = 4'd13;
  localparam int unsigned RATE_Q_W = RATE_W + 13 - RATE_FRAC;
  localparam int unsigned DEFICIT_W = 19;
  localparam int unsigned WINDOW_W = 8;
  localparam logic signed [DEFICIT_W-1:0] MAX_OVERDRAFT = DEFICIT_W'(LINE_DEPTH * MAX_PKT_BYTES);

  // Picker latency plus one, so that a pick sees the pointer of the last turn
  localparam logic [1:0] PICK_SETTLE = 2'd3;

  localparam int unsigned RAM_IFPAR = 4;
  localparam int unsigned RAM_SHAPER = 5;
  localparam int unsigned RAM_LENS = 6;
  localparam int unsigned RAM_AHEAD = 7;

  typedef enum logic [1:0] {
    TURN_PICK,
    TURN_LOAD,
    TURN_RATE,
    TURN_SERVE
  } turn_state_e;

  // Calendar command, queued from responses and events
  typedef struct packed {
    cal_op_e op;
    logic [IF_IDX_W-1:0] iface;
    logic [CL_W-1:0] client;
    logic [FTAG_W-1:0] tag;
    logic [BNUM_W-1:0] bnum;
    logic [LEN_W-1:0] len;
    logic poison;
  } cal_cmd_t;

  // A line dequeue in flight
  typedef struct packed {
    logic [LEN_W-1:0] len;
    logic be;
    logic [FTAG_W-1:0] tag;
  } slot_t;

  // A popped client waiting for the dequeue port
  typedef struct packed {
    mzp_qid_t qid;
    slot_t slot;
  } held_t;

  // Queue state
  logic be_in_cal_cur;
  logic evt_be_in_cal;
  logic be_any_after;
  logic be_serve;
  be_drr_t be_drr;
  logic [QUANTUM_W-1:0] be_quantum;

  // Best-effort packets of a shaped interface not charged yet
  logic cur_shaped;
  logic signed [TOKEN_W-1:0] cur_tokens;
  logic be_hold;

  // Quanta from the shaper rates
  logic [3:0] round_shift;
  logic [3:0] round_eff;
  logic shaper_turn_slot;
  shaper_par_t turn_shaper;
  logic [RATE_W-1:0] turn_rate;
  logic [RATE_Q_W-1:0] rate_quantum;
  logic [NUM_IF-1:0] cal_nonempty;
  logic [NUM_IF-1:0] cal_broken;
  logic cal_broken_evt;
  logic [IF_IDX_W-1:0] cal_broken_iface;
  logic [NUM_IF-1:0] eligible;
  logic [NUM_IF-1:0] ready_if;
  logic [NUM_IF-1:0][SHIFT_W-1:0] shift;

  // Interface state
  logic [NUM_IF-1:0][CARRY_W-1:0] carry;

  // Turn of the current interface
  turn_state_e turn_state;
  logic [IF_IDX_W-1:0] cur_if;
  logic signed [DEFICIT_W-1:0] deficit;
  logic [OVERHEAD_W-1:0] overhead;
  logic [1:0] settle;
  logic [IF_IDX_W-1:0] if_ptr;
  logic if_pick_valid;
  logic [IF_IDX_W-1:0] if_pick;
  logic turn_start;
  logic turn_end;
  logic [1:0] cur_queue;
  logic [INFLIGHT_W-1:0] line_inflight;
  logic [INFLIGHT_W-1:0] line_inflight_now;
  logic signed [DEFICIT_W-1:0] deficit_now;

  // Pops and the dequeue they become
  logic pop_busy;
  logic pop_go;
  logic held_valid;
  mzp_qid_t held_qid;
  held_t held_in;
  held_t held_out;
  logic held_push;
  logic [1:0] held_count;
  logic pop_result;
  logic [2:0] pending;
  logic cal_pop_valid;
  logic cal_pop_found;
  logic [CL_W-1:0] cal_pop_client;
  logic [FTAG_W-1:0] cal_pop_tag;
  logic [INVW_W-1:0] cal_pop_inv_weight;
  logic [LEN_W-1:0] cal_pop_len;
  logic [1:0] cal_pop_count;
  be_drr_t cal_pop_drr;
  logic pop_flow;
  logic charge_valid;
  logic [LEN_W:0] charge_bytes;
  // Finish tag of the line dequeue on the port, which only the unit testbench reads
  logic [FTAG_W-1:0] deq_tag;
  logic pop_be;
  logic pop_be_idle;
  logic [DEBT_W-1:0] be_debt;
  logic [DEBT_W-1:0] be_debt_now;
  logic [DEBT_W+INVW_W-1:0] pop_charge;

  // Dequeues of an aggregate that is alone in its calendar, without a pop
  logic serve_ok;
  logic be_repeat;
  logic cal_alone;
  logic [IF_IDX_W-1:0] cal_alone_iface;
  logic cal_lead;
  logic [IF_IDX_W-1:0] cal_lead_iface;
  logic [CL_W-1:0] cal_lead_client;
  logic be_lead;
  logic [DEBT_W+INVW_W-1:0] lead_charge;
  logic [FTAG_W-1:0] lead_room;
  logic lead_fits;

  // Virtual time of the current interface while its aggregate is sent again
  logic be_base_valid;
  logic [FTAG_W-1:0] be_base;
  logic [INVW_W-1:0] be_base_inv_weight;
  logic [FTAG_W-1:0] be_vtime;
  logic [DEBT_W+INVW_W-1:0] be_vtime_charge;
  logic evt_activate;
  logic push_advance;

  // Calendar commands
  logic push_pop;
  cal_cmd_t cmd_pop;
  logic push_other;
  cal_cmd_t cmd_other;
  logic cmdq_out_valid;
  logic cmdq_out_ready;
  cal_cmd_t cmdq_out;
  logic [CMD_CW-1:0] cmdq_count;
  logic cal_cmd_valid;
  logic cal_cmd_ready;
  cal_cmd_t cal_cmd;

  // In-flight slots
  slot_t slot_out;
  logic flow_out;

  // Lengths held ahead of reserved flows
  logic cal_lens_req;
  logic cal_lens_peek;
  logic [CL_W-1:0] cal_lens_flow;
  logic cal_lens_grant;
  logic lens_res_valid;
  lens_op_e lens_res_op;
  logic [FLOW_IDX_W-1:0] lens_res_flow;
  logic [LEN_W-1:0] lens_res_len;
  logic [1:0] lens_res_count;
  logic [LEN_W-1:0] lens_res_head_len;
  logic [LEN_W-1:0] lens_res_next_len;
  logic [LEN_W-1:0] lens_res_third_len;
  logic lens_res_waiting;
  logic lens_res_stale;
  logic lens_res_uncorr;
  logic lens_push;
  logic lens_poison;
  logic lens_may_push;
  logic lens_cmd_valid;
  cal_cmd_t lens_cmd;

  // Processor port
  logic [WINDOW_W-1:0] window_rdata;
  logic [WINDOW_W-1:0] outstanding_rdata;
  logic [PQ_IDX_W-1:0] proc_pick;
  logic csr_credit;
  logic window_wr;
  logic [PQ_IDX_W-1:0] window_queue;

  // Dequeue issue
  logic line_want;
  logic proc_want;
  logic line_issue;
  logic proc_issue;
  logic deq_free;
  logic prefer_proc;

  // Responses
  logic rsp_line;
  logic rsp_be;
  logic rsp_flow;
  logic rsp_proc;
  logic rsp_good;
  seg_cmd_t rsp_cmd;
  logic line_fifo_in_ready;
  logic [FIFO_CW-1:0] line_fifo_count;
  logic be_activate_now;
  logic rq_valid;
  logic evt_go;

  // Table window and parameter RAMs
  logic flow_par_wr_en;
  logic [CL_W-1:0] flow_par_addr;
  logic [31:0] flow_par_wr_data;
  logic flow_par_rd_en;
  logic flow_par_rd_ready;
  logic flow_par_rd_valid;
  logic [31:0] flow_par_rd_data;
  logic flow_par_rd_uncorr;
  logic shaper_par_wr_en;
  logic [IF_IDX_W-1:0] shaper_par_addr;
  shaper_par_t shaper_par_wr_data;
  logic shaper_par_rd_en;
  logic shaper_rd_ready;
  logic shaper_rd_valid;
  shaper_par_t shaper_rd_data;
  logic shaper_rd_uncorr;
  logic ifpar_rd_busy;
  iface_par_t ifpar_rdata;
  logic [3:0] ram_init;
  mzp_ram_err_t [4:0] cal_ram_err;

  // Processor counters
  logic [31:0] proc_pkts;
  logic [31:0] proc_credits;
  logic [31:0] credit_events;
  logic [8:0] excess_evt;

  assign init_done = &ram_init;
  assign irq_evt = '0;

  // Hold every input until run
  assign evt_go = evt_valid && evt_ready;
  assign ready_if = cal_nonempty & eligible;

  // Pick the next interface that has a client and tokens
  mzp_rr_pick #(
      .N(NUM_IF)
  ) u_if_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (ready_if),
      .mask      ({NUM_IF{1'b1}}),
      .ptr       (if_ptr),
      .pick_valid(if_pick_valid),
      .pick      (if_pick)
  );

  // Start a turn on a picked interface that is still ready, in a cycle in which the shaper
  // parameters can be read with the interface's
  assign turn_start = (turn_state == TURN_PICK) && (settle == '0) && run && if_pick_valid &&
      ready_if[if_pick] && !ifpar_rd_busy && shaper_turn_slot;

  // Quantum of a shaped interface from its rate, over 2^round_shift cycles
  assign round_eff = (round_shift > ROUND_SHIFT_MAX) ? ROUND_SHIFT_MAX : round_shift;
  assign rate_quantum = RATE_Q_W'(((RATE_W + 16)'(turn_rate) << round_eff) >> RATE_FRAC);

  // End the turn once its deficit or tokens are spent or its calendar is empty, with nothing
  // left in flight or waiting to go back into the calendar
  assign turn_end = (turn_state == TURN_SERVE) && (line_inflight == '0) && !pop_busy && !held_valid &&
      !cal_pop_valid &&
      !cmdq_out_valid && !rq_valid && !lens_may_push && !lens_cmd_valid && cal_cmd_ready &&
      ((deficit <= 0) || !cal_nonempty[cur_if] || !eligible[cur_if]);

  // Count a response of this cycle as done, so that its slot is reused at once
  assign line_inflight_now = line_inflight - INFLIGHT_W'(rsp_line);
  assign deficit_now = deficit - ((rsp_line && rsp_good) ? DEFICIT_W'(rsp.desc.len) : '0);

  // Count the dequeues in flight and those waiting for the dequeue port, where an issue only moves
  // a dequeue from one to the other
  assign pop_result = pop_be ? !pop_be_idle : (pop_flow && cal_pop_count != '0);
  assign pending = 3'(line_inflight_now) + 3'(held_count) + 3'(pop_result);

  // Pop the next client while the turn has credit and a slot is free
  assign serve_ok = (turn_state == TURN_SERVE) && run && !pop_busy && !cal_pop_valid && !be_hold &&
      !cmdq_out_valid && !rq_valid && (deficit_now > 0) && cal_nonempty[cur_if] && eligible[cur_if] &&
      (32'(pending) < LINE_DEPTH) &&
      (32'(held_count) - 32'(line_issue) + 32'(pop_result) < HELD_DEPTH) &&
      (32'(line_fifo_count) + 32'(line_inflight) + 32'(held_count) + 32'(pop_result) < FIFO_DEPTH) &&
      (32'(cmdq_count) + 32'(line_inflight) + 32'(held_count) + 32'(pop_result) + 32'(rq_valid) +
       32'(lens_may_push) + 32'(lens_cmd_valid) + 2 <= CMD_DEPTH);
  assign pop_go = serve_ok && !be_repeat;

  // Send the aggregate again without a pop while it is the only client of the interface, no flow
  // is in flight, and its uncharged bytes are below one maximum packet. A pop could return nothing
  // else, and the bytes are charged at its next pop.
  assign be_repeat = serve_ok && ((cal_alone && (cal_alone_iface == cur_if)) || be_lead) &&
      be_base_valid && be_in_cal_cur && !flow_out && be_any_after &&
      (be_debt < DEBT_W'(MAX_PKT_BYTES)) && (32'(held_count) < HELD_DEPTH);

  // The aggregate also goes again while it heads the first bucket and its charged tag would not
  // leave that bucket, because a pop would then return it too
  assign be_lead = cal_lead && (cal_lead_iface == cur_if) &&
      (32'(cal_lead_client) == NUM_FLOWS + 32'(cur_if)) && lead_fits;

  // Check when the aggregate goes back that its largest uncharged bytes keep it in its bucket
  assign lead_room = (FTAG_W'(1) << shift[cal_cmd.iface]) -
      (cal_cmd.tag & ((FTAG_W'(1) << shift[cal_cmd.iface]) - 1'b1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead_charge <= '0;
      lead_fits   <= 1'b0;
    end else begin
      if (pop_be)
        lead_charge <= (DEBT_W + INVW_W)'(LEAD_BYTES) * (DEBT_W + INVW_W)'(cal_pop_inv_weight);
      if (cal_cmd_valid && cal_cmd_ready && cal_cmd.op == CAL_REINSERT) begin
        lead_fits <= (DEBT_W + INVW_W)'(lead_room) > lead_charge;
      end
    end
  end

  // Queued commands go before pops, so that a served client is back before the next pick
  always_comb begin
    cal_cmd_valid = cmdq_out_valid || pop_go;
    cal_cmd = cmdq_out;
    if (!cmdq_out_valid) begin
      cal_cmd = '0;
      cal_cmd.op = CAL_POP;
      cal_cmd.iface = cur_if;
    end
  end
  assign cmdq_out_ready = cal_cmd_ready;

  // Decide which stream issues a dequeue this cycle
  assign deq_free = !deq_valid || deq_ready;
  assign line_want = held_valid;
  assign line_issue = deq_free && line_want && !(proc_want && prefer_proc);
  assign proc_issue = deq_free && proc_want && !line_issue;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deq_valid <= 1'b0;
      deq <= '0;
      deq_tag <= '0;
      prefer_proc <= 1'b0;
    end else begin
      if (line_issue) begin
        deq_valid <= 1'b1;
        deq.qid <= held_qid;
        deq_tag <= held_out.slot.tag;
        prefer_proc <= 1'b1;
      end else if (proc_issue) begin
        deq_valid <= 1'b1;
        deq.qid.kind <= QK_PROC;
        deq.qid.index <= QIDX_W'(proc_pick);
        prefer_proc <= 1'b0;
      end else if (deq_ready) begin
        deq_valid <= 1'b0;
      end
    end
  end

  // Turn a popped client into the dequeue of its queue. The calendar itself puts back a flow that
  // holds its next length, and one that holds none waits out of the calendar.
  assign pop_be   = cal_pop_valid && cal_pop_found && (32'(cal_pop_client) >= NUM_FLOWS);
  assign pop_flow = cal_pop_valid && cal_pop_found && (32'(cal_pop_client) < NUM_FLOWS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_busy <= 1'b0;
    end else begin
      if (cal_pop_valid) pop_busy <= 1'b0;
      if (pop_go && cal_cmd_ready) pop_busy <= 1'b1;
    end
  end

  always_comb begin
    held_push = pop_result || be_repeat;
    held_in = '0;
    held_in.slot.tag = cal_pop_tag;
    held_in.slot.len = cal_pop_len;
    if (!pop_be && !be_repeat) begin
      held_in.qid.kind  = QK_FLOW;
      held_in.qid.index = QIDX_W'(cal_pop_client);
    end else begin
      held_in.slot.be   = 1'b1;
      held_in.qid.kind  = QK_BE;
      held_in.qid.index = QIDX_W'(cur_if) * QIDX_W'(4) + QIDX_W'(cur_queue);
    end
  end

  mzp_linesched_flight #(
      .held_t    (held_t),
      .slot_t    (slot_t),
      .HELD_DEPTH(HELD_DEPTH),
      .SLOTS     (SLOTS)
  ) u_flight (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (held_push),
      .push_data (held_in),
      .held_valid(held_valid),
      .held      (held_out),
      .held_count(held_count),
      .issue     (line_issue),
      .retire    (rsp_line),
      .slot      (slot_out),
      .flow_out  (flow_out)
  );
  assign held_qid = held_out.qid;

  // Charge the aggregate with what it sent since its last pop
  assign pop_charge = (DEBT_W + INVW_W)'(be_debt_now) * (DEBT_W + INVW_W)'(cal_pop_inv_weight);

  // Sort responses by queue kind
  assign rsp_be = rsp_valid && (rsp.qid.kind == QK_BE);
  assign rsp_flow = rsp_valid && (rsp.qid.kind == QK_FLOW);
  assign rsp_line = rsp_be || rsp_flow;
  assign rsp_proc = rsp_valid && (rsp.qid.kind == QK_PROC);
  assign rsp_good = rsp_valid && !rsp.err;
  always_comb begin
    rsp_cmd = '0;
    rsp_cmd.desc = rsp.desc;
    rsp_cmd.qid = rsp.qid;
  end

  // Bring the aggregate back after a response that found it retired, once a flow's command from
  // the lengths store has gone
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rq_valid <= 1'b0;
    else rq_valid <= be_activate_now || (rq_valid && lens_cmd_valid);
  end

  // Put the aggregate back at once, or retire it when its queues ran dry
  always_comb begin
    push_pop = pop_be || push_advance;
    cmd_pop = '0;
    cmd_pop.iface = cur_if;
    cmd_pop.client = cal_pop_client;
    if (pop_be) begin
      cmd_pop.op  = pop_be_idle ? CAL_RETIRE : CAL_REINSERT;
      cmd_pop.tag = cal_pop_tag + FTAG_W'(pop_charge);
    end else begin
      cmd_pop.op  = CAL_ADVANCE;
      cmd_pop.tag = be_vtime;
    end
    cmd_pop.bnum = BNUM_W'(cmd_pop.tag >> shift[cur_if]);
  end

  // Track the tag of the aggregate's last returned packet. The aggregate is sent again only after
  // a pop in the same turn, so that the tag it went back with is known here.
  assign be_vtime_charge = (DEBT_W + INVW_W)'(be_debt_now) * (DEBT_W + INVW_W)'(be_base_inv_weight);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      be_base_valid <= 1'b0;
      be_base <= '0;
      be_base_inv_weight <= '0;
      be_vtime <= '0;
    end else begin
      if (turn_start) be_base_valid <= 1'b0;
      else if (pop_be) be_base_valid <= 1'b1;
      if (pop_be) begin
        be_base <= cmd_pop.tag;
        be_base_inv_weight <= cal_pop_inv_weight;
        be_vtime <= cmd_pop.tag;
      end else begin
        be_vtime <= be_base + FTAG_W'(be_vtime_charge);
      end
    end
  end

  // Bring the calendar's virtual time up to the aggregate's packets sent without a pop, before a
  // new client's tag is made from it and when the turn ends. Their bytes are charged to the
  // aggregate itself only at its next pop.
  assign push_advance = be_base_valid && (turn_end || evt_activate);

  // Queue the calendar work of a response or an event, after that of a pop. A flow that waited
  // goes back once its next length arrives, and leaves for good when its queue runs empty. A
  // lengths word read uncorrectable marks the flow's interface broken through a drop.
  assign lens_poison = lens_res_valid && lens_res_uncorr &&
      (lens_res_op == LENS_APPEND || lens_res_op == LENS_CLEAR || lens_res_op == LENS_SET);
  assign lens_push = lens_poison || (lens_res_valid && lens_res_waiting &&
                                     (lens_res_op == LENS_APPEND || lens_res_op == LENS_CLEAR));

  // Queue such a command a cycle later, which keeps the lengths RAM's output off the queue's count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lens_cmd_valid <= 1'b0;
      lens_cmd <= '0;
    end else begin
      lens_cmd_valid <= lens_push;
      lens_cmd.op <= (lens_res_op == LENS_APPEND && !lens_poison) ? CAL_RESUME : CAL_DROP;
      lens_cmd.poison <= lens_poison;
      lens_cmd.iface <= cur_if;
      lens_cmd.client <= CL_W'(lens_res_flow);
      lens_cmd.len <= lens_res_len;
    end
  end

  always_comb begin
    push_other = 1'b0;
    cmd_other = '0;
    cmd_other.iface = cur_if;
    cmd_other.client = CL_W'(NUM_FLOWS) + CL_W'(cur_if);
    if (lens_cmd_valid) begin
      push_other = 1'b1;
      cmd_other  = lens_cmd;
    end else if (rq_valid) begin
      // A response can find the aggregate retired by a pop that saw no packet
      push_other   = 1'b1;
      cmd_other.op = CAL_ACTIVATE;
    end else if (evt_activate && evt.qid.kind == QK_FLOW) begin
      push_other = 1'b1;
      cmd_other.op = CAL_ACTIVATE;
      cmd_other.client = CL_W'(evt.qid.index);
      cmd_other.len = evt.head_len;
    end else if (evt_activate) begin
      push_other = 1'b1;
      cmd_other.op = CAL_ACTIVATE;
      cmd_other.client = CL_W'(NUM_FLOWS) + CL_W'(evt.qid.index >> 2);
    end
  end
  // Events that bring a client into the calendar. A packet that joins a queue already backlogged
  // brings nothing.
  assign evt_activate = evt_go && evt.nonempty && !evt.join_valid &&
      ((evt.qid.kind == QK_FLOW && 32'(evt.qid.index) < NUM_FLOWS) ||
       (evt.qid.kind == QK_BE && 32'(evt.qid.index) < NUM_BEQ && !evt_be_in_cal));

  // Events wait for a cycle without a response, pop or length store result that may queue a
  // command, and for room behind the slots in flight for an activation and the advance ahead of it.
  // They also leave the length store to a pop that asks for it.
  assign evt_ready = run && !rsp_valid && !rq_valid && !cal_pop_valid && !lens_may_push &&
      !lens_cmd_valid && !cal_lens_req &&
      (32'(cmdq_count) + 32'(line_inflight) + 32'(pop_busy) + 3 <= CMD_DEPTH);

  // Lengths held ahead, fed by responses, events and the calendar
  mzp_linesched_lens #(
      .CFG      (CFG),
      .deq_rsp_t(deq_rsp_t),
      .qevent_t (qevent_t),
      .RAM_ID   (RAM_ID_EXT)
  ) u_lens (
      .clk          (clk),
      .rst_n        (rst_n),
      .ram_ctl      (ram_ctl),
      .ram_err      (ram_err[RAM_LENS]),
      .init_done    (ram_init[3]),
      .rsp_valid    (rsp_flow),
      .rsp          (rsp),
      .evt_valid    (evt_go && evt.qid.kind == QK_FLOW),
      .evt          (evt),
      .cal_req      (cal_lens_req),
      .cal_peek     (cal_lens_peek),
      .cal_flow     (cal_lens_flow),
      .cal_grant    (cal_lens_grant),
      .may_push     (lens_may_push),
      .res_valid    (lens_res_valid),
      .res_op       (lens_res_op),
      .res_flow     (lens_res_flow),
      .res_len      (lens_res_len),
      .res_count    (lens_res_count),
      .res_head_len (lens_res_head_len),
      .res_next_len (lens_res_next_len),
      .res_third_len(lens_res_third_len),
      .res_waiting  (lens_res_waiting),
      .res_stale    (lens_res_stale),
      .res_uncorr   (lens_res_uncorr)
  );

  // Command queue with two write ports

  mzp_linesched_cmdq #(
      .cmd_t(cal_cmd_t),
      .DEPTH(CMD_DEPTH)
  ) u_cmdq (
      .clk         (clk),
      .rst_n       (rst_n),
      .first_valid (push_pop),
      .first       (cmd_pop),
      .second_valid(push_other),
      .second      (cmd_other),
      .out_valid   (cmdq_out_valid),
      .out_ready   (cmdq_out_ready),
      .out         (cmdq_out),
      .count       (cmdq_count)
  );

  assign ram_err[3:0] = cal_ram_err[3:0];
  assign ram_err[RAM_AHEAD] = cal_ram_err[4];

  mzp_linesched_cal #(
      .CFG         (CFG),
      .RAM_ID_BASE (RAM_ID_BASE),
      .RAM_ID_AHEAD(RAM_ID_EXT + 1)
  ) u_cal (
      .clk           (clk),
      .rst_n         (rst_n),
      .ram_ctl       (ram_ctl),
      .ram_err       (cal_ram_err),
      .init_done     (ram_init[0]),
      .shift         (shift),
      .nonempty      (cal_nonempty),
      .cmd_valid     (cal_cmd_valid),
      .cmd_ready     (cal_cmd_ready),
      .cmd_op        (cal_cmd.op),
      .cmd_iface     (cal_cmd.iface),
      .cmd_client    (cal_cmd.client),
      .cmd_tag       (cal_cmd.tag),
      .cmd_len       (cal_cmd.len),
      .cmd_bnum      (cal_cmd.bnum),
      .cmd_poison    (cal_cmd.poison),
      .pop_valid     (cal_pop_valid),
      .pop_found     (cal_pop_found),
      .pop_client    (cal_pop_client),
      .pop_tag       (cal_pop_tag),
      .pop_inv_weight(cal_pop_inv_weight),
      .pop_len       (cal_pop_len),
      .pop_count     (cal_pop_count),
      .pop_drr       (cal_pop_drr),
      .lens_req      (cal_lens_req),
      .lens_peek     (cal_lens_peek),
      .lens_flow     (cal_lens_flow),
      .lens_grant    (cal_lens_grant),
      .lens_count    (lens_res_count),
      .lens_head_len (lens_res_head_len),
      .lens_next_len (lens_res_next_len),
      .lens_third_len(lens_res_third_len),
      .lens_stale    (lens_res_stale),
      .lens_uncorr   (lens_res_uncorr),
      .drr_in        (be_drr),
      .alone         (cal_alone),
      .alone_iface   (cal_alone_iface),
      .lead          (cal_lead),
      .lead_iface    (cal_lead_iface),
      .lead_client   (cal_lead_client),
      .broken        (cal_broken),
      .broken_evt    (cal_broken_evt),
      .broken_iface  (cal_broken_iface),
      .par_wr_en     (flow_par_wr_en),
      .par_wr_addr   (flow_par_addr),
      .par_wr_data   (flow_par_wr_data),
      .par_rd_en     (flow_par_rd_en),
      .par_rd_ready  (flow_par_rd_ready),
      .par_rd_addr   (flow_par_addr),
      .par_rd_valid  (flow_par_rd_valid),
      .par_rd_data   (flow_par_rd_data),
      .par_rd_uncorr (flow_par_rd_uncorr)
  );

  // Charge a flow's packet when it is popped, with the head length its tag was made from, and a
  // best-effort packet when its response returns; both belong to the current interface
  always_comb begin
    charge_bytes = '0;
    if (pop_result && !pop_be) charge_bytes = charge_bytes + (LEN_W + 1)'(cal_pop_len);
    if (rsp_be && rsp_good) charge_bytes = charge_bytes + (LEN_W + 1)'(rsp.desc.len);
    if (pop_result && !pop_be) charge_bytes = charge_bytes + (LEN_W + 1)'(overhead);
    if (rsp_be && rsp_good) charge_bytes = charge_bytes + (LEN_W + 1)'(overhead);
    charge_valid = (pop_result && !pop_be) || (rsp_be && rsp_good);
  end

  // Shapers, charged with every packet of the line and its framing overhead
  mzp_linesched_shaper #(
      .CFG   (CFG),
      .RAM_ID(RAM_ID_BASE + RAM_SHAPER)
  ) u_shaper (
      .clk          (clk),
      .rst_n        (rst_n),
      .run          (run),
      .ram_ctl      (ram_ctl),
      .ram_err      (ram_err[RAM_SHAPER]),
      .init_done    (ram_init[2]),
      .charge_valid (charge_valid),
      .charge_iface (cur_if),
      .charge_bytes (charge_bytes),
      .refund_valid (rsp_flow && !rsp_good),
      .refund_bytes ((LEN_W + 1)'(slot_out.len) + (LEN_W + 1)'(overhead)),
      .eligible     (eligible),
      .charge_shaped(cur_shaped),
      .charge_tokens(cur_tokens),
      .turn_slot    (shaper_turn_slot),
      .turn_rd      (turn_start),
      .turn_iface   (if_pick),
      .turn_par     (turn_shaper),
      .par_wr_en    (shaper_par_wr_en),
      .par_wr_addr  (shaper_par_addr),
      .par_wr_data  (shaper_par_wr_data),
      .par_rd_en    (shaper_par_rd_en),
      .par_rd_ready (shaper_rd_ready),
      .par_rd_addr  (shaper_par_addr),
      .par_rd_valid (shaper_rd_valid),
      .par_rd_data  (shaper_rd_data),
      .par_rd_uncorr(shaper_rd_uncorr)
  );

  // Table window with the interface parameters, read at the start of each turn
  mzp_linesched_tbl #(
      .CFG      (CFG),
      .tbl_req_t(tbl_req_t),
      .tbl_rsp_t(tbl_rsp_t),
      .RAM_ID   (RAM_ID_BASE + RAM_IFPAR)
  ) u_tbl (
      .clk             (clk),
      .rst_n           (rst_n),
      .run             (run),
      .ram_ctl         (ram_ctl),
      .ram_err         (ram_err[RAM_IFPAR]),
      .init_done       (ram_init[1]),
      .tbl_req_valid   (tbl_req_valid),
      .tbl_req_ready   (tbl_req_ready),
      .tbl_req         (tbl_req),
      .tbl_rsp_valid   (tbl_rsp_valid),
      .tbl_rsp         (tbl_rsp),
      .tbl_barrier_req (tbl_barrier_req),
      .tbl_barrier_done(tbl_barrier_done),
      .cal_idle        (cal_cmd_ready),
      .turn_rd         (turn_start),
      .turn_iface      (if_pick),
      .turn_rd_busy    (ifpar_rd_busy),
      .iface_par       (ifpar_rdata),
      .shift           (shift),
      .flow_wr_en      (flow_par_wr_en),
      .flow_addr       (flow_par_addr),
      .flow_wr_data    (flow_par_wr_data),
      .flow_rd_en      (flow_par_rd_en),
      .flow_rd_ready   (flow_par_rd_ready),
      .flow_rd_valid   (flow_par_rd_valid),
      .flow_rd_data    (flow_par_rd_data),
      .flow_rd_uncorr  (flow_par_rd_uncorr),
      .shaper_wr_en    (shaper_par_wr_en),
      .shaper_addr     (shaper_par_addr),
      .shaper_wr_data  (shaper_par_wr_data),
      .shaper_rd_en    (shaper_par_rd_en),
      .shaper_rd_ready (shaper_rd_ready),
      .shaper_rd_valid (shaper_rd_valid),
      .shaper_rd_data  (shaper_rd_data),
      .shaper_rd_uncorr(shaper_rd_uncorr)
  );

  // Track the turn, its deficit and the requests in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_state <= TURN_PICK;
      cur_if <= '0;
      deficit <= '0;
      overhead <= '0;
      settle <= '0;
      if_ptr <= IF_IDX_W'(NUM_IF - 1);
      line_inflight <= '0;
      carry <= '0;
      be_quantum <= '0;
      turn_rate <= '0;
    end else begin
      if (settle != '0) settle <= settle - 1'b1;

      if (turn_start) begin
        turn_state <= TURN_LOAD;
        cur_if <= if_pick;
      end else if (turn_state == TURN_LOAD) begin
        // Take the quantum from the table word, or from the rate in one more cycle
        turn_state <= (round_shift != '0 && turn_shaper.enable) ? TURN_RATE : TURN_SERVE;
        deficit <= DEFICIT_W'(ifpar_rdata.quantum_x ^ QUANTUM_DEFAULT) - DEFICIT_W'(carry[cur_if]);
        overhead <= ifpar_rdata.overhead;
        be_quantum <= ifpar_rdata.be_quantum;
        turn_rate <= turn_shaper.rate;
      end else if (turn_state == TURN_RATE) begin
        turn_state <= TURN_SERVE;
        deficit <= DEFICIT_W'(rate_quantum) - DEFICIT_W'(carry[cur_if]);
      end else if (turn_end) begin
        // Keep an overdraft for the next round, and forget unused credit
        turn_state <= TURN_PICK;
        carry[cur_if] <= (deficit < 0) ? CARRY_W'(-deficit) : '0;
        if_ptr <= cur_if;
        settle <= PICK_SETTLE;
      end else if (rsp_line && rsp_good) begin
        deficit <= deficit_now;
      end

      line_inflight <= line_inflight_now + INFLIGHT_W'(line_issue);
    end
  end

  // Hold a shaped interface while its bucket cannot pay for the best-effort packets uncharged
  mzp_linesched_behold #(
      .CFG        (CFG),
      .deq_rsp_t  (deq_rsp_t),
      .MAX_PENDING(LINE_DEPTH + HELD_DEPTH)
  ) u_behold (
      .clk       (clk),
      .rst_n     (rst_n),
      .turn_start(turn_start),
      .turn_iface(if_pick),
      .cur_if    (cur_if),
      .overhead  (overhead),
      .serve     (be_serve),
      .rsp_be    (rsp_be),
      .rsp_good  (rsp_good),
      .rsp       (rsp),
      .shaped    (cur_shaped),
      .tokens    (cur_tokens),
      .hold      (be_hold)
  );

  // Best-effort queues and the deficit round robin among them
  assign be_serve = held_push && held_in.slot.be;

  mzp_linesched_beq #(
      .CFG   (CFG),
      .DEBT_W(DEBT_W)
  ) u_beq (
      .clk           (clk),
      .rst_n         (rst_n),
      .cur_if        (cur_if),
      .quantum       (be_quantum),
      .evt_valid     (evt_go && evt.qid.kind == QK_BE && 32'(evt.qid.index) < NUM_BEQ),
      .evt_queue     (BEQ_IDX_W'(evt.qid.index)),
      .evt_nonempty  (evt.nonempty),
      .evt_in_cal    (evt_be_in_cal),
      .rsp_valid     (rsp_be && 32'(rsp.qid.index) < NUM_BEQ),
      .rsp_good      (rsp_good),
      .rsp_queue     (BEQ_IDX_W'(rsp.qid.index)),
      .rsp_next_valid(rsp.next_valid),
      .rsp_len       (rsp.desc.len),
      .pop           (pop_be),
      .load          (pop_be && !be_base_valid),
      .pop_drr       (cal_pop_drr),
      .pop_idle      (pop_be_idle),
      .drr           (be_drr),
      .serve         (be_serve),
      .queue         (cur_queue),
      .any_after     (be_any_after),
      .in_cal        (be_in_cal_cur),
      .activate_now  (be_activate_now),
      .debt          (be_debt),
      .debt_now      (be_debt_now)
  );

  // Processor port with its windows

  mzp_linesched_proc #(
      .CFG      (CFG),
      .deq_rsp_t(deq_rsp_t),
      .qevent_t (qevent_t),
      .seg_cmd_t(seg_cmd_t)
  ) u_proc (
      .clk              (clk),
      .rst_n            (rst_n),
      .run              (run),
      .evt_go           (evt_go),
      .evt              (evt),
      .rsp_valid        (rsp_valid),
      .rsp              (rsp),
      .proc_want        (proc_want),
      .proc_pick        (proc_pick),
      .proc_issue       (proc_issue),
      .proc_credit_valid(proc_credit_valid),
      .proc_credit_ready(proc_credit_ready),
      .proc_credit_queue(proc_credit_queue),
      .proc_credit_count(proc_credit_count),
      .csr_credit       (csr_credit),
      .csr_credit_queue (csr_req.wdata[13:8]),
      .csr_credit_count (csr_req.wdata[7:0]),
      .window_wr        (window_wr),
      .window_queue     (window_queue),
      .window_wdata     (csr_req.wdata[WINDOW_W-1:0]),
      .window_rdata     (window_rdata),
      .outstanding_rdata(outstanding_rdata),
      .proc_cmd_valid   (proc_cmd_valid),
      .proc_cmd_ready   (proc_cmd_ready),
      .proc_cmd         (proc_cmd),
      .proc_pkts        (proc_pkts),
      .proc_credits     (proc_credits),
      .credit_events    (credit_events),
      .excess_evt       (excess_evt)
  );

  // Report the excess credits to the statistics
  always_comb begin
    stat_excess = '0;
    stat_excess.packets = STAT_EVT_PKTS_W'(excess_evt);
  end

  // Command FIFOs toward output segmentation
  mzp_fifo #(
      .T    (seg_cmd_t),
      .DEPTH(FIFO_DEPTH)
  ) u_line_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rsp_line && rsp_good),
      .in_ready (line_fifo_in_ready),
      .in_data  (rsp_cmd),
      .out_valid(line_cmd_valid),
      .out_ready(line_cmd_ready),
      .out_data (line_cmd),
      .count    (line_fifo_count)
  );


  // Registers and counters
  mzp_linesched_regs #(
      .CFG(CFG)
  ) u_regs (
      .clk              (clk),
      .rst_n            (rst_n),
      .csr_req          (csr_req),
      .csr_rsp          (csr_rsp),
      .line_pkt         (rsp_line && rsp_good),
      .flow_pkt         (rsp_flow && rsp_good),
      .line_len         (rsp.desc.len),
      .empty_deq        (rsp_valid && rsp.err),
      .turn             (turn_start),
      .flow_event       (evt_go && evt.qid.kind == QK_FLOW),
      .broken_evt       (cal_broken_evt),
      .broken_iface     (8'(cal_broken_iface)),
      .proc_pkts        (proc_pkts),
      .proc_credits     (proc_credits),
      .credit_events    (credit_events),
      .window_rdata     (window_rdata),
      .outstanding_rdata(outstanding_rdata),
      .round_shift      (round_shift),
      .csr_credit       (csr_credit),
      .window_wr        (window_wr),
      .window_queue     (window_queue)
  );

  // Signals that no logic here reads
  logic unused;
  assign unused = ^{evt.head_nchunks, rsp.next_nchunks, deq_tag, slot_out.tag,
                    ifpar_rdata.shift, turn_shaper.burst, cal_broken};

  // Assertions
  a_deq_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      deq_valid && !deq_ready |=> deq_valid && $stable(
      deq
  ));
  a_line_cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      line_cmd_valid && !line_cmd_ready |=> line_cmd_valid && $stable(
      line_cmd
  ));
  a_line_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_line && rsp_good |-> line_fifo_in_ready);
  a_held_single :
  assert property (@(posedge clk) disable iff (!rst_n) held_count == 2'd2 |-> !held_push);
  a_slot_kind :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_line |-> slot_out.be == rsp_be);
  a_rsp_kind :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> rsp_line || rsp_proc);
  a_line_inflight :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(line_inflight_now) + 32'(line_issue) <= LINE_DEPTH && !(rsp_line && line_inflight == '0));
  a_overdraft :
  assert property (@(posedge clk) disable iff (!rst_n) turn_end |-> deficit > -MAX_OVERDRAFT);
  a_advance_alone :
  assert property (@(posedge clk) disable iff (!rst_n) push_advance |-> !pop_be);
  a_repeat_alone :
  assert property (@(posedge clk) disable iff (!rst_n) be_repeat |-> !pop_go && !cal_pop_valid);
  a_hold_until_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      !run |-> !evt_ready && !proc_credit_ready && !deq_valid && !tbl_req_ready);

endmodule
