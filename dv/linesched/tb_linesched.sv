// Line scheduler testbench

`timescale 1ns / 1ps

module tb_linesched;
  import mzp_pkg::*;

  localparam mzp_cfg_t CFG = MZP_CFG_DEFAULT;
  localparam int NUM_IF = CFG.num_if;
  localparam int NUM_BEQ = NUM_IF * 4;
  localparam int NUM_PQ = CFG.num_proc_queues;
  localparam int NUM_FLOWS = CFG.num_flows;
  localparam int MAX_PKT = 9216;
  localparam int SPEC_DEPTH = 3;

  // Over whole rounds an interface is off its share by at most two overdrafts
  localparam longint SHARE_SLACK = 2 * SPEC_DEPTH * MAX_PKT;
  localparam int QUANTUM_RESET = 9216;
  localparam logic [15:0] BLK = 16'h9000;

  // The queue manager answers a dequeue six cycles after accepting it
  localparam int QM_RSP_CYCLES = 6;

  // Table identifiers and the specification's tag arithmetic
  localparam logic [5:0] TBL_FLOW = 6'd56;
  localparam logic [5:0] TBL_IFACE = 6'd57;
  localparam logic [5:0] TBL_SHAPER = 6'd58;
  localparam int FTAG_BITS = 40;
  localparam real RATE_ONE = 268435456.0;
  localparam int INFLIGHT_PASS = 2;
  // Bytes that the rounding of a rate field to 2^-28 bytes per cycle adds over a test
  localparam real RATE_ROUNDING = 1.0;
  localparam int TOKEN_BITS = 37;
  localparam int LEAD_GUARD = 16;

  // Departures that a backlogged interface may send at once before its shaper runs negative
  localparam int SETTLE_PKTS = 4;

  // Register offsets
  localparam logic [11:0] R_LINE_PKTS = 12'h000;
  localparam logic [11:0] R_LINE_BYTES = 12'h004;
  localparam logic [11:0] R_PROC_PKTS = 12'h008;
  localparam logic [11:0] R_PROC_CREDITS = 12'h014;
  localparam logic [11:0] R_CREDIT_EVENTS = 12'h018;
  localparam logic [11:0] R_EXCESS_CREDITS = 12'h020;  // retired, answers with an error
  localparam logic [11:0] R_PROC_CREDIT = 12'h024;
  localparam logic [11:0] R_FLOW_PKTS = 12'h028;
  localparam logic [11:0] R_LINE_ROUND = 12'h02C;
  localparam logic [11:0] R_BROKEN_IFACES = 12'h030;
  localparam logic [11:0] R_BROKEN_LAST = 12'h034;

  // State RAMs of the calendar, by RAM identifier
  localparam int RAM_FLOW_STATE = RAMID_LINESCHED_BASE + 1;
  localparam int RAM_IFACE_STATE = RAMID_LINESCHED_BASE + 3;
  localparam int RAM_LENGTHS = RAMID_LINESCHED_EXT_BASE;
  localparam logic [11:0] R_PROC_WINDOW = 12'h800;
  localparam logic [11:0] R_PROC_OUTSTANDING = 12'hC00;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic run = 1'b0;
  logic run_next = 1'b0;
  mzp_ram_ctl_t ram_ctl;
  mzp_ram_err_t [7:0] ram_err;
  logic init_done;
  mzp_csr_req_t csr_req;
  mzp_csr_rsp_t csr_rsp;
  logic [NUM_IRQ-1:0] irq_evt;
  logic evt_valid;
  logic evt_ready;
  mzp_qevent_t evt;
  logic deq_valid;
  logic deq_ready;
  mzp_deq_req_t deq;
  logic rsp_valid;
  mzp_deq_rsp_t rsp;
  logic line_cmd_valid;
  logic line_cmd_ready;
  mzp_seg_cmd_t line_cmd;
  logic proc_cmd_valid;
  logic proc_cmd_ready;
  mzp_seg_cmd_t proc_cmd;
  logic proc_credit_valid;
  logic proc_credit_ready;
  logic [PQ_W-1:0] proc_credit_queue;
  logic [3:0] proc_credit_count;
  logic tbl_req_valid;
  logic tbl_req_ready;
  mzp_tbl_req_t tbl_req;
  logic tbl_rsp_valid;
  mzp_tbl_rsp_t tbl_rsp;
  logic tbl_barrier_req;
  logic tbl_barrier_done;

  always #5 clk = ~clk;

  mzp_stat_evt_t stat_excess;
  longint stat_excess_credits = 0;

  mzp_linesched #(
      .CFG(CFG)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .run              (run),
      .ram_ctl          (ram_ctl),
      .ram_err          (ram_err),
      .init_done        (init_done),
      .csr_req          (csr_req),
      .csr_rsp          (csr_rsp),
      .irq_evt          (irq_evt),
      .tbl_req_valid    (tbl_req_valid),
      .tbl_req_ready    (tbl_req_ready),
      .tbl_req          (tbl_req),
      .tbl_rsp_valid    (tbl_rsp_valid),
      .tbl_rsp          (tbl_rsp),
      .tbl_barrier_req  (tbl_barrier_req),
      .tbl_barrier_done (tbl_barrier_done),
      .evt_valid        (evt_valid),
      .evt_ready        (evt_ready),
      .evt              (evt),
      .deq_valid        (deq_valid),
      .deq_ready        (deq_ready),
      .deq              (deq),
      .rsp_valid        (rsp_valid),
      .rsp              (rsp),
      .line_cmd_valid   (line_cmd_valid),
      .line_cmd_ready   (line_cmd_ready),
      .line_cmd         (line_cmd),
      .proc_cmd_valid   (proc_cmd_valid),
      .proc_cmd_ready   (proc_cmd_ready),
      .proc_cmd         (proc_cmd),
      .proc_credit_valid(proc_credit_valid),
      .proc_credit_ready(proc_credit_ready),
      .proc_credit_queue(proc_credit_queue),
      .proc_credit_count(proc_credit_count),
      .stat_excess      (stat_excess)
  );

  // Add up the excess credits that the unit reports to the statistics engine
  always @(posedge clk) begin
    if (!rst_n) stat_excess_credits <= 0;
    else stat_excess_credits <= stat_excess_credits + longint'(stat_excess.packets);
  end

  // Queue manager model
  typedef struct {
    int unsigned id;
    int unsigned len;
  } pkt_t;
  typedef struct {
    longint t;
    mzp_deq_rsp_t rsp;
    int flow;
    longint after_evt;
  } timed_rsp_t;
  typedef struct {
    longint t;
    mzp_qevent_t e;
  } timed_evt_t;
  typedef struct {
    int queue;
    int count;
  } credit_t;

  pkt_t be_q[NUM_BEQ][$];
  pkt_t proc_q[NUM_PQ][$];
  pkt_t flow_q[NUM_FLOWS][$];
  timed_rsp_t rsp_sched[$];
  timed_evt_t evt_sched[$];

  // Events of each flow issued and taken, which order its responses behind its earlier events
  longint flow_evt_issued[NUM_FLOWS];
  longint flow_evt_taken[NUM_FLOWS];

  // Joins issued and taken and the last arrival of each flow, which hold its dequeues as the queue
  // manager does
  longint flow_join_issued[NUM_FLOWS];
  longint flow_join_taken[NUM_FLOWS];
  longint flow_arrival_t[NUM_FLOWS];
  longint deq_held_cycles;
  longint joins_sent;
  int flow_out[NUM_FLOWS];
  int max_flow_out;
  int refill_pair_flow;
  int pair_refills;
  longint aheads_sent;
  longint rsp_held_cycles;
  credit_t credit_script[$];
  int unsigned exp_line[$];
  int unsigned exp_proc[$];
  longint cyc;
  longint last_rsp_t;
  int unsigned next_id;
  int failures;
  string first_failure;
  string test;
  int seed;

  // Knobs of the running test
  int deq_ready_pct;
  int line_ready_pct;
  int proc_ready_pct;
  int drop_pct;
  int rsp_extra;
  bit arrivals_on;
  bit keep_backlog;
  int keep_depth;
  int queue_len[NUM_BEQ];

  // Results
  longint line_cmds;
  longint proc_cmds;
  longint flow_cmds;
  longint line_bytes_model;
  int unsigned credits_sent;
  int unsigned credit_events_sent;
  longint served[NUM_IF];
  int turns[NUM_IF];
  int last_if;
  int quanta[NUM_IF];
  bit check_turns;
  bit turn_carry_in;
  longint max_turn_dev;
  longint turn_bytes;

  // Flows: interface, weight and a fixed sequence of packet lengths
  int flow_if[NUM_FLOWS];
  longint flow_invw[NUM_FLOWS];
  int flow_len_lo[NUM_FLOWS];
  int flow_len_hi[NUM_FLOWS];
  int flow_alt[NUM_FLOWS];
  int unsigned flow_lens[NUM_FLOWS][$];
  int flow_next_seq[NUM_FLOWS];
  int flow_deq_seq[NUM_FLOWS];
  bit flow_keep[NUM_FLOWS];
  longint flow_bytes[NUM_FLOWS];
  longint flow_pkts[NUM_FLOWS];

  // Exact SCFQ on one checked interface, tags as plain integers
  bit tag_check;
  int chk_if;
  int chk_flows[$];
  longint exact_tags[NUM_FLOWS][$];
  int bx_ptr[NUM_FLOWS];
  longint bx_bytes[NUM_FLOWS];
  longint chk_hw_bytes;
  longint bucket_width;
  int len_max;
  longint tags_checked;
  longint departures_checked;
  longint worst_margin;

  // Exact SCFQ of an aggregate, a reserved flow and flows that start later, all of one length
  localparam int CU_NEW = 4;
  bit cu_on;
  int cu_if;
  int cu_old;
  longint cu_len;
  longint cu_width;
  longint cu_be_invw;
  longint cu_old_invw;
  longint cu_new_invw;
  bit cu_started[CU_NEW];
  longint cu_vstart[CU_NEW];
  longint cu_be_bytes;
  longint cu_hw_bytes;
  longint cu_margin;
  longint cu_worst_lag;
  int cu_deqs[CU_NEW+1];

  // Deficit round robin among the four best-effort queues of one interface
  bit drr_on;
  int drr_if;
  longint drr_quantum;
  longint drr_bytes[4];
  longint drr_total;
  longint drr_ref_bytes[4];
  longint drr_ref_total;
  longint drr_ref_deficit[4];
  int drr_ref_queue;
  longint drr_worst_share;
  longint drr_worst_model;
  longint drr_checked;

  // Departure log for the accuracy script
  int log_fd;
  longint if_first_t[NUM_IF];
  longint if_last_t[NUM_IF];
  longint if_bytes[NUM_IF];
  longint if_start_t[NUM_IF];
  int if_count[NUM_IF];
  int overhead_of[NUM_IF];
  real sh_rate[NUM_IF];
  int sh_pkt[NUM_IF];
  longint sh_first_t[NUM_IF];
  longint sh_bytes[NUM_IF];
  int sh_list[$];
  longint sh_after_first[NUM_IF];
  bit sh_neg[NUM_IF];
  bit sh_armed[NUM_IF];
  longint sh_neg_t[NUM_IF];
  bit sh_marked[NUM_IF];
  bit sh_started[NUM_IF];
  int unsigned sh_mark[NUM_IF];
  real sh_worst;
  int shift_of[NUM_IF];
  int be_quanta[NUM_IF];

  function automatic void fail(string msg);
    if (failures == 0) first_failure = msg;
    failures++;
    $display("ERROR %0t: %s", $time, msg);
  endfunction

  function automatic int unsigned pick_len(int lo, int hi);
    return $urandom_range(hi, lo);
  endfunction

  function automatic longint event_time(longint slot);
    return (slot + QM_RSP_CYCLES + 1 > last_rsp_t + 1) ? slot + QM_RSP_CYCLES + 1 : last_rsp_t + 1;
  endfunction

  function automatic void push_event(mzp_qkind_e kind, int index, bit nonempty, int unsigned len,
                                     longint slot);
    timed_evt_t te;
    te.t = event_time(slot);
    te.e = '0;
    te.e.qid.kind = kind;
    te.e.qid.index = QIDX_W'(index);
    te.e.nonempty = nonempty;
    te.e.head_len = nonempty ? LEN_W'(len) : '0;
    if (kind == QK_FLOW && index < NUM_FLOWS) flow_evt_issued[index]++;
    evt_sched.push_back(te);
  endfunction

  // Tell of a packet that joins a reserved-flow queue holding 2 to LEN_AHEAD packets
  function automatic void push_join(int f, int unsigned len, longint slot);
    timed_evt_t te;
    te.t = event_time(slot);
    te.e = '0;
    te.e.qid.kind = QK_FLOW;
    te.e.qid.index = QIDX_W'(f);
    te.e.nonempty = 1'b1;
    te.e.head_len = LEN_W'(flow_q[f][0].len);
    te.e.join_valid = 1'b1;
    te.e.join_len = LEN_W'(len);
    flow_evt_issued[f]++;
    flow_join_issued[f]++;
    joins_sent++;
    evt_sched.push_back(te);
  endfunction

  function automatic void arrive_be(int q, int unsigned len, longint slot);
    pkt_t p;
    p.id  = next_id++;
    p.len = len;
    if (be_q[q].size() == 0) push_event(QK_BE, q, 1'b1, len, slot);
    be_q[q].push_back(p);
  endfunction

  function automatic void arrive_proc(int q, int unsigned len, longint slot);
    pkt_t p;
    p.id  = next_id++;
    p.len = len;
    if (proc_q[q].size() == 0) push_event(QK_PROC, q, 1'b1, len, slot);
    proc_q[q].push_back(p);
  endfunction

  // Draw from a flow's own generator (xorshift64*), so that its packet lengths depend on the seed
  // and the flow alone and not on when the unit asks for them
  longint unsigned flow_rng[NUM_FLOWS];
  function automatic longint unsigned flow_draw(int f);
    longint unsigned x;
    x = flow_rng[f];
    x ^= x >> 12;
    x ^= x << 25;
    x ^= x >> 27;
    flow_rng[f] = x;
    return x * 64'h2545_F491_4F6C_DD1D;
  endfunction

  // Length of packet k of a flow, drawn once so that the model can look ahead
  function automatic int unsigned flow_len(int f, int k);
    while (flow_lens[f].size() <= k) begin
      int unsigned len;
      if (flow_alt[f] != 0) len = (flow_lens[f].size() % 2 == 0) ? MAX_PKT : 64;
      else if (flow_len_hi[f] <= flow_len_lo[f]) len = flow_len_lo[f];
      else begin
        len = flow_len_lo[f] +
            int'((flow_draw(f) >> 32) % longint'(flow_len_hi[f] - flow_len_lo[f] + 1));
      end
      flow_lens[f].push_back(len);
    end
    return flow_lens[f][k];
  endfunction

  // Exact finish tag of packet k of a saturated flow that started at V = 0
  function automatic longint exact_tag(int f, int k);
    while (exact_tags[f].size() <= k) begin
      int n;
      longint prev;
      n = exact_tags[f].size();
      prev = (n == 0) ? 0 : exact_tags[f][n-1];
      exact_tags[f].push_back(prev + longint'(flow_len(f, n)) * flow_invw[f]);
    end
    return exact_tags[f][k];
  endfunction

  function automatic void arrive_flow(int f, longint slot);
    pkt_t p;
    p.id  = next_id++;
    p.len = flow_len(f, flow_next_seq[f]);
    flow_next_seq[f]++;
    if (flow_q[f].size() == 0) push_event(QK_FLOW, f, 1'b1, p.len, slot);
    flow_q[f].push_back(p);
    flow_arrival_t[f] = slot;
    if (flow_q[f].size() >= 2 && flow_q[f].size() <= LEN_AHEAD) push_join(f, p.len, slot);
  endfunction

  // Bytes that exact SCFQ serves on the checked interface up to and including tag x
  function automatic longint exact_bytes(longint x);
    longint total;
    total = 0;
    foreach (chk_flows[n]) begin
      int f;
      f = chk_flows[n];
      while (exact_tag(
          f, bx_ptr[f]
      ) <= x) begin
        bx_bytes[f] += flow_len(f, bx_ptr[f]);
        bx_ptr[f]++;
      end
      while (bx_ptr[f] > 0 && exact_tags[f][bx_ptr[f]-1] > x) begin
        bx_ptr[f]--;
        bx_bytes[f] -= flow_len(f, bx_ptr[f]);
      end
      total += bx_bytes[f];
    end
    return total;
  endfunction

  // Check the tag and the position of a reserved dequeue against exact SCFQ
  function automatic void check_flow_dequeue(int f, int unsigned len);
    longint want;
    longint bound;
    logic [FTAG_BITS-1:0] got;
    int k;
    k = flow_deq_seq[f];
    flow_deq_seq[f]++;
    if (!tag_check) return;
    want = exact_tag(f, k);
    got  = dut.deq_tag;
    tags_checked++;
    if (got != FTAG_BITS'(want)) begin
      fail(
          $sformatf(
          "flow %0d packet %0d of %0d bytes has tag %0d, exact SCFQ gives %0d", f, k, len, got, want
          ));
    end
    if (flow_if[f] != chk_if) return;
    chk_hw_bytes += len;
    bound = exact_bytes(want + bucket_width) + INFLIGHT_PASS * len_max;
    departures_checked++;
    if (bound - chk_hw_bytes < worst_margin) worst_margin = bound - chk_hw_bytes;
    if (chk_hw_bytes > bound) begin
      fail($sformatf(
           "flow %0d packet %0d leaves after %0d bytes, exact SCFQ plus the bound allows %0d",
           f,
           k,
           chk_hw_bytes,
           bound
           ));
    end
  endfunction

  // Bytes that exact SCFQ serves on the interface of the catch-up test up to tag x
  function automatic longint cu_exact_bytes(longint x);
    longint pkts;
    pkts = x / (cu_len * cu_be_invw) + x / (cu_len * cu_old_invw);
    for (int n = 0; n < CU_NEW; n++) begin
      if (cu_started[n] && x > cu_vstart[n]) pkts += (x - cu_vstart[n]) / (cu_len * cu_new_invw);
    end
    return pkts * cu_len;
  endfunction

  // Check a dequeue on the interface of the catch-up test
  function automatic void cu_check(mzp_qid_t qid, int unsigned len);
    longint want;
    longint got;
    longint bound;
    int which;
    cu_hw_bytes += len;
    if (qid.kind == QK_BE) begin
      cu_be_bytes += len;
      return;
    end
    which = int'(qid.index) - cu_old;
    cu_deqs[which]++;
    got = longint'(dut.deq_tag);
    if (which == 0) begin
      want = cu_deqs[0] * cu_len * cu_old_invw;
      if (got != want) begin
        fail($sformatf(
             "flow %0d packet %0d has tag %0d, exact SCFQ gives %0d", cu_old, cu_deqs[0], got, want
             ));
      end
    end else begin
      // A new flow starts from V, which can miss the aggregate's dequeues in flight
      want = cu_vstart[which-1] + cu_deqs[which] * cu_len * cu_new_invw;
      if (want - got > cu_worst_lag) cu_worst_lag = want - got;
      if (got > want || want - got > SPEC_DEPTH * cu_len * cu_be_invw) begin
        fail($sformatf(
             "flow %0d packet %0d has tag %0d, exact SCFQ gives %0d less at most %0d in flight",
             qid.index,
             cu_deqs[which],
             got,
             want,
             SPEC_DEPTH * cu_len * cu_be_invw
             ));
      end
    end
    // A client that started while the aggregate's dequeues were in flight can run ahead by them
    bound = cu_exact_bytes(want + cu_width + SPEC_DEPTH * cu_len * cu_be_invw) +
        INFLIGHT_PASS * cu_len;
    if (bound - cu_hw_bytes < cu_margin) cu_margin = bound - cu_hw_bytes;
    if (cu_hw_bytes > bound) begin
      fail($sformatf(
           "flow %0d packet %0d leaves after %0d bytes, exact SCFQ plus the bound allows %0d",
           qid.index,
           cu_deqs[which],
           cu_hw_bytes,
           bound
           ));
    end
  endfunction

  // Mark the first packet of a shaped interface dequeued once its lead check is armed
  function automatic void mark_lead(int i, int unsigned id);
    if (sh_armed[i] && !sh_marked[i]) begin
      sh_marked[i] = 1'b1;
      sh_mark[i]   = id;
    end
  endfunction

  // Arm the lead check of a shaped interface once its bucket has run negative and come back after
  // at least LEAD_GUARD cycles. Every packet popped before it ran negative has been dequeued by
  // then, so the packets counted are charged after the start of the rate line, which is the cycle
  // it ran negative.
  function automatic void watch_buckets();
    foreach (sh_list[n]) begin
      int i;
      bit negative;
      i = sh_list[n];
      if (sh_armed[i]) continue;
      negative = dut.u_shaper.tokens[i][TOKEN_BITS-1];
      if (!sh_neg[i] && negative) begin
        sh_neg[i]   = 1'b1;
        sh_neg_t[i] = cyc;
      end else if (sh_neg[i] && !negative) begin
        if (cyc - sh_neg_t[i] >= LEAD_GUARD) sh_armed[i] = 1'b1;
        else sh_neg[i] = 1'b0;
      end
    end
  endfunction

  // Carry out one dequeue slot and schedule its response
  function automatic void dequeue(mzp_qid_t qid, longint slot);
    timed_rsp_t tr;
    pkt_t p;
    bit found;
    int out_if;
    tr.rsp = '0;
    tr.rsp.qid = qid;
    tr.flow = -1;
    tr.after_evt = 0;
    found = 1'b0;
    out_if = 0;
    if (qid.kind == QK_BE && int'(qid.index) < NUM_BEQ && be_q[qid.index].size() > 0) begin
      p = be_q[qid.index].pop_front();
      found = 1'b1;
      if (cu_on && int'(qid.index) / 4 == cu_if) cu_check(qid, p.len);
      tr.rsp.next_valid = be_q[qid.index].size() > 0;
      if (tr.rsp.next_valid) tr.rsp.next_len = LEN_W'(be_q[qid.index][0].len);
      exp_line.push_back(p.id);
      line_bytes_model += p.len;
      out_if = int'(qid.index) / 4;
      mark_lead(out_if, p.id);
    end else if (qid.kind == QK_FLOW && int'(qid.index) < NUM_FLOWS &&
                 flow_q[qid.index].size() > 0) begin
      p = flow_q[qid.index].pop_front();
      found = 1'b1;
      check_flow_dequeue(int'(qid.index), p.len);
      if (cu_on && flow_if[qid.index] == cu_if) cu_check(qid, p.len);
      tr.rsp.next_valid = flow_q[qid.index].size() > 0;
      if (tr.rsp.next_valid) tr.rsp.next_len = LEN_W'(flow_q[qid.index][0].len);
      tr.rsp.ahead_valid = flow_q[qid.index].size() >= LEN_AHEAD;
      if (tr.rsp.ahead_valid) begin
        tr.rsp.ahead_len = LEN_W'(flow_q[qid.index][LEN_AHEAD-1].len);
        aheads_sent++;
      end
      exp_line.push_back(p.id);
      line_bytes_model += p.len;
      out_if = flow_if[qid.index];
      mark_lead(out_if, p.id);
    end else if (qid.kind == QK_PROC && int'(qid.index) < NUM_PQ &&
                 proc_q[qid.index].size() > 0) begin
      p = proc_q[qid.index].pop_front();
      found = 1'b1;
      tr.rsp.next_valid = proc_q[qid.index].size() > 0;
      if (tr.rsp.next_valid) tr.rsp.next_len = LEN_W'(proc_q[qid.index][0].len);
      exp_proc.push_back(p.id);
    end else if (qid.kind == QK_VOQ) begin
      fail($sformatf("dequeue of queue kind %0d", qid.kind));
    end
    if (found) begin
      tr.rsp.desc.len = LEN_W'(p.len);
      tr.rsp.desc.head = CHUNK_W'(p.id);
      tr.rsp.desc.flow_id = FLOW_W'(p.id >> CHUNK_W);
      tr.rsp.desc.out_if = IF_W'(out_if);
    end else begin
      tr.rsp.err = 1'b1;
    end
    if (qid.kind == QK_FLOW && int'(qid.index) < NUM_FLOWS) begin
      tr.flow = int'(qid.index);
      tr.after_evt = flow_evt_issued[qid.index];
      flow_out[qid.index]++;
      if (flow_out[qid.index] > max_flow_out) max_flow_out = flow_out[qid.index];
    end

    tr.t = slot + QM_RSP_CYCLES + $urandom_range(rsp_extra, 0);
    if (tr.t <= last_rsp_t) tr.t = last_rsp_t + 1;
    last_rsp_t = tr.t;
    rsp_sched.push_back(tr);

    // Refill a kept flow after the dequeue, so that its events follow the response
    if (found && tr.flow >= 0 && keep_backlog && flow_keep[tr.flow]) begin
      while (flow_q[tr.flow].size() < keep_depth) arrive_flow(tr.flow, slot);
    end

    // Give the flow of the drain test two packets once its queue is empty, and count the times
    // that this happens with two of its dequeues in flight
    if (found && tr.flow >= 0 && tr.flow == refill_pair_flow && flow_q[tr.flow].size() == 0) begin
      if (flow_out[tr.flow] >= 2) pair_refills++;
      arrive_flow(tr.flow, slot);
      arrive_flow(tr.flow, slot);
    end
  endfunction

  // Drop the head of a best-effort queue, as a push-out does
  function automatic void pushout(longint slot);
    int q;
    q = $urandom_range(NUM_BEQ - 1, 0);
    if (be_q[q].size() == 0) return;
    void'(be_q[q].pop_front());
    if (be_q[q].size() == 0) push_event(QK_BE, q, 1'b0, 0, slot);
  endfunction

  function automatic int unsigned cmd_id(mzp_seg_cmd_t c);
    return {c.desc.flow_id, c.desc.head};
  endfunction

  // Reference DRR with every queue backlogged: serve the queue while its deficit covers its next
  // packet, then give the next queue its quantum
  function automatic void drr_ref_step();
    int q;
    q = drr_ref_queue;
    while (drr_ref_deficit[q] < queue_len[drr_if*4+q]) begin
      q = (q + 1) % 4;
      drr_ref_deficit[q] += drr_quantum;
    end
    drr_ref_queue = q;
    drr_ref_deficit[q] -= queue_len[drr_if*4+q];
    drr_ref_bytes[q] += queue_len[drr_if*4+q];
    drr_ref_total += queue_len[drr_if*4+q];
  endfunction

  // Check the byte shares after each departure of the interface, against the fair share and
  // against the reference DRR once it has sent as much
  function automatic void drr_take(mzp_seg_cmd_t c);
    longint limit;
    longint largest;
    int q;
    q = int'(c.qid.index) % 4;
    drr_bytes[q] += c.desc.len;
    drr_total += c.desc.len;
    while (drr_ref_total < drr_total) drr_ref_step();
    largest = 0;
    for (int n = 0; n < 4; n++) begin
      if (queue_len[drr_if*4+n] > largest) largest = queue_len[drr_if*4+n];
    end
    limit = drr_quantum + largest;
    drr_checked++;
    for (int n = 0; n < 4; n++) begin
      longint share;
      longint model;
      share = drr_bytes[n] * 4 - drr_total;
      if (share < 0) share = -share;
      share = share / 4;
      model = drr_bytes[n] - drr_ref_bytes[n];
      if (model < 0) model = -model;
      if (share > drr_worst_share) drr_worst_share = share;
      if (model > drr_worst_model) drr_worst_model = model;
      if (share > limit) begin
        fail($sformatf(
             "queue %0d has %0d of %0d bytes, %0d from its share against %0d allowed",
             n,
             drr_bytes[n],
             drr_total,
             share,
             limit
             ));
      end
      if (model > limit) begin
        fail($sformatf(
             "queue %0d has %0d bytes, the reference DRR %0d, %0d apart against %0d allowed",
             n,
             drr_bytes[n],
             drr_ref_bytes[n],
             model,
             limit
             ));
      end
    end
  endfunction

  // Check a line command against the dequeue order and the round bounds
  function automatic void take_line_cmd(mzp_seg_cmd_t c);
    int unsigned want;
    int i;
    if (exp_line.size() == 0) begin
      fail("line command with no packet dequeued");
      return;
    end
    want = exp_line.pop_front();
    if (cmd_id(c) != want || c.resume || !(c.qid.kind inside {QK_BE, QK_FLOW})) begin
      fail($sformatf("line command id %0d, expected %0d", cmd_id(c), want));
    end
    line_cmds++;
    i = int'(c.desc.out_if);
    if (drr_on && c.qid.kind == QK_BE && int'(c.qid.index) / 4 == drr_if) drr_take(c);
    if (c.qid.kind == QK_FLOW) begin
      flow_cmds++;
      flow_bytes[c.qid.index] += c.desc.len;
      flow_pkts[c.qid.index]++;
    end
    if_count[i]++;
    if (if_start_t[i] < 0) if_start_t[i] = cyc;
    if (sh_rate[i] > 0.0) check_ahead(i, c.desc.len + overhead_of[i], cmd_id(c));
    if (if_count[i] == SETTLE_PKTS) begin
      if_first_t[i] = cyc;
      if_bytes[i]   = 0;
    end else begin
      if_bytes[i] += c.desc.len + overhead_of[i];
    end
    if_last_t[i] = cyc;
    if (log_fd != 0) begin
      $fdisplay(log_fd, "%0d,%0d,%0d,%0d,%0d", cyc, i, c.qid.kind, c.qid.index, c.desc.len);
    end
    if (check_turns && last_if >= 0 && i != last_if) close_turn(last_if);
    if (i != last_if) turn_bytes = 0;
    served[i] += c.desc.len;
    turn_bytes += c.desc.len;
    last_if = i;
  endfunction

  // A shaped interface may run ahead of its rate by one packet and the rounding of its rate. The
  // lead leaves out the tokens that it gathered before it had traffic.
  function automatic void check_ahead(int i, int unsigned bytes, int unsigned id);
    real expected;
    real allowed;
    real ahead;
    if (if_count[i] == 1) sh_after_first[i] = 0;
    else sh_after_first[i] += bytes;
    if (!sh_started[i]) begin
      if (!sh_marked[i] || id != sh_mark[i]) return;
      sh_started[i] = 1'b1;
      sh_first_t[i] = sh_neg_t[i];
      sh_bytes[i]   = 0;
    end
    sh_bytes[i] += bytes;
    expected = sh_rate[i] * real'(cyc - sh_first_t[i]);
    allowed = 0.0005 * expected + real'(sh_pkt[i]) + RATE_ROUNDING;
    ahead = real'(sh_bytes[i]) - expected;
    if (ahead / allowed > sh_worst) sh_worst = ahead / allowed;
    if (ahead > allowed) begin
      fail($sformatf(
           "interface %0d is %.0f bytes ahead of its rate at cycle %0d, %.0f allowed",
           i,
           ahead,
           cyc,
           allowed
           ));
    end
  endfunction

  // A turn of an interface is a run of its commands; check its cumulative bytes
  function automatic void close_turn(int i);
    longint low;
    longint dev;
    turns[i]++;
    // Counting that starts after reset sees no carried overdraft
    low = longint'(turns[i]) * quanta[i];
    if (served[i] < low - (turn_carry_in ? longint'(SPEC_DEPTH * MAX_PKT) : 0) ||
        served[i] >= low + SPEC_DEPTH * MAX_PKT) begin
      fail($sformatf(
           "interface %0d served %0d bytes in %0d turns of quantum %0d",
           i,
           served[i],
           turns[i],
           quanta[i]
           ));
    end
    dev = turn_bytes - quanta[i];
    if (dev < 0) dev = -dev;
    if (dev > max_turn_dev) max_turn_dev = dev;
  endfunction

  function automatic void take_proc_cmd(mzp_seg_cmd_t c);
    int unsigned want;
    if (exp_proc.size() == 0) begin
      fail("processor command with no packet dequeued");
      return;
    end
    want = exp_proc.pop_front();
    if (cmd_id(c) != want || c.resume || c.qid.kind != QK_PROC) begin
      fail($sformatf("processor command id %0d, expected %0d", cmd_id(c), want));
    end
    proc_cmds++;
  endfunction

  // Arrivals of the running test, after the dequeue of the slot
  int arrival_pct;
  int if_span;
  int small_len_lo;
  int small_len_hi;
  int proc_pct;
  int flow_pct;
  int flow_span;

  function automatic void arrivals(longint slot);
    if (!arrivals_on) return;
    if ($urandom_range(99, 0) < arrival_pct) begin
      arrive_be($urandom_range(if_span * 4 - 1, 0), pick_len(small_len_lo, small_len_hi), slot);
    end
    if ($urandom_range(99, 0) < proc_pct) begin
      arrive_proc($urandom_range(NUM_PQ - 1, 0), pick_len(64, 1500), slot);
    end
    if (flow_span > 0 && $urandom_range(99, 0) < flow_pct) begin
      arrive_flow($urandom_range(flow_span - 1, 0), slot);
    end
  endfunction

  int backlog_len[NUM_IF];
  int backlog_hi;
  function automatic void refill(longint slot);
    if (!keep_backlog) return;
    for (int i = 0; i < NUM_IF; i++) begin
      if (backlog_len[i] == 0) continue;
      for (int n = 0; n < 4; n++) begin
        if (n > 0 && backlog_len[i] == MAX_PKT) continue;
        while (be_q[i*4+n].size() < keep_depth) begin
          if (queue_len[i*4+n] > 0) arrive_be(i * 4 + n, queue_len[i*4+n], slot);
          else
            arrive_be(i * 4 + n, backlog_len[i] < 0 ? pick_len(64, backlog_hi) : backlog_len[i],
                      slot);
        end
      end
    end
  endfunction

  // Empty a flow, best-effort or processor queue, as a flush for a bad link word does
  int flush_pct = 0;
  int flushes = 0;
  function automatic void flush(longint slot);
    int q;
    case ($urandom_range(
        2, 0
    ))
      0: begin
        q = $urandom_range(flow_span - 1, 0);
        if (flow_q[q].size() == 0) return;
        flow_q[q].delete();
        push_event(QK_FLOW, q, 1'b0, 0, slot);
      end
      1: begin
        q = $urandom_range(NUM_PQ - 1, 0);
        // Take the next processor queue that holds packets, since they drain within a few cycles
        for (int k = 0; k < NUM_PQ && proc_q[q].size() == 0; k++) q = (q + 1) % NUM_PQ;
        if (proc_q[q].size() == 0) return;
        proc_q[q].delete();
        push_event(QK_PROC, q, 1'b0, 0, slot);
      end
      default: begin
        q = $urandom_range(if_span * 4 - 1, 0);
        if (be_q[q].size() == 0) return;
        be_q[q].delete();
        push_event(QK_BE, q, 1'b0, 0, slot);
      end
    endcase
    flushes++;
  endfunction

  // One cycle of every model, driven at the falling edge
  bit evt_held;
  bit drop_cycle;
  bit credit_taken;
  int credit_left;

  // Cover points of the test plan

  covergroup cg_linesched_dequeue with function sample (int kind, int in_flight);
    cp_kind: coverpoint kind {
      bins flow = {QK_FLOW}; bins best_effort = {QK_BE}; bins proc = {QK_PROC};
    }
    cp_in_flight: coverpoint in_flight {bins one = {1}; bins two = {2}; bins three = {3};}
  endgroup

  covergroup cg_linesched_command with function sample (int kind, int len, int out_if);
    cp_kind: coverpoint kind {bins flow = {QK_FLOW}; bins best_effort = {QK_BE};}
    cp_len: coverpoint len {
      bins short = {[0 : 64]};
      bins mid_size = {[65 : 1500]};
      bins long = {[1501 : 9215]};
      bins longest = {9216};
    }
    x_kind_len: cross cp_kind, cp_len;
    cp_if: coverpoint out_if {
      bins first = {0}; bins middle = {[1 : NUM_IF - 2]}; bins last = {NUM_IF - 1};
    }
  endgroup

  covergroup cg_linesched_response with function sample (bit err, bit next_valid);
    cp_err: coverpoint err {bins clean = {1'b0}; bins error = {1'b1};}
    cp_next: coverpoint next_valid {bins emptied = {1'b0}; bins more = {1'b1};}
  endgroup

  covergroup cg_linesched_event with function sample (int kind, bit nonempty);
    cp_kind: coverpoint kind {
      bins flow = {QK_FLOW}; bins best_effort = {QK_BE}; bins proc = {QK_PROC};
    }
    cp_nonempty: coverpoint nonempty {bins emptied = {1'b0}; bins filled = {1'b1};}
    x_kind_nonempty: cross cp_kind, cp_nonempty;
  endgroup

  covergroup cg_linesched_credit with function sample (int count);
    cp_count: coverpoint count {bins one = {1}; bins several = {[2 : 14]}; bins most = {15};}
  endgroup

  cg_linesched_dequeue cover_dequeue = new;
  cg_linesched_command cover_command = new;
  cg_linesched_response cover_response = new;
  cg_linesched_event cover_event = new;
  cg_linesched_credit cover_credit = new;

  // Line dequeues between request and response
  int cover_in_flight = 0;
  bit cover_line_cmd_held = 1'b0;
  bit cover_evt_held = 1'b0;

  // Sample the handshakes that the next rising edge completes
  task automatic cover_step();
    if (!rst_n) begin
      cover_in_flight = 0;
      return;
    end
    if (rsp_valid && rsp.qid.kind != QK_PROC) cover_in_flight--;
    if (rsp_valid) cover_response.sample(rsp.err, rsp.next_valid);
    if (deq_valid && deq_ready) begin
      if (deq.qid.kind != QK_PROC) cover_in_flight++;
      cover_dequeue.sample(int'(deq.qid.kind), deq.qid.kind != QK_PROC ? cover_in_flight : -1);
    end
    if (line_cmd_valid && line_cmd_ready) begin
      cover_command.sample(int'(line_cmd.qid.kind), int'(line_cmd.desc.len),
                           int'(line_cmd.desc.out_if));
    end
    if (evt_valid && evt_ready) cover_event.sample(int'(evt.qid.kind), evt.nonempty);
    if (proc_credit_valid && proc_credit_ready) cover_credit.sample(int'(proc_credit_count));
    cover_line_cmd_held = line_cmd_valid && !line_cmd_ready;
    cover_evt_held = evt_valid && !evt_ready;
  endtask

  c_linesched_command_held :
  cover property (@(posedge clk) disable iff (!rst_n) cover_line_cmd_held);
  c_linesched_event_held :
  cover property (@(posedge clk) disable iff (!rst_n) cover_evt_held);

  task automatic model_step();
    @(negedge clk);
    cyc++;
    run = run_next;

    // Present responses, events and credits of this cycle
    rsp_valid = 1'b0;
    rsp = '0;
    // Hold a flow's response until the events issued before its dequeue have been taken
    if (rsp_sched.size() > 0 && rsp_sched[0].t <= cyc) begin
      if (rsp_sched[0].flow >= 0 &&
          flow_evt_taken[rsp_sched[0].flow] < rsp_sched[0].after_evt) begin
        rsp_held_cycles++;
      end else begin
        rsp_valid = 1'b1;
        if (rsp_sched[0].flow >= 0) flow_out[rsp_sched[0].flow]--;
        rsp = rsp_sched.pop_front().rsp;
      end
    end
    if (!evt_held) begin
      evt_valid = 1'b0;
      if (evt_sched.size() > 0 && evt_sched[0].t <= cyc) begin
        evt_valid = 1'b1;
        evt = evt_sched.pop_front().e;
      end
    end
    drop_cycle = arrivals_on && ($urandom_range(99, 0) < drop_pct);
    deq_ready  = run && !drop_cycle && ($urandom_range(99, 0) < deq_ready_pct);

    // Hold a flow's dequeue while one of its joins waits or an arrival of the last three cycles
    // may still join
    if (deq_ready && deq_valid && deq.qid.kind == QK_FLOW && int'(deq.qid.index) < NUM_FLOWS) begin
      if (flow_join_issued[deq.qid.index] > flow_join_taken[deq.qid.index] ||
          cyc - flow_arrival_t[deq.qid.index] <= 3) begin
        deq_ready = 1'b0;
        deq_held_cycles++;
      end
    end
    line_cmd_ready = $urandom_range(99, 0) < line_ready_pct;
    proc_cmd_ready = $urandom_range(99, 0) < proc_ready_pct;
    if (credit_taken) proc_credit_valid = 1'b0;
    credit_taken = 1'b0;
    if (!proc_credit_valid && credit_script.size() > 0) begin
      credit_t c;
      c = credit_script.pop_front();
      proc_credit_valid = 1'b1;
      proc_credit_queue = PQ_W'(c.queue);
      proc_credit_count = 4'(c.count);
    end else if (!proc_credit_valid && credit_left > 0 && $urandom_range(9, 0) == 0) begin
      proc_credit_valid = 1'b1;
      proc_credit_queue = PQ_W'($urandom_range(NUM_PQ - 1, 0));
      proc_credit_count = 4'($urandom_range(15, 1));
      credit_left--;
    end
    #1;
    cover_step();

    // Carry out the handshakes that complete at the next rising edge
    evt_held = evt_valid && !evt_ready;
    if (evt_valid && evt_ready && evt.qid.kind == QK_FLOW && int'(evt.qid.index) < NUM_FLOWS) begin
      flow_evt_taken[evt.qid.index]++;
      if (evt.join_valid) flow_join_taken[evt.qid.index]++;
    end
    if (cu_on && evt_valid && evt_ready && evt.qid.kind == QK_FLOW && !evt.join_valid &&
        int'(evt.qid.index) > cu_old && int'(evt.qid.index) <= cu_old + CU_NEW) begin
      cu_started[int'(evt.qid.index)-cu_old-1] = 1'b1;
      cu_vstart[int'(evt.qid.index)-cu_old-1]  = cu_be_bytes * cu_be_invw;
    end
    if (proc_credit_valid && proc_credit_ready) begin
      credits_sent += proc_credit_count;
      credit_events_sent++;
      credit_taken = 1'b1;
    end
    if (line_cmd_valid && line_cmd_ready) take_line_cmd(line_cmd);
    if (proc_cmd_valid && proc_cmd_ready) take_proc_cmd(proc_cmd);
    watch_buckets();
    if (deq_valid && deq_ready) dequeue(deq.qid, cyc);
    else if (drop_cycle && $urandom_range(99, 0) < flush_pct) flush(cyc);
    else if (drop_cycle) pushout(cyc);
    arrivals(cyc);
    refill(cyc);
  endtask

  // Step the models in one process of their own, so that the simulator builds the step once
  initial forever model_step();

  // Wait until the models have finished the next cycle
  task automatic cycle_models();
    @(negedge clk);
    #2;
  endtask

  // Register access
  task automatic csr_access(bit we, logic [11:0] offset, logic [31:0] wdata,
                            output logic [31:0] rdata, output logic err);
    int waited;
    cycle_models();
    csr_req.valid = 1'b1;
    csr_req.we = we;
    csr_req.addr = BLK | 16'(offset);
    csr_req.wdata = wdata;
    cycle_models();
    csr_req = '0;
    waited  = 1;
    while (!csr_rsp.ack && waited < 16) begin
      cycle_models();
      waited++;
    end
    if (!csr_rsp.ack) fail($sformatf("no register response at 0x%03h", offset));
    rdata = csr_rsp.rdata;
    err   = csr_rsp.err;
  endtask

  task automatic csr_write(logic [11:0] offset, logic [31:0] wdata);
    logic [31:0] rdata;
    logic err;
    csr_access(1'b1, offset, wdata, rdata, err);
    if (err) fail($sformatf("register write at 0x%03h failed", offset));
  endtask

  task automatic csr_expect(logic [11:0] offset, logic [31:0] want, string name);
    logic [31:0] rdata;
    logic err;
    csr_access(1'b0, offset, '0, rdata, err);
    if (err || rdata !== want) begin
      fail($sformatf("%s reads 0x%08h, expected 0x%08h", name, rdata, want));
    end
  endtask

  // Table window access, held until ready, answered at least one cycle later
  task automatic tbl_access(bit we, logic [5:0] id, int unsigned addr, logic [63:0] wdata,
                            output logic [63:0] rdata, output logic err);
    int waited;
    cycle_models();
    tbl_req_valid = 1'b1;
    tbl_req = '0;
    tbl_req.we = we;
    tbl_req.table_id = id;
    tbl_req.addr = TBL_ADDR_W'(addr);
    tbl_req.wdata = TBL_DATA_W'(wdata);
    waited = 0;
    do begin
      cycle_models();
      waited++;
    end while (!tbl_req_ready && waited < 8);
    if (waited >= 8) fail($sformatf("table %0d address %0d not taken in eight cycles", id, addr));
    tbl_req_valid = 1'b0;
    waited = 0;
    while (!tbl_rsp_valid && waited < 16) begin
      cycle_models();
      waited++;
    end
    if (!tbl_rsp_valid) fail($sformatf("no table response for table %0d", id));
    rdata = tbl_rsp.rdata[63:0];
    err   = tbl_rsp.err;
  endtask

  task automatic tbl_write(logic [5:0] id, int unsigned addr, logic [63:0] wdata);
    logic [63:0] rdata;
    logic err;
    tbl_access(1'b1, id, addr, wdata, rdata, err);
    if (err) fail($sformatf("table %0d write at %0d failed", id, addr));
  endtask

  task automatic tbl_expect(logic [5:0] id, int unsigned addr, logic [63:0] want, string name);
    logic [63:0] rdata;
    logic err;
    tbl_access(1'b0, id, addr, '0, rdata, err);
    if (err || rdata !== want) begin
      fail($sformatf("%s reads 0x%016h, expected 0x%016h", name, rdata, want));
    end
  endtask

  task automatic set_iface(int i, int quantum, int overhead, int shift);
    quanta[i] = quantum;
    overhead_of[i] = overhead;
    shift_of[i] = shift;
    tbl_write(
        TBL_IFACE, i,
        64'(quantum) | (64'(overhead) << 16) | (64'(shift) << 24) | (64'(be_quanta[i]) << 32));
  endtask

  // Rate in bits per second, burst in bytes
  task automatic set_shaper(int i, real bps, int burst);
    longint rate;
    rate = longint'(bps / 8.0 / 80.0e6 * RATE_ONE);
    tbl_write(TBL_SHAPER, i, (64'(burst) << 33) | (64'(rate) << 1) | 64'd1);
  endtask

  task automatic set_flow(int f, int i, longint invw);
    flow_if[f]   = i;
    flow_invw[f] = invw;
    tbl_write(TBL_FLOW, f, (64'(i) << 24) | 64'(invw));
  endtask

  // Send a barrier and count the cycles until it is answered
  task automatic barrier(string when);
    int waited;
    cycle_models();
    tbl_barrier_req = 1'b1;
    cycle_models();
    tbl_barrier_req = 1'b0;
    waited = 0;
    while (!tbl_barrier_done && waited < 64) begin
      cycle_models();
      waited++;
    end
    if (!tbl_barrier_done) fail($sformatf("barrier %s not answered in 64 cycles", when));
    else $display("random: barrier %s answered after %0d cycles", when, waited);
    cycle_models();
    if (tbl_barrier_done) fail($sformatf("barrier %s answered twice", when));
  endtask

  task automatic run_cycles(int n);
    repeat (n) cycle_models();
  endtask

  function automatic int queued();
    int n;
    n = 0;
    for (int q = 0; q < NUM_BEQ; q++) n += be_q[q].size();
    for (int q = 0; q < NUM_PQ; q++) n += proc_q[q].size();
    for (int q = 0; q < NUM_FLOWS; q++) n += flow_q[q].size();
    return n;
  endfunction

  // Stop arrivals and wait until every queue is served
  task automatic drain(int limit);
    int waited;
    bit busy;
    arrivals_on = 1'b0;
    keep_backlog = 1'b0;
    line_ready_pct = 100;
    proc_ready_pct = 100;
    deq_ready_pct = 100;
    waited = 0;
    do begin
      cycle_models();
      waited++;
      busy = rsp_sched.size() > 0 || evt_sched.size() > 0 || exp_line.size() > 0 ||
          exp_proc.size() > 0 || credit_left > 0 || credit_script.size() > 0;
      if (!busy) busy = queued() > 0;
    end while (busy && waited < limit);
    if (busy) begin
      fail($sformatf("queues not drained after %0d cycles, %0d packets queued", limit, queued()));
      for (int q = 0; q < NUM_BEQ; q++) begin
        if (be_q[q].size() > 0) $display("  queue %0d holds %0d packets", q, be_q[q].size());
      end
      for (int q = 0; q < NUM_FLOWS; q++) begin
        if (flow_q[q].size() > 0) $display("  flow %0d holds %0d packets", q, flow_q[q].size());
      end
    end
    run_cycles(50);
  endtask

  task automatic reset_models();
    for (int q = 0; q < NUM_BEQ; q++) be_q[q].delete();
    for (int q = 0; q < NUM_PQ; q++) proc_q[q].delete();
    for (int q = 0; q < NUM_FLOWS; q++) begin
      flow_q[q].delete();
      flow_lens[q].delete();
      flow_rng[q] = (64'(seed) << 32) ^ (64'(q + 1) * 64'h9E37_79B9_7F4A_7C15);
      flow_evt_issued[q] = 0;
      flow_evt_taken[q] = 0;
      flow_join_issued[q] = 0;
      flow_join_taken[q] = 0;
      flow_arrival_t[q] = -100;
      flow_out[q] = 0;
      exact_tags[q].delete();
      flow_if[q] = 0;
      flow_invw[q] = 0;
      flow_len_lo[q] = 64;
      flow_len_hi[q] = 1500;
      flow_alt[q] = 0;
      flow_next_seq[q] = 0;
      flow_deq_seq[q] = 0;
      flow_keep[q] = 1'b0;
      flow_bytes[q] = 0;
      flow_pkts[q] = 0;
      bx_ptr[q] = 0;
      bx_bytes[q] = 0;
    end
    rsp_sched.delete();
    evt_sched.delete();
    joins_sent = 0;
    aheads_sent = 0;
    max_flow_out = 0;
    refill_pair_flow = -1;
    pair_refills = 0;
    rsp_held_cycles = 0;
    deq_held_cycles = 0;
    credit_script.delete();
    exp_line.delete();
    exp_proc.delete();
    chk_flows.delete();
    sh_list.delete();
    evt_held = 1'b0;
    evt_valid = 1'b0;
    rsp_valid = 1'b0;
    proc_credit_valid = 1'b0;
    tbl_req_valid = 1'b0;
    credit_taken = 1'b0;
    credit_left = 0;
    last_rsp_t = cyc;
    line_cmds = 0;
    proc_cmds = 0;
    flow_cmds = 0;
    line_bytes_model = 0;
    credits_sent = 0;
    credit_events_sent = 0;
    for (int q = 0; q < NUM_BEQ; q++) queue_len[q] = 0;
    for (int i = 0; i < NUM_IF; i++) begin
      served[i] = 0;
      turns[i] = 0;
      quanta[i] = QUANTUM_RESET;
      backlog_len[i] = 0;
      if_first_t[i] = -1;
      if_last_t[i] = -1;
      if_bytes[i] = 0;
      if_start_t[i] = -1;
      if_count[i] = 0;
      overhead_of[i] = 0;
      sh_rate[i] = 0.0;
      sh_pkt[i] = 0;
      sh_neg[i] = 1'b0;
      sh_armed[i] = 1'b0;
      sh_marked[i] = 1'b0;
      sh_started[i] = 1'b0;
      shift_of[i] = 0;
      be_quanta[i] = 0;
    end
    backlog_hi = MAX_PKT;
    last_if = -1;
    max_turn_dev = 0;
    tag_check = 1'b0;
    chk_if = -1;
    chk_hw_bytes = 0;
    tags_checked = 0;
    departures_checked = 0;
    worst_margin = 64'h7fff_ffff_ffff_ffff;
    sh_worst = 0.0;
    flow_span = 0;
    flow_pct = 0;
    cu_on = 1'b0;
    drr_on = 1'b0;
    cu_started = '{default: 1'b0};
    cu_be_bytes = 0;
    cu_hw_bytes = 0;
    cu_deqs = '{default: 0};
    cu_margin = 64'h7fff_ffff_ffff_ffff;
    cu_worst_lag = 0;
  endtask

  // Initialize the RAMs and let the unit run
  task automatic init_rams();
    int waited;
    cycle_models();
    ram_ctl.init_start = 1'b1;
    cycle_models();
    ram_ctl.init_start = 1'b0;
    waited = 0;
    while (!init_done && waited < 200000) begin
      cycle_models();
      waited++;
    end
    if (!init_done) fail("RAM initialization did not finish");
    $display("start: RAMs initialized in %0d cycles", waited);
    run_next = 1'b1;
    run_cycles(2);
  endtask

  task automatic start(int cycles_in_reset);
    rst_n = 1'b0;
    run = 1'b0;
    run_next = 1'b0;
    reset_models();
    repeat (cycles_in_reset) @(negedge clk);
    rst_n = 1'b1;
    init_rams();
  endtask

  task automatic counters_match();
    csr_expect(R_LINE_PKTS, 32'(line_cmds), "LINE_PKTS");
    csr_expect(R_LINE_BYTES, 32'(line_bytes_model), "LINE_BYTES");
    csr_expect(R_PROC_PKTS, 32'(proc_cmds), "PROC_PKTS");
    csr_expect(R_PROC_CREDITS, credits_sent, "PROC_CREDITS");
    csr_expect(R_CREDIT_EVENTS, credit_events_sent, "CREDIT_EVENTS");
    csr_expect(R_FLOW_PKTS, 32'(flow_cmds), "FLOW_PKTS");
  endtask

  // Run the accuracy script on the departure log
  task automatic run_script(string args);
    int status;
    string cmd;
    cmd = $sformatf("python3 dv/linesched/accuracy.py %s", args);
    $display("script: %s", cmd);
    status = $system(cmd);
    if (status != 0) fail($sformatf("accuracy script failed with status %0d", status));
  endtask

  // Tests

  task automatic test_random();
    logic [31:0] rdata;
    logic [63:0] rdata64;
    logic err;
    arrival_pct = 20;
    proc_pct = 8;
    if_span = 24;
    small_len_lo = 64;
    small_len_hi = 2000;
    deq_ready_pct = 70;
    line_ready_pct = 60;
    proc_ready_pct = 50;
    drop_pct = 2;
    rsp_extra = 3;
    credit_left = 40;
    flow_span = 64;
    flow_pct = 10;
    for (int i = 0; i < if_span; i++) begin
      be_quanta[i] = $urandom_range(4000, 0);
      set_iface(i, $urandom_range(20000, 512), 0, $urandom_range(12, 0));
    end
    for (int f = 0; f < flow_span; f++) begin
      set_flow(f, $urandom_range(if_span - 1, 0), $urandom_range(20000, 1));
      flow_len_lo[f] = 64;
      flow_len_hi[f] = 2000;
    end

    // Flushes also send the last flow to the last interface
    if (flush_pct > 0) set_flow(flow_span - 1, NUM_IF - 1, $urandom_range(20000, 1));
    tbl_expect(TBL_IFACE, 3,
               64'(quanta[3]) | (64'(overhead_of[3]) << 16) | (64'(shift_of[3]) << 24) |
               (64'(be_quanta[3]) << 32),
               "interface 3");
    tbl_expect(TBL_IFACE, NUM_IF - 1, 64'(QUANTUM_RESET), "last interface");
    tbl_expect(TBL_FLOW, 5, (64'(flow_if[5]) << 24) | 64'(flow_invw[5]), "flow 5");
    tbl_access(1'b0, TBL_FLOW, NUM_FLOWS + NUM_IF, '0, rdata64, err);
    if (!err) fail("flow table read past its end answered without error");
    tbl_access(1'b0, 6'd59, 0, '0, rdata64, err);
    if (!err) fail("read of table 59 answered without error");
    csr_access(1'b0, 12'h300, '0, rdata, err);
    if (!err) fail("undecoded register answered without error");
    arrivals_on = 1'b1;
    barrier("while idle");
    for (int k = 0; k < 10; k++) begin
      run_cycles(2000);
      $display("random: %0d cycles, %0d line and %0d processor packets, %0d queued", cyc,
               line_cmds, proc_cmds, queued());
      if (k == 4) barrier("under traffic");
    end
    drain(100000);
    counters_match();
    if (line_cmds < 1000 || proc_cmds < 100) fail("too little traffic to judge");
    if (flush_pct > 0) begin
      $display("random: %0d queues flushed", flushes);
      if (flushes < 20) fail("too few flushes to judge");
    end
  endtask

  // Random traffic with queues emptied by flushes
  task automatic test_flush();
    flush_pct = 40;
    test_random();
  endtask

  // Every interface backlogged with its own quantum
  task automatic test_share();
    deq_ready_pct = 90;
    line_ready_pct = 100;
    proc_ready_pct = 100;
    drop_pct = 0;
    rsp_extra = 1;
    keep_depth = 4;
    for (int i = 0; i < 32; i++) begin
      set_iface(i, $urandom_range(65535, SPEC_DEPTH * MAX_PKT + 1), 0, 0);
      backlog_len[i] = -1;
    end
    check_turns  = 1'b1;
    keep_backlog = 1'b1;
    refill(cyc);
    for (int k = 0; k < 8; k++) begin
      run_cycles(2500);
      $display("share: %0d cycles, %0d packets, interface 0 had %0d turns", cyc, line_cmds,
               turns[0]);
    end
    check_turns = 1'b0;
    for (int i = 0; i < 32; i++) begin
      if (turns[i] < 3) fail($sformatf("interface %0d had only %0d turns", i, turns[i]));
    end
    $display("share: largest difference between one turn and its quantum %0d bytes", max_turn_dev);
    drain(200000);
  endtask

  // 250 interfaces of 9,216-byte packets beside one of 64-byte packets
  task automatic test_mixed();
    localparam int SMALL = 250;
    longint total;
    longint small_bytes;
    longint start_bytes[SMALL];
    longint total_start;
    longint small_start;
    longint worst;
    int rounds;
    real share;
    deq_ready_pct = 100;
    line_ready_pct = 100;
    proc_ready_pct = 100;
    drop_pct = 0;
    rsp_extra = 0;
    keep_depth = 4;
    for (int i = 0; i < SMALL; i++) backlog_len[i] = MAX_PKT;
    backlog_len[SMALL] = 64;
    keep_backlog = 1'b1;
    check_turns = 1'b0;
    refill(cyc);

    // Skip the first turn of the small interface, then measure over twenty of its turns
    while (!(last_if >= 0 && last_if != SMALL && served[SMALL] > 0)) cycle_models();
    small_start = served[SMALL];
    for (int i = 0; i < SMALL; i++) start_bytes[i] = served[i];
    total_start = 0;
    for (int i = 0; i <= SMALL; i++) total_start += served[i];
    rounds = 0;
    while (rounds < 20) begin
      int was;
      was = last_if;
      cycle_models();
      if (was == SMALL && last_if != SMALL) begin
        rounds++;
        if (rounds % 5 == 0)
          $display("mixed: %0d turns of the small interface by cycle %0d", rounds, cyc);
      end
    end
    small_bytes = served[SMALL] - small_start;
    total = -total_start;
    for (int i = 0; i <= SMALL; i++) total += served[i];
    share = real'(small_bytes) / real'(total);
    $display("mixed: small interface %0d of %0d bytes, share %.5f, expected %.5f", small_bytes,
             total, share, 1.0 / 251.0);
    $display("mixed: small interface sends %.1f packets per 72,000 line cycles",
             share * 72000.0 * 32.0 / 64.0);

    // Check every interface against total/251 bytes
    if (small_bytes * 251 < total - 251 * SHARE_SLACK ||
        small_bytes * 251 > total + 251 * SHARE_SLACK) begin
      fail("small interface share outside the bound");
    end
    worst = 0;
    for (int i = 0; i < SMALL; i++) begin
      longint got;
      got = served[i] - start_bytes[i];
      if (got * 251 < total - 251 * SHARE_SLACK || got * 251 > total + 251 * SHARE_SLACK) begin
        fail($sformatf("interface %0d got %0d bytes of %0d", i, got, total));
      end
      if (got * 251 - total > worst) worst = got * 251 - total;
      if (total - got * 251 > worst) worst = total - got * 251;
    end
    $display("mixed: largest difference of a large interface from its share %0d bytes",
             worst / 251);
    drain(400000);
  endtask

  // One queue of 64-byte packets: cycles per decision
  task automatic test_rate();
    longint first_cyc;
    longint first_cmds;
    real per;
    deq_ready_pct = 100;
    line_ready_pct = 100;
    proc_ready_pct = 100;
    drop_pct = 0;
    rsp_extra = 0;
    keep_depth = 4;
    backlog_len[5] = 64;
    keep_backlog = 1'b1;
    refill(cyc);
    run_cycles(200);
    first_cyc  = cyc;
    first_cmds = line_cmds;
    run_cycles(3000);
    per = real'(cyc - first_cyc) / real'(line_cmds - first_cmds);
    $display("rate: one queue of 64-byte packets, %.2f cycles per decision", per);
    if (per > 3.0) fail($sformatf("%.2f cycles per decision, more than 3", per));
    drain(20000);
  endtask

  // Reset in mid-traffic, a register read in the first cycle after it, then traffic again
  task automatic test_reset();
    logic [31:0] rdata;
    logic err;
    arrival_pct = 40;
    proc_pct = 10;
    if_span = 16;
    small_len_lo = 64;
    small_len_hi = 1500;
    deq_ready_pct = 80;
    line_ready_pct = 70;
    proc_ready_pct = 70;
    drop_pct = 1;
    rsp_extra = 2;
    set_iface(0, 100, 0, 0);
    csr_write(R_PROC_WINDOW, 32'd2);
    arrivals_on = 1'b1;
    run_cycles(3000);
    $display("reset: %0d packets before the reset", line_cmds);
    arrivals_on = 1'b0;
    rst_n = 1'b0;
    run = 1'b0;
    run_next = 1'b0;
    reset_models();
    @(negedge clk);
    rst_n = 1'b1;
    csr_req.valid = 1'b1;
    csr_req.we = 1'b0;
    csr_req.addr = BLK | 16'(R_PROC_WINDOW);
    @(negedge clk);
    csr_req = '0;
    if (!csr_rsp.ack || csr_rsp.rdata != 0) begin
      fail($sformatf("PROC_WINDOW0 after reset read 0x%08h", csr_rsp.rdata));
    end
    if (deq_valid || line_cmd_valid || proc_cmd_valid || evt_ready) begin
      fail("outputs active after reset before run");
    end
    csr_expect(12'h000, 32'd0, "LINE_PKTS after reset");
    init_rams();
    tbl_expect(TBL_IFACE, 0, 64'(QUANTUM_RESET), "interface 0 after reset");
    arrivals_on = 1'b1;
    run_cycles(3000);
    drain(20000);
    counters_match();
    $display("reset: %0d packets after the reset", line_cmds);
  endtask

  // Tag at which exact SCFQ on the checked interface has served at least the given bytes
  function automatic longint exact_tag_at(longint bytes);
    longint low;
    longint high;
    low  = 0;
    high = 1;
    foreach (chk_flows[n]) begin
      int f;
      f = chk_flows[n];
      if (exact_tags[f].size() > 0 && exact_tags[f][exact_tags[f].size()-1] > high) begin
        high = exact_tags[f][exact_tags[f].size()-1];
      end
    end
    while (high - low > 1) begin
      longint mid;
      mid = low + (high - low) / 2;
      if (exact_bytes(mid) >= bytes) high = mid;
      else low = mid;
    end
    return high;
  endfunction

  // Hold an interface with a zero quantum until every activation is in, so that all its flows
  // start at V = 0 as the exact model does
  task automatic settle_events();
    int waited;
    waited = 0;
    while ((evt_sched.size() > 0 || evt_valid) && waited < 200000) begin
      cycle_models();
      waited++;
    end
    run_cycles(200);
  endtask

  // 64 reserved flows, spread 1,000:1, on one interface shaped to 2.5 Gb/s
  task automatic test_reserved(bit busy);
    localparam int FLOWS = 64;
    localparam longint WINDOW = 200000;
    localparam longint WARMUP = 100000;
    longint bytes0[FLOWS];
    localparam real LINK_BPS = 2.5e9;
    real link;
    real weight_sum;
    real expected;
    real allowed;
    real worst_rel;
    real err_bytes;
    longint start_t;
    int fd;
    deq_ready_pct = 100;
    line_ready_pct = 100;
    proc_ready_pct = 100;
    drop_pct = 0;
    rsp_extra = 0;
    keep_depth = 3;
    chk_if = 7;
    len_max = 1500;
    bucket_width = 64'd1 << 17;
    link = LINK_BPS / 8.0 / 80.0e6;
    set_iface(chk_if, 0, 0, 17);
    set_shaper(chk_if, LINK_BPS, 16000);
    weight_sum = 0.0;
    for (int f = 0; f < FLOWS; f++) begin
      set_flow(f, chk_if, longint'(8388.608 * (1000.0 ** (real'(f) / 63.0)) + 0.5));
      weight_sum += 1.0 / real'(flow_invw[f]);
      flow_keep[f] = 1'b1;
      chk_flows.push_back(f);
    end
    if (busy) begin
      for (int i = 0; i < 16; i++) begin
        if (i != chk_if) backlog_len[i] = -1;
      end
    end
    log_fd = $fopen("linesched_departures.csv", "w");
    fd = $fopen("linesched_flows.csv", "w");
    $fdisplay(fd, "flow,iface,inv_weight,rate");
    for (int f = 0; f < FLOWS; f++) begin
      $fdisplay(fd, "%0d,%0d,%0d,%.9f", f, chk_if, flow_invw[f],
                link * (1.0 / real'(flow_invw[f])) / weight_sum);
    end
    $fclose(fd);
    tag_check = 1'b1;
    keep_backlog = 1'b1;
    for (int f = 0; f < FLOWS; f++) begin
      while (flow_q[f].size() < keep_depth) arrive_flow(f, cyc);
    end
    refill(cyc);
    settle_events();
    set_iface(chk_if, 9216, 0, 17);

    // Measure over a window that starts once the interface has run for WARMUP cycles
    while (if_start_t[chk_if] < 0) cycle_models();
    while (cyc < if_start_t[chk_if] + WARMUP) cycle_models();
    start_t = cyc;
    for (int f = 0; f < FLOWS; f++) bytes0[f] = flow_bytes[f];
    $display("reserved: warm-up done, %0d reserved packets so far", flow_cmds);
    for (int k = 0; k < 10; k++) begin
      while (cyc < start_t + WINDOW * (k + 1) / 10) cycle_models();
      $display("reserved: %0d cycles, %0d reserved packets, %0d tags and %0d departures checked",
               cyc - start_t, flow_cmds, tags_checked, departures_checked);
    end
    begin
      longint total;
      total = 0;
      for (int f = 0; f < FLOWS; f++) total += flow_bytes[f] - bytes0[f];
      $display("reserved: the interface sent %0d bytes in the window, %.0f at its rate", total,
               link * real'(WINDOW));
    end
    worst_rel = 0.0;
    for (int f = 0; f < FLOWS; f++) begin
      expected  = link * (1.0 / real'(flow_invw[f])) / weight_sum * real'(WINDOW);
      allowed   = (0.005 * expected > real'(len_max)) ? 0.005 * expected : real'(len_max);
      err_bytes = real'(flow_bytes[f] - bytes0[f]) - expected;
      if (err_bytes < 0.0) err_bytes = -err_bytes;
      if (err_bytes / allowed > worst_rel) worst_rel = err_bytes / allowed;
      if (f % 9 == 0 || err_bytes > allowed) begin
        $display("reserved: flow %2d sent %0d bytes, reservation %.1f, off by %.1f (allowed %.1f)",
                 f, flow_bytes[f] - bytes0[f], expected, err_bytes, allowed);
      end
      if (err_bytes > allowed) fail($sformatf("flow %0d missed its reservation", f));
    end
    $display("reserved: largest error %.3f of the allowed error", worst_rel);

    // Put the same window on exact SCFQ at the interface rate, for comparison
    begin
      longint at_start[FLOWS];
      real exact_worst;
      int exact_flow;
      void'(exact_bytes(exact_tag_at(longint'(link * real'(start_t - if_start_t[chk_if])))));
      for (int f = 0; f < FLOWS; f++) at_start[f] = bx_bytes[f];
      void'(exact_bytes(
          exact_tag_at(longint'(link * real'(start_t + WINDOW - if_start_t[chk_if])))
      ));
      exact_worst = 0.0;
      exact_flow  = 0;
      for (int f = 0; f < FLOWS; f++) begin
        expected  = link * (1.0 / real'(flow_invw[f])) / weight_sum * real'(WINDOW);
        allowed   = (0.005 * expected > real'(len_max)) ? 0.005 * expected : real'(len_max);
        err_bytes = real'(bx_bytes[f] - at_start[f]) - expected;
        if (err_bytes < 0.0) err_bytes = -err_bytes;
        if (err_bytes / allowed > exact_worst) begin
          exact_worst = err_bytes / allowed;
          exact_flow  = f;
        end
      end
      $display(
          "reserved: exact SCFQ at the same rate over the same window reaches %.3f of the allowed error (flow %0d)",
          exact_worst, exact_flow);
      $display("reserved: exact SCFQ gives flow 0 %0d bytes in the window",
               bx_bytes[0] - at_start[0]);
    end
    $display("reserved: smallest margin to exact SCFQ plus the bound %0d bytes", worst_margin);
    if (departures_checked < 1000) fail("too few reserved departures to judge");
    $fclose(log_fd);
    log_fd = 0;
    run_script($sformatf(
               "reserved --start %0d --window %0d --link %.9f --max-packet %0d",
               start_t,
               WINDOW,
               link,
               len_max
               ));
  endtask

  // Interface shapers from 1 Mb/s to 10 Gb/s, on best-effort traffic and on one reserved flow
  task automatic test_shaper();
    localparam int RATES = 6;
    localparam int SHAPED = 2 * RATES;
    localparam int OVERHEAD = 20;
    localparam longint LENGTH = 1000000;
    real bps[RATES];
    int len_of[SHAPED];
    real rate;
    real span;
    real got;
    real allowed;
    int fd;
    bps = '{1.0e6, 1.0e7, 1.0e8, 1.0e9, 2.5e9, 1.0e10};
    deq_ready_pct = 100;
    line_ready_pct = 100;
    proc_ready_pct = 100;
    drop_pct = 0;
    rsp_extra = 0;
    keep_depth = 3;
    fd = $fopen("linesched_shapers.csv", "w");
    $fdisplay(fd, "iface,rate,overhead,max_packet");
    for (int i = 0; i < SHAPED; i++) begin
      len_of[i] = (i % RATES < 2) ? 64 : 1500;
      set_iface(i, 9216, OVERHEAD, 0);
      set_shaper(i, bps[i%RATES], 16000);
      sh_rate[i] = bps[i%RATES] / 8.0 / 80.0e6;
      sh_list.push_back(i);
      sh_pkt[i] = len_of[i] + OVERHEAD;
      if (i < RATES) begin
        backlog_len[i] = len_of[i];
      end else begin
        set_flow(i, i, 1000);
        flow_len_lo[i] = len_of[i];
        flow_len_hi[i] = len_of[i];
        flow_keep[i]   = 1'b1;
        while (flow_q[i].size() < keep_depth) arrive_flow(i, cyc);
      end
      $fdisplay(fd, "%0d,%.9f,%0d,%0d", i, bps[i%RATES] / 8.0 / 80.0e6, OVERHEAD, len_of[i]);
    end
    $fclose(fd);
    log_fd = $fopen("linesched_departures.csv", "w");
    keep_backlog = 1'b1;
    refill(cyc);
    for (int k = 0; k < 10; k++) begin
      run_cycles(LENGTH / 10);
      $display("shaper: %0d cycles, %0d packets", cyc, line_cmds);
    end
    for (int i = 0; i < SHAPED; i++) begin
      rate = bps[i%RATES] / 8.0 / 80.0e6;
      span = real'(if_last_t[i] - if_first_t[i]);
      got = real'(if_bytes[i]);
      allowed = 0.0005 * rate * span + real'(len_of[i] + OVERHEAD);
      $display(
          "shaper: interface %0d (%s) at %.0f b/s sent %.0f bytes in %.0f cycles, %.0f expected, error %.4f%%",
          i, (i < RATES) ? "best effort" : "reserved flow", bps[i%RATES], got, span, rate * span,
          100.0 * (got - rate * span) / (rate * span));
      if (got - rate * span > allowed || rate * span - got > allowed) begin
        fail($sformatf("shaper of interface %0d off its rate", i));
      end
    end
    $display("shaper: largest lead over the rate %.3f of one packet", sh_worst);
    $fclose(log_fd);
    log_fd = 0;
    run_script("shaper");
  endtask

  // Shapers at 1, 5 and 10 Gb/s on best-effort queues of 64 to 1,500-byte packets, every
  // departure's lead over the rate checked against the largest packet
  task automatic test_shaper_mixed();
    localparam int RATES = 3;
    localparam int OVERHEAD = 20;
    localparam int LONGEST = 1500;
    localparam longint LENGTH = 1000000;
    real bps[RATES];
    real rate;
    real span;
    real got;
    real allowed;
    bps = '{1.0e9, 5.0e9, 1.0e10};
    deq_ready_pct = 100;
    line_ready_pct = 100;
    proc_ready_pct = 100;
    drop_pct = 0;
    rsp_extra = 0;
    keep_depth = 3;
    backlog_hi = LONGEST;
    for (int i = 0; i < RATES; i++) begin
      set_iface(i, 9216, OVERHEAD, 0);
      set_shaper(i, bps[i], 16000);
      sh_rate[i] = bps[i] / 8.0 / 80.0e6;
      sh_list.push_back(i);
      sh_pkt[i] = LONGEST + OVERHEAD;
      backlog_len[i] = -1;
    end
    keep_backlog = 1'b1;
    refill(cyc);
    for (int k = 0; k < 10; k++) begin
      run_cycles(LENGTH / 10);
      $display("shaper_mixed: %0d cycles, %0d packets", cyc, line_cmds);
    end
    for (int i = 0; i < RATES; i++) begin
      rate = sh_rate[i];
      span = real'(if_last_t[i] - if_first_t[i]);
      got = real'(if_bytes[i]);
      allowed = 0.0005 * rate * span + real'(LONGEST + OVERHEAD);
      $display(
          "shaper_mixed: interface %0d at %.0f b/s sent %.0f bytes in %.0f cycles, %.0f expected, error %.4f%%",
          i, bps[i], got, span, rate * span, 100.0 * (got - rate * span) / (rate * span));
      if (got - rate * span > allowed || rate * span - got > allowed) begin
        fail($sformatf("shaper of interface %0d off its rate", i));
      end
    end
    $display("shaper_mixed: largest lead over the rate %.3f of one packet", sh_worst);
  endtask

  // Shapers at 1 Mb/s, 100 Mb/s, 5 Gb/s and 10 Gb/s on best-effort queues of 64 to 9,216-byte
  // packets, with a burst limit of one maximum packet
  task automatic test_shaper_exact();
    localparam int RATES = 4;
    localparam int OVERHEAD = 20;
    localparam longint LENGTH = 1000000;
    real bps[RATES];
    real rate;
    real span;
    real got;
    real allowed;
    bps = '{1.0e6, 1.0e8, 5.0e9, 1.0e10};
    deq_ready_pct = 100;
    line_ready_pct = 100;
    proc_ready_pct = 100;
    drop_pct = 0;
    rsp_extra = 0;
    keep_depth = 3;
    backlog_hi = MAX_PKT;
    for (int i = 0; i < RATES; i++) begin
      set_iface(i, 9216, OVERHEAD, 0);
      set_shaper(i, bps[i], MAX_PKT);
      sh_rate[i] = bps[i] / 8.0 / 80.0e6;
      sh_list.push_back(i);
      sh_pkt[i] = MAX_PKT + OVERHEAD;
      backlog_len[i] = -1;
    end
    keep_backlog = 1'b1;
    refill(cyc);
    for (int k = 0; k < 10; k++) begin
      run_cycles(LENGTH / 10);
      $display("shaper_exact: %0d cycles, %0d packets", cyc, line_cmds);
    end
    // Measure each rate from the first packet of the lead check to the end, or from the first
    // departure where the bucket has not run negative twice in the test
    for (int i = 0; i < RATES; i++) begin
      rate = sh_rate[i];
      if (sh_started[i]) begin
        span = real'(cyc - sh_first_t[i]);
        got  = real'(sh_bytes[i]);
      end else begin
        span = real'(cyc - if_start_t[i]);
        got  = real'(sh_after_first[i]);
      end
      allowed = 0.0005 * rate * span + real'(MAX_PKT + OVERHEAD);
      $display(
          "shaper_exact: interface %0d at %.0f b/s sent %.0f bytes in %.0f cycles, %.0f expected, error %.4f%%",
          i, bps[i], got, span, rate * span, 100.0 * (got - rate * span) / (rate * span));
      if (got - rate * span > allowed || rate * span - got > allowed) begin
        fail($sformatf("shaper of interface %0d off its rate", i));
      end
      if (if_count[i] == 0) fail($sformatf("interface %0d sent nothing", i));
    end
    $display("shaper_exact: largest lead over the rate %.3f of one packet", sh_worst);
  endtask

  // Flip two bits of one word of a RAM
  task automatic inject_two(int ram, int addr);
    @(negedge clk);
    ram_ctl.inj_valid = 1'b1;
    ram_ctl.inj_ram   = 8'(ram);
    ram_ctl.inj_addr  = 24'(addr);
    ram_ctl.inj_bit0  = 10'd0;
    ram_ctl.inj_bit1  = 10'd1;
    ram_ctl.inj_two   = 1'b1;
    @(negedge clk);
    ram_ctl.inj_valid = 1'b0;
    run_cycles(8);
  endtask

  // A two-bit error in the lengths word of a backlogged flow of one closed interface, which is
  // then opened beside eight busy interfaces. It must be marked broken and send nothing, while
  // the others are served to the end.
  // Keep interfaces 0 to 7 busy with one kept flow each and best-effort backlog
  task automatic keep_eight_busy();
    for (int i = 0; i < 8; i++) begin
      set_iface(i, 9216, 0, 6);
      set_flow(100 + i, i, 1000 + 500 * i);
      flow_keep[100+i] = 1'b1;
      while (flow_q[100+i].size() < keep_depth) arrive_flow(100 + i, cyc);
      backlog_len[i] = -1;
    end
    backlog_hi   = 1500;
    keep_backlog = 1'b1;
    refill(cyc);
    settle_events();
    run_cycles(2000);
  endtask

  task automatic test_broken_lengths();
    localparam int BAD_IF = 11;
    localparam int BAD_FLOW = 22;
    int held;
    int waited;
    bit busy;
    logic [31:0] value;
    logic err;
    deq_ready_pct = 90;
    line_ready_pct = 90;
    proc_ready_pct = 100;
    drop_pct = 0;
    rsp_extra = 0;
    keep_depth = 3;

    // Fill the flow while its interface is closed
    set_iface(BAD_IF, 0, 0, 6);
    set_flow(BAD_FLOW, BAD_IF, 2000);
    for (int k = 0; k < 6; k++) arrive_flow(BAD_FLOW, cyc);
    keep_eight_busy();

    // Break the lengths word, then open the interface
    inject_two(RAM_LENGTHS, BAD_FLOW);
    $display("broken_lengths: two-bit error in the lengths word of flow %0d", BAD_FLOW);
    set_iface(BAD_IF, 9216, 0, 6);
    run_cycles(20000);
    $display("broken_lengths: %0d packets sent, %0d by interface %0d", line_cmds, if_count[BAD_IF],
             BAD_IF);

    // Let every other queue drain
    keep_backlog = 1'b0;
    held = flow_q[BAD_FLOW].size();
    waited = 0;
    do begin
      cycle_models();
      waited++;
      busy = rsp_sched.size() > 0 || evt_sched.size() > 0 || exp_line.size() > 0;
      for (int i = 0; i < 8; i++) begin
        for (int q = 0; q < 4; q++) if (be_q[i*4+q].size() > 0) busy = 1'b1;
        if (flow_q[100+i].size() > 0) busy = 1'b1;
      end
    end while (busy && waited < 100000);
    run_cycles(200);
    if (busy) fail("the interfaces without errors did not drain");
    if (if_count[BAD_IF] != 0)
      fail($sformatf("the broken interface sent %0d packets", if_count[BAD_IF]));
    if (flow_q[BAD_FLOW].size() != held || held != 6)
      fail("the flow of the broken interface was dequeued");
    csr_expect(R_BROKEN_IFACES, 32'd1, "BROKEN_IFACES");
    csr_access(1'b0, R_BROKEN_LAST, '0, value, err);
    if (err || value != BAD_IF) fail($sformatf("BROKEN_LAST reads %0d", value));
    $display("broken_lengths: interface %0d marked broken, %0d packets sent by the others", BAD_IF,
             line_cmds);
  endtask

  // Two-bit errors in the calendar word of one closed interface and in the state word of the
  // only flow of another, then both opened beside eight busy interfaces. Both must be marked
  // broken and send nothing, while the others are served to the end.
  task automatic test_broken();
    localparam int BAD_IF = 9;
    localparam int BAD_FLOW_IF = 10;
    localparam int BAD_FLOW = 20;
    localparam int OTHER_FLOW = 21;
    int held[$];
    int waited;
    bit busy;
    logic [31:0] value;
    logic err;
    deq_ready_pct = 90;
    line_ready_pct = 90;
    proc_ready_pct = 100;
    drop_pct = 0;
    rsp_extra = 0;
    keep_depth = 3;

    // Fill the two interfaces while they are closed
    set_iface(BAD_IF, 0, 0, 6);
    set_iface(BAD_FLOW_IF, 0, 0, 6);
    set_flow(BAD_FLOW, BAD_FLOW_IF, 2000);
    set_flow(OTHER_FLOW, BAD_IF, 2000);
    for (int k = 0; k < 4; k++) begin
      arrive_flow(BAD_FLOW, cyc);
      arrive_flow(OTHER_FLOW, cyc);
      for (int q = 0; q < 4; q++) arrive_be(BAD_IF * 4 + q, pick_len(64, 1500), cyc);
    end
    keep_eight_busy();

    // Break both words, then open the interfaces
    inject_two(RAM_IFACE_STATE, BAD_IF);
    inject_two(RAM_FLOW_STATE, BAD_FLOW);
    $display(
        "broken: two-bit errors in the calendar word of interface %0d and the state of flow %0d",
        BAD_IF, BAD_FLOW);
    set_iface(BAD_IF, 9216, 0, 6);
    set_iface(BAD_FLOW_IF, 9216, 0, 6);
    run_cycles(20000);
    $display("broken: %0d packets sent, %0d by interface %0d and %0d by interface %0d", line_cmds,
             if_count[BAD_IF], BAD_IF, if_count[BAD_FLOW_IF], BAD_FLOW_IF);

    // Let every other queue drain
    keep_backlog = 1'b0;
    for (int q = 0; q < 4; q++) held.push_back(be_q[BAD_IF*4+q].size());
    held.push_back(flow_q[BAD_FLOW].size());
    held.push_back(flow_q[OTHER_FLOW].size());
    waited = 0;
    do begin
      cycle_models();
      waited++;
      busy = rsp_sched.size() > 0 || evt_sched.size() > 0 || exp_line.size() > 0;
      for (int i = 0; i < 8; i++) begin
        for (int q = 0; q < 4; q++) if (be_q[i*4+q].size() > 0) busy = 1'b1;
        if (flow_q[100+i].size() > 0) busy = 1'b1;
      end
    end while (busy && waited < 100000);
    run_cycles(200);
    if (busy) fail("the interfaces without errors did not drain");
    if (if_count[BAD_IF] != 0 || if_count[BAD_FLOW_IF] != 0) begin
      fail($sformatf(
           "the broken interfaces sent %0d and %0d packets", if_count[BAD_IF], if_count[BAD_FLOW_IF]
           ));
    end
    for (int q = 0; q < 4; q++) begin
      if (be_q[BAD_IF*4+q].size() != held[q]) fail("a queue of the broken interface was dequeued");
    end
    if (flow_q[BAD_FLOW].size() != held[4] || flow_q[OTHER_FLOW].size() != held[5]) begin
      fail("a flow of a broken interface was dequeued");
    end
    csr_expect(R_BROKEN_IFACES, 32'd2, "BROKEN_IFACES");
    csr_access(1'b0, R_BROKEN_LAST, '0, value, err);
    if (err || (value != BAD_IF && value != BAD_FLOW_IF)) begin
      fail($sformatf("BROKEN_LAST reads %0d", value));
    end
    $display("broken: interfaces %0d and %0d marked broken, %0d packets sent by the others",
             BAD_IF, BAD_FLOW_IF, line_cmds);
  endtask

  // A flow alternating 9,216 and 64-byte packets among three others, every tag checked
  task automatic test_alternating();
    deq_ready_pct = 100;
    line_ready_pct = 100;
    proc_ready_pct = 100;
    drop_pct = 0;
    rsp_extra = 0;
    keep_depth = 3;
    chk_if = 3;
    len_max = MAX_PKT;
    bucket_width = 64'd1 << 8;
    set_iface(chk_if, 0, 0, 8);
    set_flow(10, chk_if, 1000);
    set_flow(11, chk_if, 1000);
    set_flow(12, chk_if, 3000);
    set_flow(13, chk_if, 500);
    flow_alt[10] = 1;
    for (int f = 10; f < 14; f++) begin
      flow_keep[f] = 1'b1;
      chk_flows.push_back(f);
      while (flow_q[f].size() < keep_depth) arrive_flow(f, cyc);
    end
    tag_check = 1'b1;
    keep_backlog = 1'b1;
    settle_events();
    set_iface(chk_if, 9216, 0, 8);
    for (int k = 0; k < 5; k++) begin
      run_cycles(10000);
      $display("alternating: %0d packets of the alternating flow, %0d tags checked", flow_pkts[10],
               tags_checked);
    end
    if (flow_pkts[10] < 100) fail("too few packets of the alternating flow");
    $display("alternating: smallest margin to exact SCFQ plus the bound %0d bytes", worst_margin);
  endtask

  // Three flows that drain on a 5 Gb/s interface, the slowest alternating 9,216 and 64-byte
  // packets from a 9,216-byte head, every tag and departure checked
  task automatic test_alternating_drain();
    localparam int FLOWS = 3;
    localparam int PAIRS = 5;
    int flows[FLOWS];
    longint weights[FLOWS];
    int counts[FLOWS];
    int waited;
    weights = '{5000, 1000, 4000};
    deq_ready_pct = 100;
    line_ready_pct = 100;
    proc_ready_pct = 100;
    drop_pct = 0;
    rsp_extra = 0;
    chk_if = $urandom_range(NUM_IF - 1, 0);
    len_max = MAX_PKT;
    bucket_width = 64'd1 << 10;
    set_iface(chk_if, 0, 0, 10);
    set_shaper(chk_if, 5.0e9, 16000);
    // Draw three different flows
    flows[0] = $urandom_range(NUM_FLOWS - 1, 0);
    flows[1] = (flows[0] + $urandom_range(NUM_FLOWS / 2 - 1, 1)) % NUM_FLOWS;
    flows[2] = (flows[1] + $urandom_range(NUM_FLOWS / 2 - 1, 1)) % NUM_FLOWS;
    for (int n = 0; n < FLOWS; n++) begin
      set_flow(flows[n], chk_if, weights[n]);
      chk_flows.push_back(flows[n]);
    end
    flow_alt[flows[0]] = 1;
    counts[0] = 2 * PAIRS;
    for (int n = 1; n < FLOWS; n++) begin
      counts[n] = int'(longint'(PAIRS * (MAX_PKT + 64)) * weights[0] / weights[n] / 700 + 4);
    end
    $display(
        "alternating_drain: interface %0d, flow %0d alternating, flows %0d and %0d, %0d, %0d and %0d packets",
        chk_if, flows[0], flows[1], flows[2], counts[0], counts[1], counts[2]);
    for (int n = 0; n < FLOWS; n++) begin
      for (int k = 0; k < counts[n]; k++) arrive_flow(flows[n], cyc);
    end
    tag_check = 1'b1;
    settle_events();
    set_iface(chk_if, 9216, 0, 10);
    waited = 0;
    while (queued() > 0 && waited < 400000) begin
      run_cycles(1000);
      waited += 1000;
      if (waited % 20000 == 0) begin
        $display("alternating_drain: %0d cycles, %0d tags checked, %0d packets queued", waited,
                 tags_checked, queued());
      end
    end
    drain(20000);
    if (tags_checked != longint'(counts[0] + counts[1] + counts[2])) begin
      fail($sformatf(
           "%0d tags checked of %0d packets", tags_checked, counts[0] + counts[1] + counts[2]));
    end
    $display(
        "alternating_drain: %0d tags checked, smallest margin to exact SCFQ plus the bound %0d bytes",
        tags_checked, worst_margin);
  endtask

  // A flow becomes backlogged while the aggregate is sent again without a pop, beside a reserved
  // flow in the next bucket
  task automatic test_catchup();
    localparam int SHIFT = 20;
    int waited;
    deq_ready_pct = 100;
    line_ready_pct = 100;
    proc_ready_pct = 100;
    drop_pct = 0;
    rsp_extra = 0;
    keep_depth = 3;
    cu_if = 9;
    cu_old = 20;
    cu_len = 1000;
    cu_width = 64'd1 << SHIFT;
    cu_be_invw = 8;
    cu_old_invw = 1100;
    cu_new_invw = 1;
    set_iface(cu_if, 0, 0, SHIFT);
    tbl_write(TBL_FLOW, NUM_FLOWS + cu_if, 64'(cu_be_invw));
    set_flow(cu_old, cu_if, cu_old_invw);
    for (int f = cu_old + 1; f <= cu_old + CU_NEW; f++) set_flow(f, cu_if, cu_new_invw);
    for (int f = cu_old; f <= cu_old + CU_NEW; f++) begin
      flow_len_lo[f] = int'(cu_len);
      flow_len_hi[f] = int'(cu_len);
      flow_keep[f]   = 1'b1;
    end
    while (flow_q[cu_old].size() < keep_depth) arrive_flow(cu_old, cyc);
    backlog_len[cu_if] = int'(cu_len);
    keep_backlog = 1'b1;
    refill(cyc);
    settle_events();
    cu_on = 1'b1;
    set_iface(cu_if, 36864, 0, SHIFT);

    // Start the new flows while the aggregate has several packets sent and not yet charged
    waited = 0;
    while (!(cu_be_bytes >= 30 * cu_len && dut.u_beq.be_debt[cu_if] >= 3000 &&
             dut.u_beq.be_debt[cu_if] <= 4000) && waited < 20000) begin
      cycle_models();
      waited++;
    end
    if (cu_be_bytes >= 80 * cu_len || waited >= 20000) begin
      fail("the aggregate was not sent again without a pop with its debt between 3,000 and 4,000");
    end
    $display("catchup: new flows arrive after %0d bytes of the aggregate, %0d not yet charged",
             cu_be_bytes, dut.u_beq.be_debt[cu_if]);
    for (int f = cu_old + 1; f <= cu_old + CU_NEW; f++) begin
      while (flow_q[f].size() < keep_depth) arrive_flow(f, cyc);
    end

    // Run until the reserved flow in the next bucket has sent twice
    waited = 0;
    while (cu_deqs[0] < 2 && waited < 200000) begin
      cycle_models();
      waited++;
      if (waited % 5000 == 0) begin
        $display(
            "catchup: %0d cycles, %0d bytes on the interface, %0d packets of the reserved flow",
            waited, cu_hw_bytes, cu_deqs[0]);
      end
    end
    for (int n = 0; n < CU_NEW; n++) begin
      if (!cu_started[n]) fail($sformatf("the event of flow %0d was never taken", cu_old + 1 + n));
      if (cu_deqs[n+1] < 100) fail($sformatf("flow %0d sent too little to judge", cu_old + 1 + n));
    end
    if (cu_deqs[0] < 2) fail("the reserved flow did not send twice");
    $display(
        "catchup: exact SCFQ starts the first new flow at V = %0d, largest shortfall of the tags %0d",
        cu_vstart[0], cu_worst_lag);
    $display("catchup: smallest margin to exact SCFQ plus the bound %0d bytes", cu_margin);
    cu_on = 1'b0;
    drain(200000);
  endtask

  // Four shaped interfaces on a congested line, their quanta taken from the rates over a round of
  // 2^11 cycles, each below the burst limit so that a full bucket never cuts a turn short
  task automatic test_round();
    localparam int SHIFT = 11;
    localparam int SHAPED = 4;
    real bps[SHAPED];
    longint rate;
    longint total;
    real share;
    real want;
    bps = '{2.5e9, 5.0e9, 7.5e9, 10.0e9};
    deq_ready_pct = 100;
    line_ready_pct = 1;
    proc_ready_pct = 100;
    drop_pct = 0;
    rsp_extra = 0;
    keep_depth = 4;
    csr_write(R_LINE_ROUND, 32'(SHIFT));
    csr_expect(R_LINE_ROUND, 32'(SHIFT), "LINE_ROUND");
    for (int i = 0; i < SHAPED; i++) begin
      set_shaper(i, bps[i], 65535);
      rate = longint'(bps[i] / 8.0 / 80.0e6 * RATE_ONE);
      quanta[i] = int'((rate << SHIFT) >> 28);
      backlog_len[i] = 1500;
      $display("round: interface %0d at %.1f Gb/s takes a quantum of %0d bytes", i, bps[i] / 1.0e9,
               quanta[i]);
    end
    keep_backlog = 1'b1;
    refill(cyc);

    // Let the buckets fill up to their burst limit, then count turns from the start of the next,
    // which can begin with an overdraft carried from the turn before
    run_cycles(100000);
    begin
      int was;
      was = last_if;
      while (last_if == was) cycle_models();
    end
    for (int i = 0; i < SHAPED; i++) begin
      served[i] = (i == last_if) ? turn_bytes : 0;
      turns[i]  = 0;
    end
    turn_carry_in = 1'b1;
    check_turns   = 1'b1;
    for (int k = 0; k < 6; k++) begin
      run_cycles(25000);
      $display("round: %0d cycles, interface 0 had %0d turns and interface 3 %0d", cyc, turns[0],
               turns[3]);
    end
    check_turns = 1'b0;
    total = 0;
    for (int i = 0; i < SHAPED; i++) total += served[i];
    for (int i = 0; i < SHAPED; i++) begin
      share = real'(served[i]) / real'(total);
      want  = bps[i] / 25.0e9;
      $display("round: interface %0d sent %0d bytes in %0d turns, share %.4f against %.4f", i,
               served[i], turns[i], share, want);
      if (turns[i] < 5) fail($sformatf("interface %0d had only %0d turns", i, turns[i]));
    end
    drain(400000);
  endtask

  // Four best-effort queues of 64, 300, 1,000 and 1,500-byte packets on one interface
  task automatic test_drr();
    localparam int LENGTH = 40000;
    int sizes[4];
    sizes = '{64, 300, 1000, 1500};
    deq_ready_pct = 100;
    line_ready_pct = 100;
    proc_ready_pct = 100;
    drop_pct = 0;
    rsp_extra = 0;
    keep_depth = 4;
    drr_if = 4;
    drr_quantum = 3000;
    tbl_write(TBL_IFACE, drr_if, 64'(9216) | (64'(drr_quantum) << 32));
    tbl_expect(TBL_IFACE, drr_if, 64'(9216) | (64'(drr_quantum) << 32), "interface 4");
    for (int n = 0; n < 4; n++) queue_len[drr_if*4+n] = sizes[n];
    backlog_len[drr_if] = 64;
    drr_bytes = '{default: 0};
    drr_ref_bytes = '{default: 0};
    drr_ref_deficit = '{default: 0};
    drr_ref_queue = 0;
    drr_total = 0;
    drr_ref_total = 0;
    drr_worst_share = 0;
    drr_worst_model = 0;
    drr_checked = 0;
    drr_on = 1'b1;
    keep_backlog = 1'b1;
    refill(cyc);
    for (int k = 0; k < 4; k++) begin
      run_cycles(LENGTH / 4);
      $display("drr: %0d cycles, queues sent %0d, %0d, %0d and %0d bytes", cyc, drr_bytes[0],
               drr_bytes[1], drr_bytes[2], drr_bytes[3]);
    end
    drr_on = 1'b0;
    $display("drr: %0d departures checked, largest distance from the fair share %0d bytes",
             drr_checked, drr_worst_share);
    $display("drr: largest distance from the reference DRR %0d bytes, allowed %0d",
             drr_worst_model, drr_quantum + 1500);
    if (drr_checked < 1000) fail("too few departures to judge");
    drain(20000);
  endtask

  // Processor window held, reopened by credit events and by the register, excess counted
  task automatic test_window();
    localparam int Q = 5;
    localparam int FREE_Q = 9;
    logic [31:0] rdata;
    logic err;
    deq_ready_pct = 100;
    line_ready_pct = 100;
    proc_ready_pct = 100;
    drop_pct = 0;
    rsp_extra = 0;
    csr_write(R_PROC_WINDOW + 12'(4 * Q), 32'd3);
    csr_expect(R_PROC_WINDOW + 12'(4 * Q), 32'd3, "PROC_WINDOW5");
    for (int n = 0; n < 20; n++) arrive_proc(Q, 64 + n, cyc);
    for (int n = 0; n < 10; n++) arrive_proc(FREE_Q, 100, cyc);
    run_cycles(300);
    $display("window: %0d processor packets with the window at 3", proc_cmds);
    if (proc_cmds != 13) fail($sformatf("%0d processor packets, expected 3 plus 10", proc_cmds));
    csr_expect(R_PROC_OUTSTANDING + 12'(4 * Q), 32'd3, "PROC_OUTSTANDING5");
    credit_script.push_back('{queue: Q, count: 2});
    run_cycles(300);
    if (proc_cmds != 15) fail($sformatf("%0d processor packets after two credits", proc_cmds));
    csr_write(R_PROC_CREDIT, (32'(Q) << 8) | 32'd1);
    run_cycles(300);
    if (proc_cmds != 16)
      fail($sformatf("%0d processor packets after a register credit", proc_cmds));
    if (stat_excess_credits != 0)
      fail($sformatf("%0d excess credits reported before any excess", stat_excess_credits));
    credit_script.push_back('{queue: Q, count: 10});
    run_cycles(300);
    if (proc_cmds != 19) fail($sformatf("%0d processor packets after ten credits", proc_cmds));
    if (stat_excess_credits != 7)
      fail($sformatf("%0d excess credits reported, expected 7", stat_excess_credits));
    csr_access(1'b0, R_EXCESS_CREDITS, '0, rdata, err);
    if (!err) fail("the retired EXCESS_CREDITS offset answered without an error");
    csr_expect(R_PROC_OUTSTANDING + 12'(4 * Q), 32'd3, "PROC_OUTSTANDING5 after excess");
    $display("window: %0d processor packets, 7 excess credits counted", proc_cmds);
    csr_write(R_PROC_WINDOW + 12'(4 * Q), 32'd0);
    drain(20000);
    if (proc_cmds != 30)
      fail($sformatf("%0d processor packets at the end, expected 30", proc_cmds));
    counters_match();
  endtask

  // Every interface, flow and best-effort queue backlogged with 64-byte packets, with the
  // aggregates weighted like the flows when asked
  task automatic test_decision(bit weighted);
    localparam int LENGTH = 20000;
    localparam int SHIFT = 10;
    longint first_cyc;
    longint first_cmds;
    longint first_flows;
    real per;
    deq_ready_pct = 100;
    line_ready_pct = 100;
    proc_ready_pct = 100;
    drop_pct = 0;
    rsp_extra = 0;
    keep_depth = 2;
    if (weighted) begin
      for (int i = 0; i < NUM_IF; i++) begin
        set_iface(i, QUANTUM_RESET, 0, SHIFT);
        tbl_write(TBL_FLOW, NUM_FLOWS + i, 64'($urandom_range(10000, 100)));
      end
    end
    for (int f = 0; f < NUM_FLOWS; f++) begin
      set_flow(f, f % NUM_IF, $urandom_range(10000, 100));
      flow_len_lo[f] = 64;
      flow_len_hi[f] = 64;
      flow_keep[f]   = 1'b1;
      while (flow_q[f].size() < keep_depth) arrive_flow(f, cyc);
      if (f % 1024 == 1023) $display("decision: %0d flows set up", f + 1);
    end
    for (int i = 0; i < NUM_IF; i++) backlog_len[i] = 64;
    keep_backlog = 1'b1;
    refill(cyc);
    settle_events();
    first_cyc   = cyc;
    first_cmds  = line_cmds;
    first_flows = flow_cmds;
    for (int k = 0; k < 4; k++) begin
      run_cycles(LENGTH / 4);
      $display("decision: %0d cycles, %0d packets, %0d of reserved flows", cyc - first_cyc,
               line_cmds - first_cmds, flow_cmds - first_flows);
    end
    per = real'(cyc - first_cyc) / real'(line_cmds - first_cmds);
    if (weighted) begin
      $display(
          "decision: every queue in use, 64-byte packets, aggregates weighted, %.2f cycles per decision",
          per);
    end else begin
      $display("decision: every queue in use, 64-byte packets, %.2f cycles per decision", per);
    end
    if (per > 4.1) fail($sformatf("%.2f cycles per decision, more than 4.1", per));
    if (weighted && flow_cmds - first_flows < (line_cmds - first_cmds) / 4) begin
      fail("reserved flows took less than a quarter of the decisions");
    end
  endtask


  // Cycles per line decision over a window, from the line commands
  function automatic real per_decision(longint cycles, longint cmds);
    return (cmds == 0) ? 1.0e9 : real'(cycles) / real'(cmds);
  endfunction

  // One interface at the line rate: 64 reserved flows spread 1,000:1 and the weighted aggregate,
  // all 64-byte packets
  task automatic test_decision_one_if();
    localparam int FLOWS = 64;
    localparam int IFACE = 9;
    localparam int LENGTH = 20000;
    longint first_cyc;
    longint first_cmds;
    longint first_flows;
    real per;
    deq_ready_pct = 100;
    line_ready_pct = 100;
    proc_ready_pct = 100;
    drop_pct = 0;
    rsp_extra = 0;
    keep_depth = 4;
    set_iface(IFACE, QUANTUM_RESET, 0, 8);
    tbl_write(TBL_FLOW, NUM_FLOWS + IFACE, 64'd3000);
    for (int f = 0; f < FLOWS; f++) begin
      set_flow(f, IFACE, longint'(100.0 * (1000.0 ** (real'(f) / 63.0)) + 0.5));
      flow_len_lo[f] = 64;
      flow_len_hi[f] = 64;
      flow_keep[f]   = 1'b1;
      while (flow_q[f].size() < keep_depth) arrive_flow(f, cyc);
    end
    backlog_len[IFACE] = 64;
    keep_backlog = 1'b1;
    refill(cyc);
    settle_events();
    first_cyc   = cyc;
    first_cmds  = line_cmds;
    first_flows = flow_cmds;
    for (int k = 0; k < 4; k++) begin
      run_cycles(LENGTH / 4);
      $display("decision_one_if: %0d cycles, %0d packets, %0d of reserved flows", cyc - first_cyc,
               line_cmds - first_cmds, flow_cmds - first_flows);
    end
    per = per_decision(cyc - first_cyc, line_cmds - first_cmds);
    $display("decision_one_if: one interface, 64 flows and the aggregate, %.2f cycles per decision",
             per);
    if (per > 4.1) fail($sformatf("%.2f cycles per decision, more than 4.1", per));
    if (flow_cmds - first_flows < (line_cmds - first_cmds) / 4) begin
      fail("reserved flows took less than a quarter of the decisions");
    end
  endtask

  // 63 equal light flows, each reinserted 31 spans ahead, beside one idle heavy flow
  task automatic test_light63();
    localparam int IFACE = 4;
    localparam int SHIFT = 10;
    localparam int LENGTH = 20000;
    longint first_cyc;
    longint first_cmds;
    real per;
    deq_ready_pct = 100;
    line_ready_pct = 100;
    proc_ready_pct = 100;
    drop_pct = 0;
    rsp_extra = 0;
    keep_depth = 4;
    chk_if = IFACE;
    len_max = 64;
    bucket_width = 64'd1 << SHIFT;
    set_iface(IFACE, 0, 0, SHIFT);
    for (int f = 0; f < 63; f++) begin
      set_flow(f, IFACE, 31 * 64 * (1 << SHIFT) / 64);
      flow_len_lo[f] = 64;
      flow_len_hi[f] = 64;
      flow_keep[f]   = 1'b1;
      chk_flows.push_back(f);
      while (flow_q[f].size() < keep_depth) arrive_flow(f, cyc);
    end
    set_flow(63, IFACE, 100);
    tag_check = 1'b1;
    keep_backlog = 1'b1;
    settle_events();
    set_iface(IFACE, QUANTUM_RESET, 0, SHIFT);
    run_cycles(2000);
    first_cyc  = cyc;
    first_cmds = line_cmds;
    for (int k = 0; k < 4; k++) begin
      run_cycles(LENGTH / 4);
      $display("light63: %0d cycles, %0d packets, %0d tags checked", cyc - first_cyc,
               line_cmds - first_cmds, tags_checked);
    end
    per = per_decision(cyc - first_cyc, line_cmds - first_cmds);
    $display("light63: 63 equal light flows and an idle heavy flow, %.2f cycles per decision", per);
    if (per > 4.1) fail($sformatf("%.2f cycles per decision, more than 4.1", per));
    $display("light63: smallest margin to exact SCFQ plus the bound %0d bytes", worst_margin);
  endtask

  // 10 Gb/s of 64-byte best-effort packets in one queue of one interface
  task automatic test_be_one_queue();
    localparam int QUEUE = 8;
    localparam int LENGTH = 20000;
    longint first_cyc;
    longint first_cmds;
    real per;
    deq_ready_pct = 100;
    line_ready_pct = 100;
    proc_ready_pct = 100;
    drop_pct = 0;
    rsp_extra = 0;
    while (be_q[QUEUE].size() < 8) arrive_be(QUEUE, 64, cyc);
    run_cycles(200);
    first_cyc  = cyc;
    first_cmds = line_cmds;
    for (int n = 0; n < LENGTH; n++) begin
      cycle_models();
      while (be_q[QUEUE].size() < 8) arrive_be(QUEUE, 64, cyc);
    end
    per = per_decision(cyc - first_cyc, line_cmds - first_cmds);
    $display("be_one_queue: one best-effort queue of 64-byte packets, %.2f cycles per decision",
             per);
    if (per > 4.1) fail($sformatf("%.2f cycles per decision, more than 4.1", per));
    drain(20000);
  endtask

  // 64-byte best-effort packets at the line rate, each for a random queue of a random interface,
  // so that most interfaces hold one packet at a time
  task automatic test_spread();
    localparam int PACKETS = 3000;
    localparam real ARRIVAL_CYCLES = 4.16;
    localparam real CARRIED_MIN = 0.98;
    longint first_cyc;
    longint last_cyc;
    longint first_cmds;
    longint first_bytes;
    int sent;
    int deepest;
    real offered;
    real carried;
    real per;
    deq_ready_pct = 100;
    line_ready_pct = 100;
    proc_ready_pct = 100;
    drop_pct = 0;
    rsp_extra = 0;
    run_cycles(200);
    first_cyc = cyc;
    first_cmds = line_cmds;
    first_bytes = 0;
    for (int i = 0; i < NUM_IF; i++) first_bytes += served[i];
    sent = 0;
    deepest = 0;

    // Offer one packet per 4.16 cycles
    while (sent < PACKETS) begin
      while (sent < PACKETS && real'(sent) * ARRIVAL_CYCLES <= real'(cyc - first_cyc)) begin
        arrive_be($urandom_range(NUM_BEQ - 1, 0), 64, cyc);
        sent++;
      end
      cycle_models();
      for (int q = 0; q < NUM_BEQ; q++) if (be_q[q].size() > deepest) deepest = be_q[q].size();
      if (sent % 1000 == 0 && real'(sent) * ARRIVAL_CYCLES <= real'(cyc - first_cyc)) begin
        $display("spread: %0d packets offered, %0d sent, at cycle %0d", sent,
                 line_cmds - first_cmds, cyc - first_cyc);
      end
    end

    // Wait for the last departure
    while (line_cmds - first_cmds < PACKETS && cyc - first_cyc < 40 * PACKETS) cycle_models();
    last_cyc = cyc;
    if (line_cmds - first_cmds != PACKETS) begin
      fail($sformatf("%0d of %0d packets sent", line_cmds - first_cmds, PACKETS));
    end
    offered = 64.0 / ARRIVAL_CYCLES;
    carried = 0.0;
    for (int i = 0; i < NUM_IF; i++) carried += real'(served[i]);
    carried = (carried - real'(first_bytes)) / real'(last_cyc - first_cyc);
    per = per_decision(last_cyc - first_cyc, line_cmds - first_cmds);
    $display("spread: %0d packets over %0d cycles, last arrival at cycle %0d, deepest queue %0d",
             line_cmds - first_cmds, last_cyc - first_cyc, int'(real'(PACKETS - 1) * ARRIVAL_CYCLES),
             deepest);
    $display("spread: %.3f decisions per cycle (%.2f cycles per decision), %.2f line bytes per cycle of %.2f offered, %.3f of the offer",
             1.0 / per, per, carried, offered, carried / offered);
    if (carried < CARRIED_MIN * offered) begin
      fail($sformatf("line output %.2f bytes per cycle, below %.2f of the %.2f offered", carried,
                     CARRIED_MIN, offered));
    end
    drain(20000);
    counters_match();
  endtask

  // A lone flow of 64-byte packets, which the scheduler pops again before its earlier dequeue
  // has answered
  task automatic test_popped_again();
    localparam int FLOW = 21;
    localparam int IFACE = 6;
    deq_ready_pct = 100;
    line_ready_pct = 100;
    proc_ready_pct = 100;
    drop_pct = 0;
    rsp_extra = 0;
    keep_depth = 4;
    chk_if = IFACE;
    len_max = 64;
    bucket_width = 64'd1 << 4;
    set_iface(IFACE, 0, 0, 4);
    set_flow(FLOW, IFACE, 1000);
    flow_len_lo[FLOW] = 64;
    flow_len_hi[FLOW] = 64;
    flow_keep[FLOW]   = 1'b1;
    chk_flows.push_back(FLOW);
    while (flow_q[FLOW].size() < keep_depth) arrive_flow(FLOW, cyc);
    tag_check = 1'b1;
    keep_backlog = 1'b1;
    settle_events();
    set_iface(IFACE, QUANTUM_RESET, 0, 4);
    run_cycles(5000);
    $display(
        "popped_again: %0d packets, %0d tags checked, at most %0d dequeues of the flow in flight",
        flow_pkts[FLOW], tags_checked, max_flow_out);
    if (flow_pkts[FLOW] < 500) fail("too few packets of the flow");
    if (max_flow_out < 2) fail("the flow was never popped again before its dequeue answered");
    drain(20000);
  endtask

  // A lone flow whose queue empties with two dequeues in flight and then gets two packets, every
  // tag checked. The flow is alone on its interface, so that its tags stay those of a backlogged
  // flow.
  task automatic test_drain_in_flight();
    localparam int FLOW = 30;
    localparam int IFACE = 11;
    deq_ready_pct = 100;
    line_ready_pct = 100;
    proc_ready_pct = 100;
    drop_pct = 0;
    rsp_extra = 0;
    chk_if = IFACE;
    len_max = MAX_PKT;
    bucket_width = 64'd1 << 6;
    set_iface(IFACE, 0, 0, 6);
    set_flow(FLOW, IFACE, 700);
    flow_len_lo[FLOW] = 64;
    flow_len_hi[FLOW] = 1500;
    chk_flows.push_back(FLOW);
    arrive_flow(FLOW, cyc);
    arrive_flow(FLOW, cyc);
    refill_pair_flow = FLOW;
    tag_check = 1'b1;
    settle_events();
    set_iface(IFACE, QUANTUM_RESET, 0, 6);
    run_cycles(20000);
    $display(
        "drain_in_flight: %0d packets, %0d tags checked, %0d refills with two dequeues in flight",
        flow_pkts[FLOW], tags_checked, pair_refills);
    if (flow_pkts[FLOW] < 200) fail("too few packets of the flow");
    if (pair_refills < 20) fail("the queue seldom emptied with two dequeues in flight");
    refill_pair_flow = -1;
    drain(20000);
  endtask

  // Three reserved flows and the aggregate whose tags stay in one bucket, so that every pop takes
  // the bucket that the last reinsert went back into
  task automatic test_same_bucket();
    localparam int IFACE = 14;
    localparam int SHIFT = 22;
    localparam int LENGTH = 20000;
    longint first_cyc;
    longint first_cmds;
    longint first_flows;
    real per;
    deq_ready_pct = 100;
    line_ready_pct = 100;
    proc_ready_pct = 100;
    drop_pct = 0;
    rsp_extra = 0;
    keep_depth = 4;
    len_max = 64;
    bucket_width = 64'd1 << SHIFT;
    set_iface(IFACE, 0, 0, SHIFT);
    tbl_write(TBL_FLOW, NUM_FLOWS + IFACE, 64'd100);
    for (int f = 50; f < 53; f++) begin
      set_flow(f, IFACE, 100 + 50 * (f - 50));
      flow_len_lo[f] = 64;
      flow_len_hi[f] = 64;
      flow_keep[f]   = 1'b1;
      while (flow_q[f].size() < keep_depth) arrive_flow(f, cyc);
    end
    backlog_len[IFACE] = 64;
    tag_check = 1'b1;
    keep_backlog = 1'b1;
    refill(cyc);
    settle_events();
    set_iface(IFACE, QUANTUM_RESET, 0, SHIFT);
    first_cyc   = cyc;
    first_cmds  = line_cmds;
    first_flows = flow_cmds;
    for (int k = 0; k < 4; k++) begin
      run_cycles(LENGTH / 4);
      $display("same_bucket: %0d cycles, %0d packets, %0d of reserved flows, %0d tags checked",
               cyc - first_cyc, line_cmds - first_cmds, flow_cmds - first_flows, tags_checked);
    end
    per = per_decision(cyc - first_cyc, line_cmds - first_cmds);
    $display("same_bucket: three flows and the aggregate in one bucket, %.2f cycles per decision",
             per);
    if (flow_cmds - first_flows < (line_cmds - first_cmds) / 4) begin
      fail("reserved flows took less than a quarter of the decisions");
    end
    if (line_cmds - first_cmds < LENGTH / 20) fail("too few packets");
    drain(20000);
  endtask

  // Reserved flows whose tags move from one to almost 2,000 spans a packet, within 2^17 buckets,
  // so that spans are opened and their clients moved down between back-to-back pops, every tag
  // and departure checked
  task automatic test_span_moves();
    localparam int IFACE = 15;
    localparam int SHIFT = 4;
    localparam int FLOWS = 24;
    localparam int LENGTH = 20000;
    longint first_cyc;
    longint first_cmds;
    real per;
    deq_ready_pct = 100;
    line_ready_pct = 100;
    proc_ready_pct = 100;
    drop_pct = 0;
    rsp_extra = 0;
    keep_depth = 4;
    chk_if = IFACE;
    len_max = 64;
    bucket_width = 64'd1 << SHIFT;
    set_iface(IFACE, 0, 0, SHIFT);
    for (int f = 60; f < 60 + FLOWS; f++) begin
      set_flow(f, IFACE, 20 + 60 * (f - 60) * (f - 60));
      flow_len_lo[f] = 64;
      flow_len_hi[f] = 64;
      flow_keep[f]   = 1'b1;
      chk_flows.push_back(f);
      while (flow_q[f].size() < keep_depth) arrive_flow(f, cyc);
    end
    tag_check = 1'b1;
    keep_backlog = 1'b1;
    settle_events();
    set_iface(IFACE, QUANTUM_RESET, 0, SHIFT);
    first_cyc  = cyc;
    first_cmds = line_cmds;
    for (int k = 0; k < 4; k++) begin
      run_cycles(LENGTH / 4);
      $display("span_moves: %0d cycles, %0d packets, %0d tags and %0d departures checked",
               cyc - first_cyc, line_cmds - first_cmds, tags_checked, departures_checked);
    end
    per = per_decision(cyc - first_cyc, line_cmds - first_cmds);
    $display("span_moves: %0d flows moving 1 to 1,985 spans a packet, %.2f cycles per decision",
             FLOWS, per);
    $display("span_moves: smallest margin to exact SCFQ plus the bound %0d bytes", worst_margin);
    if (line_cmds - first_cmds < LENGTH / 20) fail("too few packets");
    drain(20000);
  endtask

  // Tags that wrap past 2^40 many times, every tag and departure checked
  task automatic test_tag_wrap();
    localparam int IFACE = 13;
    localparam int SHIFT = 22;
    longint wraps;
    deq_ready_pct = 100;
    line_ready_pct = 100;
    proc_ready_pct = 100;
    drop_pct = 0;
    rsp_extra = 0;
    keep_depth = 3;
    chk_if = IFACE;
    len_max = MAX_PKT;
    bucket_width = 64'd1 << SHIFT;
    set_iface(IFACE, 0, 0, SHIFT);
    set_flow(40, IFACE, 16000000);
    set_flow(41, IFACE, 12000000);
    set_flow(42, IFACE, 7000000);
    set_flow(43, IFACE, 3000000);
    for (int f = 40; f < 44; f++) begin
      flow_len_lo[f] = 64;
      flow_len_hi[f] = MAX_PKT;
      flow_keep[f]   = 1'b1;
      chk_flows.push_back(f);
      while (flow_q[f].size() < keep_depth) arrive_flow(f, cyc);
    end
    tag_check = 1'b1;
    keep_backlog = 1'b1;
    settle_events();
    set_iface(IFACE, QUANTUM_RESET, 0, SHIFT);
    run_cycles(30000);
    wraps = 0;
    for (int f = 40; f < 44; f++) begin
      if (flow_deq_seq[f] > 0) wraps += exact_tag(f, flow_deq_seq[f] - 1) >> FTAG_BITS;
    end
    $display("tag_wrap: %0d tags checked, the flows' tags wrapped %0d times in all", tags_checked,
             wraps);
    if (wraps < 20) fail("the tags wrapped too few times");
    $display("tag_wrap: smallest margin to exact SCFQ plus the bound %0d bytes", worst_margin);
    drain(200000);
  endtask

  initial begin
    ram_ctl = '0;
    csr_req = '0;
    evt = '0;
    evt_valid = 1'b0;
    rsp = '0;
    rsp_valid = 1'b0;
    deq_ready = 1'b0;
    line_cmd_ready = 1'b0;
    proc_cmd_ready = 1'b0;
    proc_credit_valid = 1'b0;
    proc_credit_queue = '0;
    proc_credit_count = '0;
    cyc = 0;
    next_id = 1;
    failures = 0;
    arrivals_on = 1'b0;
    keep_backlog = 1'b0;
    check_turns = 1'b0;
    turn_carry_in = 1'b0;
    log_fd = 0;
    tbl_req_valid = 1'b0;
    tbl_req = '0;
    tbl_barrier_req = 1'b0;
    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_linesched: test %s, seed %0d", test, seed);
    start(5);
    case (test)
      "random": test_random();
      "flush": test_flush();
      "share": test_share();
      "mixed": test_mixed();
      "rate": test_rate();
      "reset": test_reset();
      "reserved": test_reserved(1'b0);
      "reserved_busy": test_reserved(1'b1);
      "shaper": test_shaper();
      "alternating": test_alternating();
      "alternating_drain": test_alternating_drain();
      "shaper_mixed": test_shaper_mixed();
      "shaper_exact": test_shaper_exact();
      "decision_one_if": test_decision_one_if();
      "light63": test_light63();
      "be_one_queue": test_be_one_queue();
      "spread": test_spread();
      "popped_again": test_popped_again();
      "drain_in_flight": test_drain_in_flight();
      "tag_wrap": test_tag_wrap();
      "same_bucket": test_same_bucket();
      "span_moves": test_span_moves();
      "broken": test_broken();
      "broken_lengths": test_broken_lengths();
      "window": test_window();
      "decision": test_decision(1'b0);
      "decision_weighted": test_decision(1'b1);
      "catchup": test_catchup();
      "drr": test_drr();
      "round": test_round();
      default: fail($sformatf("unknown test %s", test));
    endcase
    $display("stand-in: %0d joins, %0d lengths ahead, a flow's dequeue held in %0d cycles",
             joins_sent, aheads_sent, deq_held_cycles);
    if (failures == 0) begin
      $display("PASS linesched_%s", test);
      $finish;
    end else begin
      $display("FAIL linesched_%s: %s (%0d errors)", test, first_failure, failures);
      $fatal(1, "linesched_%s failed", test);
    end
  end

  initial begin
    #400ms;
    $display("FAIL linesched_%s: time-out", test);
    $fatal(1, "time-out");
  end

endmodule
