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
    localparam int unsigned NUM_RAMS = 6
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
  localparam int unsigned CMD_PW = $clog2(CMD_DEPTH);
  localparam int unsigned DEBT_W = 16;
  localparam int unsigned SLOTS = 4;
  localparam int unsigned HELD_DEPTH = 2;
  localparam int unsigned SLOT_PW = 2;
  localparam int unsigned MIN_LEN_SHIFT = 6;

  // Bytes that an aggregate sent again can have uncharged: its debt, the response of the cycle
  // and the packets in flight
  localparam int unsigned LEAD_BYTES = (LINE_DEPTH + 2) * MAX_PKT_BYTES;

  localparam int unsigned CARRY_W = 16;
  localparam int unsigned DEFICIT_W = 19;
  localparam int unsigned WINDOW_W = 8;
  localparam logic signed [DEFICIT_W-1:0] MAX_OVERDRAFT = DEFICIT_W'(LINE_DEPTH * MAX_PKT_BYTES);

  // Picker latency plus one, so that a pick sees the pointer of the last turn
  localparam logic [1:0] PICK_SETTLE = 2'd3;

  // Register offsets
  localparam logic [11:0] REG_LINE_PKTS = 12'h000;
  localparam logic [11:0] REG_LINE_BYTES = 12'h004;
  localparam logic [11:0] REG_PROC_PKTS = 12'h008;
  localparam logic [11:0] REG_EMPTY_DEQS = 12'h00C;
  localparam logic [11:0] REG_TURNS = 12'h010;
  localparam logic [11:0] REG_PROC_CREDITS = 12'h014;
  localparam logic [11:0] REG_CREDIT_EVENTS = 12'h018;
  localparam logic [11:0] REG_FLOW_EVENTS = 12'h01C;
  localparam logic [11:0] REG_EXCESS_CREDITS = 12'h020;
  localparam logic [11:0] REG_PROC_CREDIT = 12'h024;
  localparam logic [11:0] REG_FLOW_PKTS = 12'h028;
  localparam logic [11:0] REG_PROC_WINDOW = 12'h800;
  localparam logic [11:0] REG_PROC_OUTSTANDING = 12'hC00;

  localparam int unsigned RAM_IFPAR = 4;
  localparam int unsigned RAM_SHAPER = 5;

  typedef enum logic [1:0] {
    TURN_PICK,
    TURN_LOAD,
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
  } cal_cmd_t;

  // A line dequeue in flight
  typedef struct packed {
    logic [LEN_W-1:0] len;
    logic [FTAG_W-1:0] floor;
    logic be;
    logic [CL_W-1:0] client;
    logic [FTAG_W-1:0] tag;
    logic [INVW_W-1:0] inv_weight;
  } slot_t;

  // Lower bound of the next tag of a flow in flight
  typedef struct packed {
    logic valid;
    logic [FTAG_W-1:0] tag;
  } floor_t;

  // Calendar work of a line response
  typedef struct packed {
    logic flow;
    logic reinsert;
    logic [IF_IDX_W-1:0] iface;
    logic [CL_W-1:0] client;
    logic [FTAG_W-1:0] tag;
    logic [INVW_W-1:0] inv_weight;
    logic [LEN_W-1:0] len;
  } rsp_work_t;

  // A popped client waiting for the dequeue port
  typedef struct packed {
    mzp_qid_t qid;
    slot_t slot;
  } held_t;

  // Queue state
  logic [NUM_BEQ-1:0] be_active;
  logic [NUM_IF-1:0] be_in_cal;
  logic [NUM_IF-1:0] cal_nonempty;
  logic [NUM_IF-1:0] eligible;
  logic [NUM_IF-1:0] ready_if;
  logic [NUM_IF-1:0][SHIFT_W-1:0] shift;

  // Interface state
  logic [NUM_IF-1:0][CARRY_W-1:0] carry;
  logic [NUM_IF-1:0][1:0] queue_ptr;

  // Turn of the current interface
  turn_state_e turn_state;
  logic [IF_IDX_W-1:0] cur_if;
  logic signed [DEFICIT_W-1:0] deficit;
  logic [OVERHEAD_W-1:0] overhead;
  logic [1:0] settle;
  logic [IF_IDX_W-1:0] if_ptr;
  logic if_pick_valid;
  logic [IF_IDX_W-1:0] if_pick;
  logic [3:0] cur_active;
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
  slot_t held_slot;
  held_t held_in;
  held_t held_out;
  logic held_push;
  logic held_in_ready;
  logic [1:0] held_count;
  logic pop_result;
  logic [2:0] pending;
  logic cal_pop_valid;
  logic cal_pop_found;
  logic [CL_W-1:0] cal_pop_client;
  logic [FTAG_W-1:0] cal_pop_tag;
  logic [INVW_W-1:0] cal_pop_inv_weight;
  logic [LEN_W-1:0] cal_pop_len;
  logic charge_valid;
  logic [LEN_W:0] charge_bytes;
  // Finish tag of the line dequeue on the port, which only the unit testbench reads
  logic [FTAG_W-1:0] deq_tag;
  logic pop_be;
  logic pop_be_idle;
  logic [NUM_IF-1:0][DEBT_W-1:0] be_debt;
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

  // Calendar commands
  logic push_pop;
  cal_cmd_t cmd_pop;
  logic push_other;
  cal_cmd_t cmd_other;
  cal_cmd_t [CMD_DEPTH-1:0] cmdq_mem;
  logic [CMD_PW-1:0] cmdq_rd;
  logic [CMD_PW-1:0] cmdq_wr;
  logic [CMD_CW-1:0] cmdq_pushes;
  logic cmdq_out_valid;
  logic cmdq_out_ready;
  cal_cmd_t cmdq_out;
  logic [CMD_CW-1:0] cmdq_count;
  logic cal_cmd_valid;
  logic cal_cmd_ready;
  cal_cmd_t cal_cmd;

  // In-flight slots
  logic slot_out_valid;
  slot_t slot_out;
  slot_t [SLOTS-1:0] slots;
  logic [SLOTS-1:0] slot_used;
  logic [SLOT_PW-1:0] slot_rd;
  logic [SLOT_PW-1:0] slot_wr;
  logic floor_valid;
  logic [FTAG_W-1:0] floor_tag;
  logic floor_next_valid;
  logic [FTAG_W-1:0] floor_next;
  logic pop_wait;
  logic rsp_since_pop;

  // Processor port
  logic [WINDOW_W-1:0] window_rdata;
  logic [WINDOW_W-1:0] outstanding_rdata;
  logic [PQ_IDX_W-1:0] proc_pick;
  logic csr_credit;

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
  logic [3:0] be_after;
  logic [LEN_W+INVW_W-1:0] rsp_charge;
  logic be_activate_now;
  logic rq_valid;
  rsp_work_t rq;
  logic evt_go;
  logic [IF_IDX_W-1:0] evt_be_if;

  // Table window
  logic tbl_flow;
  logic tbl_iface;
  logic tbl_shaper;
  logic tbl_go;
  logic tbl_rd_q;
  logic tbl_held_valid;
  tbl_req_t tbl_held;
  logic tbl_port_free;
  logic tbl_done_q;
  tbl_rsp_t tbl_answer;
  logic tbl_bad_q;
  logic [1:0] tbl_kind_q;
  logic flow_par_rd_ready;
  logic flow_par_rd_valid;
  logic [31:0] flow_par_rd_data;
  logic flow_par_rd_uncorr;
  logic shaper_rd_ready;
  logic shaper_rd_valid;
  shaper_par_t shaper_rd_data;
  logic shaper_rd_uncorr;
  logic ifpar_rd;
  logic ifpar_rd_busy;
  logic [IF_IDX_W-1:0] ifpar_rd_addr;
  iface_par_t ifpar_rdata;
  logic ifpar_uncorr;
  iface_par_t ifpar_wdata;
  logic barrier_pending;
  logic [2:0] ram_init;
  logic unused_rvalid;
  logic unused_corr;

  // Register access
  logic csr_hit;
  logic [11:0] csr_offset;
  logic csr_window;
  logic csr_outstanding;
  logic [PQ_IDX_W-1:0] csr_queue;
  logic [31:0] csr_rdata;
  logic csr_decoded;

  // Counters
  logic [31:0] line_pkts;
  logic [31:0] line_bytes;
  logic [31:0] proc_pkts;
  logic [31:0] empty_deqs;
  logic [31:0] turns;
  logic [31:0] proc_credits;
  logic [31:0] credit_events;
  logic [31:0] flow_events;
  logic [31:0] excess_credits;
  logic [8:0] excess_evt;
  logic [31:0] flow_pkts;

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

  // Start a turn on a picked interface that is still ready
  assign turn_start = (turn_state == TURN_PICK) && (settle == '0) && run && if_pick_valid &&
      ready_if[if_pick] && !ifpar_rd_busy;
  assign cur_active = be_active[cur_if*4+:4];

  // End the turn once its deficit or tokens are spent or its calendar is empty, with nothing
  // left in flight or waiting to go back into the calendar
  assign turn_end = (turn_state == TURN_SERVE) && (line_inflight == '0) && !pop_busy && !held_valid &&
      !cal_pop_valid &&
      !cmdq_out_valid && !rq_valid && cal_cmd_ready &&
      ((deficit <= 0) || !cal_nonempty[cur_if] || !eligible[cur_if]);

  // Serve the interface's four best-effort queues in turn
  always_comb begin
    logic [1:0] candidate;
    cur_queue = queue_ptr[cur_if];
    for (int k = 3; k >= 0; k--) begin
      candidate = queue_ptr[cur_if] + 2'(k);
      if (cur_active[candidate]) cur_queue = candidate;
    end
  end

  // Count a response of this cycle as done, so that its slot is reused at once
  assign line_inflight_now = line_inflight - INFLIGHT_W'(rsp_line);
  assign deficit_now = deficit - ((rsp_line && rsp_good) ? DEFICIT_W'(rsp.desc.len) : '0);

  // Count the dequeues in flight and those waiting for the dequeue port, where an issue only moves
  // a dequeue from one to the other
  assign pop_result = cal_pop_valid && cal_pop_found && !pop_be_idle;
  assign pending = 3'(line_inflight_now) + 3'(held_count) + 3'(pop_result);

  // Pop the next client while the turn has credit and a slot is free
  assign serve_ok = (turn_state == TURN_SERVE) && run && !pop_busy && !cal_pop_valid && !pop_wait &&
      !cmdq_out_valid && !rq_valid && (deficit_now > 0) && cal_nonempty[cur_if] && eligible[cur_if] &&
      (32'(pending) < LINE_DEPTH) &&
      (32'(held_count) - 32'(line_issue) + 32'(pop_result) < HELD_DEPTH) &&
      (32'(line_fifo_count) + 32'(line_inflight) + 32'(held_count) + 32'(pop_result) < FIFO_DEPTH) &&
      (32'(cmdq_count) + 32'(line_inflight) + 32'(held_count) + 32'(pop_result) + 32'(rq_valid) + 2 <=
       CMD_DEPTH);
  assign pop_go = serve_ok && !be_repeat;

  // Send the aggregate again without a pop while it is the only client of the interface, no flow
  // is in flight, and its uncharged bytes are below one maximum packet. A pop could return nothing
  // else, and the bytes are charged at its next pop.
  assign be_repeat = serve_ok && ((cal_alone && (cal_alone_iface == cur_if)) || be_lead) &&
      be_in_cal[cur_if] && !floor_valid && (be_after != '0) &&
      (be_debt[cur_if] < DEBT_W'(MAX_PKT_BYTES)) && (32'(held_count) < HELD_DEPTH);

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
        deq_tag <= held_slot.tag;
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

  // Turn a popped client into the dequeue of its queue
  assign pop_be = cal_pop_valid && cal_pop_found && (32'(cal_pop_client) >= NUM_FLOWS);
  assign pop_be_idle = pop_be && (be_after == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_busy <= 1'b0;
      pop_wait <= 1'b0;
      rsp_since_pop <= 1'b0;
    end else begin
      if (cal_pop_valid) pop_busy <= 1'b0;
      if (pop_go && cal_cmd_ready) pop_busy <= 1'b1;

      // Try again after a response, once a pop found nothing it may serve; a response that came
      // while the pop ran may already have lifted the floor
      if (pop_go && cal_cmd_ready) rsp_since_pop <= rsp_line;
      else if (rsp_line) rsp_since_pop <= 1'b1;
      if (cal_pop_valid && !cal_pop_found && !rsp_since_pop && !rsp_line) pop_wait <= 1'b1;
      else if (rsp_line || turn_state != TURN_SERVE) pop_wait <= 1'b0;
    end
  end

  always_comb begin
    held_push = pop_result || be_repeat;
    held_in = '0;
    held_in.slot.client = be_repeat ? CL_W'(NUM_FLOWS) + CL_W'(cur_if) : cal_pop_client;
    held_in.slot.tag = cal_pop_tag;
    held_in.slot.inv_weight = cal_pop_inv_weight;
    held_in.slot.len = cal_pop_len;
    held_in.slot.floor = cal_pop_tag + FTAG_W'({cal_pop_inv_weight, MIN_LEN_SHIFT'(0)});
    if (!pop_be && !be_repeat) begin
      held_in.qid.kind  = QK_FLOW;
      held_in.qid.index = QIDX_W'(cal_pop_client);
    end else begin
      held_in.slot.be   = 1'b1;
      held_in.qid.kind  = QK_BE;
      held_in.qid.index = QIDX_W'(cur_if) * QIDX_W'(4) + QIDX_W'(cur_queue);
    end
  end

  mzp_fifo #(
      .T    (held_t),
      .DEPTH(HELD_DEPTH)
  ) u_held (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (held_push),
      .in_ready (held_in_ready),
      .in_data  (held_in),
      .out_valid(held_valid),
      .out_ready(line_issue),
      .out_data (held_out),
      .count    (held_count)
  );
  assign held_qid = held_out.qid;
  assign held_slot = held_out.slot;

  // Charge the best-effort aggregate with what it sent since its last pop
  assign be_debt_now = be_debt[cur_if] + ((rsp_be && rsp_good) ? DEBT_W'(rsp.desc.len) : '0);
  assign pop_charge = (DEBT_W + INVW_W)'(be_debt_now) * (DEBT_W + INVW_W)'(cal_pop_inv_weight);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < NUM_IF; i++) be_debt[i] <= '0;
    end else if (pop_be) begin
      be_debt[cur_if] <= '0;
    end else if (rsp_be && rsp_good) begin
      be_debt[cur_if] <= be_debt_now;
    end
  end

  // Remember each line dequeue until its response
  assign slot_out = slots[slot_rd];
  assign slot_out_valid = slot_used[slot_rd];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slots <= '0;
      slot_used <= '0;
      slot_rd <= '0;
      slot_wr <= '0;
    end else begin
      if (line_issue) begin
        slots[slot_wr] <= held_slot;
        slot_used[slot_wr] <= 1'b1;
        slot_wr <= slot_wr + 1'b1;
      end
      if (rsp_line) begin
        slot_used[slot_rd] <= 1'b0;
        slot_rd <= slot_rd + 1'b1;
      end
    end
  end

  // Lower of two floors
  function automatic floor_t lower(floor_t a, floor_t b);
    if (!a.valid) return b;
    if (!b.valid) return a;
    return ($signed(a.tag - b.tag) < 0) ? a : b;
  endfunction

  // A flow in flight will come back no earlier than one minimum packet after its tag, so no
  // client behind that may be popped before it returns. The floor is registered from the
  // entries that will be in flight or waiting in the next cycle, by a tree of comparisons.
  always_comb begin
    floor_t entry[SLOTS+2];
    floor_t low;
    entry[0].valid = held_valid && !held_slot.be;
    entry[0].tag   = held_slot.floor;
    entry[1].valid = held_push && !held_in.slot.be;
    entry[1].tag   = held_in.slot.floor;
    for (int n = 0; n < SLOTS; n++) begin
      entry[n+2].valid = slot_used[n] && !slots[n].be && !(rsp_line && SLOT_PW'(n) == slot_rd);
      entry[n+2].tag   = slots[n].floor;
    end
    low = lower(lower(lower(entry[0], entry[1]), lower(entry[2], entry[3])),
                lower(entry[4], entry[5]));
    floor_next_valid = low.valid;
    floor_next = low.tag;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      floor_valid <= 1'b0;
      floor_tag   <= '0;
    end else begin
      floor_valid <= floor_next_valid;
      floor_tag   <= floor_next;
    end
  end

  // Sort responses by queue kind
  assign rsp_be   = rsp_valid && (rsp.qid.kind == QK_BE);
  assign rsp_flow = rsp_valid && (rsp.qid.kind == QK_FLOW);
  assign rsp_line = rsp_be || rsp_flow;
  assign rsp_proc = rsp_valid && (rsp.qid.kind == QK_PROC);
  assign rsp_good = rsp_valid && !rsp.err;
  always_comb begin
    rsp_cmd = '0;
    rsp_cmd.desc = rsp.desc;
    rsp_cmd.qid = rsp.qid;
  end

  // Best-effort queues of the interface once this response is applied
  always_comb begin
    be_after = cur_active;
    if (rsp_be) be_after[rsp.qid.index[1:0]] = rsp.next_valid;
  end

  // Keep the calendar work of a response for the next cycle, which takes the product off the
  // response's path
  assign be_activate_now = rsp_be && (be_after != '0) && !be_in_cal[cur_if] && !pop_be;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_valid <= 1'b0;
      rq <= '0;
    end else begin
      rq_valid <= rsp_flow || be_activate_now;
      rq.flow <= rsp_flow;
      rq.reinsert <= rsp_good && rsp.next_valid;
      rq.iface <= cur_if;
      rq.client <= rsp_flow ? slot_out.client : CL_W'(NUM_FLOWS) + CL_W'(cur_if);
      rq.tag <= slot_out.tag;
      rq.inv_weight <= slot_out.inv_weight;
      rq.len <= rsp.next_len;
    end
  end

  // The next tag of a flow takes its new head's length
  assign rsp_charge = (LEN_W + INVW_W)'(rq.len) * (LEN_W + INVW_W)'(rq.inv_weight);

  // Put the aggregate back at once, or retire it when its queues ran dry
  always_comb begin
    push_pop = pop_be;
    cmd_pop = '0;
    cmd_pop.op = pop_be_idle ? CAL_RETIRE : CAL_REINSERT;
    cmd_pop.iface = cur_if;
    cmd_pop.client = cal_pop_client;
    cmd_pop.tag = cal_pop_tag + FTAG_W'(pop_charge);
    cmd_pop.bnum = BNUM_W'(cmd_pop.tag >> shift[cur_if]);
  end

  // Queue the calendar work of a response or an event, after that of a pop
  always_comb begin
    push_other = 1'b0;
    cmd_other = '0;
    cmd_other.iface = rq.iface;
    cmd_other.client = rq.client;
    cmd_other.tag = rq.tag;
    if (rq_valid && rq.flow) begin
      push_other = 1'b1;
      cmd_other.op = rq.reinsert ? CAL_REINSERT : CAL_RETIRE;
      cmd_other.len = rq.len;
      if (rq.reinsert) cmd_other.tag = rq.tag + FTAG_W'(rsp_charge);
      cmd_other.bnum = BNUM_W'(cmd_other.tag >> shift[rq.iface]);
    end else if (rq_valid) begin
      // A response can find the aggregate retired by a pop that saw no packet
      push_other   = 1'b1;
      cmd_other.op = CAL_ACTIVATE;
    end else if (evt_go && evt.qid.kind == QK_FLOW && evt.nonempty &&
                 32'(evt.qid.index) < NUM_FLOWS) begin
      push_other = 1'b1;
      cmd_other.op = CAL_ACTIVATE;
      cmd_other.client = CL_W'(evt.qid.index);
      cmd_other.len = evt.head_len;
    end else if (evt_go && evt.qid.kind == QK_BE && evt.nonempty && 32'(evt.qid.index) < NUM_BEQ &&
                 !be_in_cal[evt_be_if]) begin
      push_other = 1'b1;
      cmd_other.op = CAL_ACTIVATE;
      cmd_other.client = CL_W'(NUM_FLOWS) + CL_W'(evt_be_if);
    end
  end
  assign evt_be_if = IF_IDX_W'(evt.qid.index >> 2);

  // Events wait for a cycle without a response or pop, and for room behind the slots in flight
  assign evt_ready = run && !rsp_valid && !rq_valid && !cal_pop_valid &&
      (32'(cmdq_count) + 32'(line_inflight) + 32'(pop_busy) + 2 <= CMD_DEPTH);

  // Command queue with two write ports
  assign cmdq_out_valid = (cmdq_count != '0);
  assign cmdq_out = cmdq_mem[cmdq_rd];
  assign cmdq_pushes = CMD_CW'(push_pop) + CMD_CW'(push_other);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmdq_rd <= '0;
      cmdq_wr <= '0;
      cmdq_count <= '0;
      for (int i = 0; i < CMD_DEPTH; i++) cmdq_mem[i] <= '0;
    end else begin
      if (push_pop) cmdq_mem[cmdq_wr] <= cmd_pop;
      if (push_other) cmdq_mem[cmdq_wr+CMD_PW'(push_pop)] <= cmd_other;
      cmdq_wr <= cmdq_wr + CMD_PW'(cmdq_pushes);
      if (cmdq_out_valid && cmdq_out_ready) cmdq_rd <= cmdq_rd + 1'b1;
      cmdq_count <= cmdq_count + cmdq_pushes - CMD_CW'(cmdq_out_valid && cmdq_out_ready);
    end
  end

  mzp_linesched_cal #(
      .CFG        (CFG),
      .RAM_ID_BASE(RAM_ID_BASE)
  ) u_cal (
      .clk           (clk),
      .rst_n         (rst_n),
      .ram_ctl       (ram_ctl),
      .ram_err       (ram_err[3:0]),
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
      .pop_valid     (cal_pop_valid),
      .pop_found     (cal_pop_found),
      .pop_client    (cal_pop_client),
      .pop_tag       (cal_pop_tag),
      .pop_inv_weight(cal_pop_inv_weight),
      .pop_len       (cal_pop_len),
      .alone         (cal_alone),
      .alone_iface   (cal_alone_iface),
      .lead          (cal_lead),
      .lead_iface    (cal_lead_iface),
      .lead_client   (cal_lead_client),
      .hold_pick     (rsp_since_pop || rsp_line),
      .floor_valid   (floor_valid),
      .floor_tag     (floor_tag),
      .par_wr_en     (tbl_go && tbl_held.we && tbl_flow),
      .par_wr_addr   (CL_W'(tbl_held.addr)),
      .par_wr_data   (tbl_held.wdata[31:0]),
      .par_rd_en     (tbl_held_valid && !tbl_held.we && tbl_flow),
      .par_rd_ready  (flow_par_rd_ready),
      .par_rd_addr   (CL_W'(tbl_held.addr)),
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
      .par_wr_en    (tbl_go && tbl_held.we && tbl_shaper),
      .par_wr_addr  (IF_IDX_W'(tbl_held.addr)),
      .par_wr_data  (shaper_par_t'(tbl_held.wdata[$bits(shaper_par_t)-1:0])),
      .par_rd_en    (tbl_held_valid && !tbl_held.we && tbl_shaper),
      .par_rd_ready (shaper_rd_ready),
      .par_rd_addr  (IF_IDX_W'(tbl_held.addr)),
      .par_rd_valid (shaper_rd_valid),
      .par_rd_data  (shaper_rd_data),
      .par_rd_uncorr(shaper_rd_uncorr)
  );

  // Interface parameters, read at the start of each turn
  assign ifpar_rd_busy = tbl_held_valid && !tbl_held.we && tbl_iface;
  assign ifpar_rd = turn_start || (tbl_go && !tbl_held.we && tbl_iface);
  assign ifpar_rd_addr = turn_start ? if_pick : IF_IDX_W'(tbl_held.addr);
  always_comb begin
    ifpar_wdata = '0;
    ifpar_wdata.quantum_x = tbl_held.wdata[15:0] ^ QUANTUM_DEFAULT;
    ifpar_wdata.overhead = tbl_held.wdata[23:16];
    ifpar_wdata.shift = tbl_held.wdata[28:24];
  end

  mzp_ram_tp #(
      .DATA_W($bits(iface_par_t)),
      .DEPTH (NUM_IF),
      .RAM_ID(RAM_ID_BASE + RAM_IFPAR)
  ) u_ifpar (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_en      (tbl_go && tbl_held.we && tbl_iface),
      .wr_addr    (IF_IDX_W'(tbl_held.addr)),
      .wr_data    (ifpar_wdata),
      .rd_en      (ifpar_rd),
      .rd_addr    (ifpar_rd_addr),
      .rvalid     (unused_rvalid),
      .rdata      (ifpar_rdata),
      .rerr_corr  (unused_corr),
      .rerr_uncorr(ifpar_uncorr),
      .ctl        (ram_ctl),
      .err        (ram_err[RAM_IFPAR]),
      .init_done  (ram_init[1])
  );

  // Keep the bucket width of every interface beside the calendar
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) shift <= '0;
    else if (tbl_go && tbl_held.we && tbl_iface)
      shift[IF_IDX_W'(tbl_held.addr)] <= ifpar_wdata.shift;
  end

  // Decode the table window
  assign tbl_flow = (tbl_held.table_id == TBL_FLOW) && (32'(tbl_held.addr) < NUM_CL);
  assign tbl_iface = (tbl_held.table_id == TBL_IFACE) && (32'(tbl_held.addr) < NUM_IF);
  assign tbl_shaper = (tbl_held.table_id == TBL_SHAPER) && (32'(tbl_held.addr) < NUM_IF);

  // Take a window access into a register before it reaches the RAMs
  assign tbl_req_ready = run && !tbl_held_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_held_valid <= 1'b0;
      tbl_held <= '0;
    end else if (tbl_req_valid && tbl_req_ready) begin
      tbl_held_valid <= 1'b1;
      tbl_held <= tbl_req;
    end else if (tbl_go) begin
      tbl_held_valid <= 1'b0;
    end
  end

  // Carry out the access once its RAM port is free
  always_comb begin
    tbl_port_free = 1'b1;
    if (!tbl_held.we && tbl_flow) tbl_port_free = flow_par_rd_ready;
    else if (!tbl_held.we && tbl_shaper) tbl_port_free = shaper_rd_ready;
  end
  assign tbl_go = tbl_held_valid && tbl_port_free;

  // Register the answer once more, so that no RAM output reaches the port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_rd_q <= 1'b0;
      tbl_done_q <= 1'b0;
      tbl_bad_q <= 1'b0;
      tbl_kind_q <= '0;
      tbl_rsp_valid <= 1'b0;
      tbl_rsp <= '0;
    end else begin
      tbl_done_q <= tbl_go;
      tbl_rd_q <= tbl_go && !tbl_held.we;
      tbl_bad_q <= tbl_go && !(tbl_flow || tbl_iface || tbl_shaper);
      tbl_kind_q <= tbl_flow ? 2'd0 : (tbl_iface ? 2'd1 : 2'd2);
      tbl_rsp_valid <= tbl_done_q;
      tbl_rsp <= tbl_answer;
    end
  end

  always_comb begin
    tbl_answer = '0;
    tbl_answer.err = tbl_bad_q;
    if (tbl_rd_q && !tbl_bad_q) begin
      case (tbl_kind_q)
        2'd0: begin
          tbl_answer.rdata[31:0] = flow_par_rd_data;
          tbl_answer.err = flow_par_rd_uncorr;
        end
        2'd1: begin
          tbl_answer.rdata[15:0] = ifpar_rdata.quantum_x ^ QUANTUM_DEFAULT;
          tbl_answer.rdata[23:16] = ifpar_rdata.overhead;
          tbl_answer.rdata[28:24] = ifpar_rdata.shift;
          tbl_answer.err = ifpar_uncorr;
        end
        default: begin
          tbl_answer.rdata[$bits(shaper_par_t)-1:0] = shaper_rd_data;
          tbl_answer.err = shaper_rd_uncorr;
        end
      endcase
    end
  end

  // Answer a barrier once the calendar command in progress has finished
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      barrier_pending  <= 1'b0;
      tbl_barrier_done <= 1'b0;
    end else begin
      tbl_barrier_done <= 1'b0;
      if ((tbl_barrier_req || barrier_pending) && cal_cmd_ready) begin
        tbl_barrier_done <= 1'b1;
        barrier_pending  <= 1'b0;
      end else if (tbl_barrier_req) begin
        barrier_pending <= 1'b1;
      end
    end
  end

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
      queue_ptr <= '0;
    end else begin
      if (settle != '0) settle <= settle - 1'b1;

      if (turn_start) begin
        turn_state <= TURN_LOAD;
        cur_if <= if_pick;
      end else if (turn_state == TURN_LOAD) begin
        turn_state <= TURN_SERVE;
        deficit <= DEFICIT_W'(ifpar_rdata.quantum_x ^ QUANTUM_DEFAULT) - DEFICIT_W'(carry[cur_if]);
        overhead <= ifpar_rdata.overhead;
      end else if (turn_end) begin
        // Keep an overdraft for the next round, and forget unused credit
        turn_state <= TURN_PICK;
        carry[cur_if] <= (deficit < 0) ? CARRY_W'(-deficit) : '0;
        if_ptr <= cur_if;
        settle <= PICK_SETTLE;
      end else if (rsp_line && rsp_good) begin
        deficit <= deficit_now;
      end

      if ((cal_pop_valid && cal_pop_found && 32'(cal_pop_client) >= NUM_FLOWS) || be_repeat) begin
        queue_ptr[cur_if] <= cur_queue + 2'd1;
      end

      line_inflight <= line_inflight_now + INFLIGHT_W'(line_issue);
    end
  end

  // Learn queue state from events, then from the newer responses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      be_active <= '0;
      be_in_cal <= '0;
    end else begin
      if (evt_go && evt.qid.kind == QK_BE && 32'(evt.qid.index) < NUM_BEQ) begin
        be_active[evt.qid.index[BEQ_IDX_W-1:0]] <= evt.nonempty;
        if (evt.nonempty) be_in_cal[evt_be_if] <= 1'b1;
      end
      if (rsp_be && 32'(rsp.qid.index) < NUM_BEQ) begin
        be_active[rsp.qid.index[BEQ_IDX_W-1:0]] <= rsp.next_valid;
        if (be_activate_now) be_in_cal[cur_if] <= 1'b1;
      end
      if (pop_be_idle) be_in_cal[cur_if] <= 1'b0;
    end
  end

  // Processor port with its windows
  assign csr_credit = csr_hit && csr_req.we && (csr_offset == REG_PROC_CREDIT);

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
      .window_wr        (csr_hit && csr_req.we && csr_window),
      .window_queue     (csr_queue),
      .window_wdata     (csr_req.wdata[WINDOW_W-1:0]),
      .window_rdata     (window_rdata),
      .outstanding_rdata(outstanding_rdata),
      .proc_cmd_valid   (proc_cmd_valid),
      .proc_cmd_ready   (proc_cmd_ready),
      .proc_cmd         (proc_cmd),
      .proc_pkts        (proc_pkts),
      .proc_credits     (proc_credits),
      .credit_events    (credit_events),
      .excess_credits   (excess_credits),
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


  // Count packets, turns and events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_pkts <= '0;
      line_bytes <= '0;
      empty_deqs <= '0;
      turns <= '0;
      flow_events <= '0;
      flow_pkts <= '0;
    end else begin
      if (rsp_line && rsp_good) begin
        line_pkts  <= line_pkts + 1'b1;
        line_bytes <= line_bytes + 32'(rsp.desc.len);
      end
      if (rsp_flow && rsp_good) flow_pkts <= flow_pkts + 1'b1;
      if (rsp_valid && rsp.err) empty_deqs <= empty_deqs + 1'b1;
      if (turn_start) turns <= turns + 1'b1;
      if (evt_go && evt.qid.kind == QK_FLOW) flow_events <= flow_events + 1'b1;
    end
  end

  // Register access
  assign csr_hit = csr_req.valid && (csr_req.addr[15:12] == CSR_BLK_LINESCHED);
  assign csr_offset = csr_req.addr[11:0];
  assign csr_window = (csr_offset >= REG_PROC_WINDOW) &&
      (32'(csr_offset - REG_PROC_WINDOW) < NUM_PQ * 4) && (csr_offset[1:0] == 2'b00);
  assign csr_outstanding = (csr_offset >= REG_PROC_OUTSTANDING) &&
      (32'(csr_offset - REG_PROC_OUTSTANDING) < NUM_PQ * 4) && (csr_offset[1:0] == 2'b00);
  assign csr_queue = PQ_IDX_W'(csr_offset[11:2]);

  always_comb begin
    csr_decoded = 1'b1;
    csr_rdata   = '0;
    case (csr_offset)
      REG_LINE_PKTS: csr_rdata = line_pkts;
      REG_LINE_BYTES: csr_rdata = line_bytes;
      REG_PROC_PKTS: csr_rdata = proc_pkts;
      REG_EMPTY_DEQS: csr_rdata = empty_deqs;
      REG_TURNS: csr_rdata = turns;
      REG_PROC_CREDITS: csr_rdata = proc_credits;
      REG_CREDIT_EVENTS: csr_rdata = credit_events;
      REG_FLOW_EVENTS: csr_rdata = flow_events;
      REG_EXCESS_CREDITS: csr_rdata = excess_credits;
      REG_PROC_CREDIT: csr_rdata = '0;
      REG_FLOW_PKTS: csr_rdata = flow_pkts;
      default: begin
        if (csr_window) csr_rdata = 32'(window_rdata);
        else if (csr_outstanding) csr_rdata = 32'(outstanding_rdata);
        else csr_decoded = 1'b0;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_rsp <= '0;
    end else begin
      csr_rsp.ack   <= csr_hit;
      csr_rsp.err   <= csr_hit && !csr_decoded;
      csr_rsp.rdata <= (csr_hit && !csr_req.we) ? csr_rdata : '0;
    end
  end

  // Signals that no logic here reads
  logic unused;
  assign unused = ^{evt.head_nchunks, rsp.next_nchunks, unused_rvalid, unused_corr, tbl_held.addr,
                    tbl_held.wdata, deq_tag, slot_out.floor};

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
  a_cmdq_room :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(cmdq_count) + 32'(cmdq_pushes) <= CMD_DEPTH);
  a_tbl_read_timing :
  assert property (@(posedge clk) disable iff (!rst_n)
      tbl_rd_q && !tbl_bad_q |-> (tbl_kind_q != 2'd0 || flow_par_rd_valid) &&
      (tbl_kind_q != 2'd2 || shaper_rd_valid));
  a_held_room :
  assert property (@(posedge clk) disable iff (!rst_n) held_push |-> held_in_ready);
  a_held_single :
  assert property (@(posedge clk) disable iff (!rst_n) held_count == 2'd2 |-> !held_push);
  a_slot_kind :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_line |-> slot_out.be == rsp_be);
  a_slot_known :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_line |-> slot_out_valid);
  a_slot_room :
  assert property (@(posedge clk) disable iff (!rst_n) line_issue |-> !slot_used[slot_wr]);
  a_rsp_kind :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> rsp_line || rsp_proc);
  a_line_inflight :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(line_inflight_now) + 32'(line_issue) <= LINE_DEPTH && !(rsp_line && line_inflight == '0));
  a_overdraft :
  assert property (@(posedge clk) disable iff (!rst_n) turn_end |-> deficit > -MAX_OVERDRAFT);
  a_repeat_alone :
  assert property (@(posedge clk) disable iff (!rst_n) be_repeat |-> !pop_go && !cal_pop_valid);
  a_debt_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(be_debt[cur_if]) < (LINE_DEPTH + 2) * MAX_PKT_BYTES);
  a_hold_until_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      !run |-> !evt_ready && !proc_credit_ready && !deq_valid && !tbl_req_ready);

endmodule
