// Line scheduler testbench

`timescale 1ns / 1ps

module tb_linesched;
  import mzp_pkg::*;

  localparam mzp_cfg_t CFG = MZP_CFG_DEFAULT;
  localparam int NUM_IF = CFG.num_if;
  localparam int NUM_BEQ = NUM_IF * 4;
  localparam int NUM_PQ = CFG.num_proc_queues;
  localparam int MAX_PKT = 9216;
  localparam int SPEC_DEPTH = 3;

  // Over whole rounds an interface is off its share by at most two overdrafts
  localparam longint SHARE_SLACK = 2 * SPEC_DEPTH * MAX_PKT;
  localparam int QUANTUM_RESET = 9216;
  localparam logic [15:0] BLK = 16'h9000;

  // The queue manager answers a dequeue five cycles after accepting it
  localparam int QM_RSP_CYCLES = 5;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic run = 1'b0;
  logic run_next = 1'b0;
  mzp_ram_ctl_t ram_ctl;
  mzp_ram_err_t [0:0] ram_err;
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

  always #5 clk = ~clk;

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
      .proc_credit_count(proc_credit_count)
  );

  // Queue manager model
  typedef struct {
    int unsigned id;
    int unsigned len;
  } pkt_t;
  typedef struct {
    longint t;
    mzp_deq_rsp_t rsp;
  } timed_rsp_t;
  typedef struct {
    longint t;
    mzp_qevent_t e;
  } timed_evt_t;

  pkt_t be_q[NUM_BEQ][$];
  pkt_t proc_q[NUM_PQ][$];
  timed_rsp_t rsp_sched[$];
  timed_evt_t evt_sched[$];
  int unsigned exp_line[$];
  int unsigned exp_proc[$];
  longint cyc;
  longint last_rsp_t;
  int unsigned next_id;
  int failures;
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

  // Results
  longint line_cmds;
  longint proc_cmds;
  longint line_bytes_model;
  int unsigned credits_sent;
  int unsigned credit_events_sent;
  longint served[NUM_IF];
  int turns[NUM_IF];
  int last_if;
  int quanta[NUM_IF];
  bit check_turns;
  longint max_turn_dev;
  longint turn_bytes;

  function automatic void fail(string msg);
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

  // Carry out one dequeue slot and schedule its response
  function automatic void dequeue(mzp_qid_t qid, longint slot);
    timed_rsp_t tr;
    pkt_t p;
    bit found;
    tr.rsp = '0;
    tr.rsp.qid = qid;
    found = 1'b0;
    if (qid.kind == QK_BE && int'(qid.index) < NUM_BEQ && be_q[qid.index].size() > 0) begin
      p = be_q[qid.index].pop_front();
      found = 1'b1;
      tr.rsp.next_valid = be_q[qid.index].size() > 0;
      if (tr.rsp.next_valid) tr.rsp.next_len = LEN_W'(be_q[qid.index][0].len);
      exp_line.push_back(p.id);
      line_bytes_model += p.len;
    end else if (qid.kind == QK_PROC && int'(qid.index) < NUM_PQ &&
                 proc_q[qid.index].size() > 0) begin
      p = proc_q[qid.index].pop_front();
      found = 1'b1;
      tr.rsp.next_valid = proc_q[qid.index].size() > 0;
      if (tr.rsp.next_valid) tr.rsp.next_len = LEN_W'(proc_q[qid.index][0].len);
      exp_proc.push_back(p.id);
    end else if (qid.kind != QK_BE && qid.kind != QK_PROC) begin
      fail($sformatf("dequeue of queue kind %0d", qid.kind));
    end
    if (found) begin
      tr.rsp.desc.len = LEN_W'(p.len);
      tr.rsp.desc.head = CHUNK_W'(p.id);
      tr.rsp.desc.flow_id = FLOW_W'(p.id >> CHUNK_W);
      tr.rsp.desc.out_if = (qid.kind == QK_BE) ? IF_W'(qid.index >> 2) : '0;
    end else begin
      tr.rsp.err = 1'b1;
    end
    tr.t = slot + QM_RSP_CYCLES + $urandom_range(rsp_extra, 0);
    if (tr.t <= last_rsp_t) tr.t = last_rsp_t + 1;
    last_rsp_t = tr.t;
    rsp_sched.push_back(tr);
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

  // Check a line command against the dequeue order and the round bounds
  function automatic void take_line_cmd(mzp_seg_cmd_t c);
    int unsigned want;
    int i;
    if (exp_line.size() == 0) begin
      fail("line command with no packet dequeued");
      return;
    end
    want = exp_line.pop_front();
    if (cmd_id(c) != want || c.resume || c.qid.kind != QK_BE) begin
      fail($sformatf("line command id %0d, expected %0d", cmd_id(c), want));
    end
    line_cmds++;
    i = int'(c.qid.index) / 4;
    if (check_turns && last_if >= 0 && i != last_if) close_turn(last_if);
    if (i != last_if) turn_bytes = 0;
    served[i] += c.desc.len;
    turn_bytes += c.desc.len;
    last_if = i;
  endfunction

  // A turn of an interface is a run of its commands; check its cumulative bytes
  function automatic void close_turn(int i);
    longint low;
    longint dev;
    turns[i]++;
    low = longint'(turns[i]) * quanta[i];
    if (served[i] < low || served[i] >= low + SPEC_DEPTH * MAX_PKT) begin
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

  function automatic void arrivals(longint slot);
    if (!arrivals_on) return;
    if ($urandom_range(99, 0) < arrival_pct) begin
      arrive_be($urandom_range(if_span * 4 - 1, 0), pick_len(small_len_lo, small_len_hi), slot);
    end
    if ($urandom_range(99, 0) < proc_pct) begin
      arrive_proc($urandom_range(NUM_PQ - 1, 0), pick_len(64, 1500), slot);
    end
  endfunction

  int backlog_len[NUM_IF];
  function automatic void refill(longint slot);
    if (!keep_backlog) return;
    for (int i = 0; i < NUM_IF; i++) begin
      if (backlog_len[i] == 0) continue;
      for (int n = 0; n < 4; n++) begin
        if (n > 0 && backlog_len[i] == MAX_PKT) continue;
        while (be_q[i*4+n].size() < keep_depth) begin
          arrive_be(i * 4 + n, backlog_len[i] < 0 ? pick_len(64, MAX_PKT) : backlog_len[i], slot);
        end
      end
    end
  endfunction

  // One cycle of every model, driven at the falling edge
  bit evt_held;
  bit drop_cycle;
  bit credit_taken;
  int credit_left;

  task automatic cycle_models();
    @(negedge clk);
    cyc++;
    run = run_next;

    // Present responses, events and credits of this cycle
    rsp_valid = 1'b0;
    rsp = '0;
    if (rsp_sched.size() > 0 && rsp_sched[0].t == cyc) begin
      rsp_valid = 1'b1;
      rsp = rsp_sched.pop_front().rsp;
    end
    if (!evt_held) begin
      evt_valid = 1'b0;
      if (evt_sched.size() > 0 && evt_sched[0].t <= cyc) begin
        evt_valid = 1'b1;
        evt = evt_sched.pop_front().e;
      end
    end
    drop_cycle = arrivals_on && ($urandom_range(99, 0) < drop_pct);
    deq_ready = run && !drop_cycle && ($urandom_range(99, 0) < deq_ready_pct);
    line_cmd_ready = $urandom_range(99, 0) < line_ready_pct;
    proc_cmd_ready = $urandom_range(99, 0) < proc_ready_pct;
    if (credit_taken) proc_credit_valid = 1'b0;
    credit_taken = 1'b0;
    if (!proc_credit_valid && credit_left > 0 && $urandom_range(9, 0) == 0) begin
      proc_credit_valid = 1'b1;
      proc_credit_queue = PQ_W'($urandom_range(NUM_PQ - 1, 0));
      proc_credit_count = 4'($urandom_range(15, 1));
    end
    #1;

    // Carry out the handshakes that complete at the next rising edge
    evt_held = evt_valid && !evt_ready;
    if (proc_credit_valid && proc_credit_ready) begin
      credits_sent += proc_credit_count;
      credit_events_sent++;
      credit_left--;
      credit_taken = 1'b1;
    end
    if (line_cmd_valid && line_cmd_ready) take_line_cmd(line_cmd);
    if (proc_cmd_valid && proc_cmd_ready) take_proc_cmd(proc_cmd);
    if (deq_valid && deq_ready) dequeue(deq.qid, cyc);
    else if (drop_cycle) pushout(cyc);
    arrivals(cyc);
    refill(cyc);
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

  task automatic run_cycles(int n);
    repeat (n) cycle_models();
  endtask

  function automatic int queued();
    int n;
    n = 0;
    for (int q = 0; q < NUM_BEQ; q++) n += be_q[q].size();
    for (int q = 0; q < NUM_PQ; q++) n += proc_q[q].size();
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
          exp_proc.size() > 0 || credit_left > 0;
      for (int q = 0; q < NUM_BEQ; q++) if (be_q[q].size() > 0) busy = 1'b1;
      for (int q = 0; q < NUM_PQ; q++) if (proc_q[q].size() > 0) busy = 1'b1;
    end while (busy && waited < limit);
    if (busy) begin
      fail($sformatf("queues not drained after %0d cycles, %0d packets queued", limit, queued()));
      for (int q = 0; q < NUM_BEQ; q++) begin
        if (be_q[q].size() > 0) $display("  queue %0d holds %0d packets", q, be_q[q].size());
      end
    end
    run_cycles(50);
  endtask

  task automatic reset_models();
    for (int q = 0; q < NUM_BEQ; q++) be_q[q].delete();
    for (int q = 0; q < NUM_PQ; q++) proc_q[q].delete();
    rsp_sched.delete();
    evt_sched.delete();
    exp_line.delete();
    exp_proc.delete();
    evt_held = 1'b0;
    evt_valid = 1'b0;
    rsp_valid = 1'b0;
    proc_credit_valid = 1'b0;
    credit_taken = 1'b0;
    credit_left = 0;
    last_rsp_t = cyc;
    line_cmds = 0;
    proc_cmds = 0;
    line_bytes_model = 0;
    credits_sent = 0;
    credit_events_sent = 0;
    for (int i = 0; i < NUM_IF; i++) begin
      served[i] = 0;
      turns[i] = 0;
      quanta[i] = QUANTUM_RESET;
      backlog_len[i] = 0;
    end
    last_if = -1;
    max_turn_dev = 0;
  endtask

  task automatic start(int cycles_in_reset);
    rst_n = 1'b0;
    run = 1'b0;
    run_next = 1'b0;
    reset_models();
    repeat (cycles_in_reset) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic counters_match();
    csr_expect(12'h000, 32'(line_cmds), "LINE_PKTS");
    csr_expect(12'h004, 32'(line_bytes_model), "LINE_BYTES");
    csr_expect(12'h008, 32'(proc_cmds), "PROC_PKTS");
    csr_expect(12'h014, credits_sent, "PROC_CREDITS");
    csr_expect(12'h018, credit_events_sent, "CREDIT_EVENTS");
  endtask

  // Tests

  task automatic test_random();
    logic [31:0] rdata;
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
    for (int i = 0; i < if_span; i++) begin
      quanta[i] = $urandom_range(20000, 512);
      csr_write(12'h400 + 12'(i * 4), 32'(quanta[i]));
    end
    csr_expect(12'h400 + 12'(3 * 4), 32'(quanta[3]), "QUANTUM3");
    csr_expect(12'h400 + 12'((NUM_IF - 1) * 4), QUANTUM_RESET, "QUANTUM last");
    csr_access(1'b0, 12'h300, '0, rdata, err);
    if (!err) fail("undecoded register answered without error");
    run_next = 1'b1;
    arrivals_on = 1'b1;
    for (int k = 0; k < 10; k++) begin
      run_cycles(2000);
      $display("random: %0d cycles, %0d line and %0d processor packets, %0d queued", cyc,
               line_cmds, proc_cmds, queued());
    end
    drain(100000);
    counters_match();
    if (line_cmds < 1000 || proc_cmds < 100) fail("too little traffic to judge");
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
      quanta[i] = $urandom_range(65535, SPEC_DEPTH * MAX_PKT + 1);
      csr_write(12'h400 + 12'(i * 4), 32'(quanta[i]));
      backlog_len[i] = -1;
    end
    check_turns  = 1'b1;
    keep_backlog = 1'b1;
    refill(cyc);
    run_next = 1'b1;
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
    run_next = 1'b1;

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
    run_next = 1'b1;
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
    csr_write(12'h400, 32'd100);
    run_next = 1'b1;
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
    csr_req.addr = BLK | 16'h400;
    @(negedge clk);
    csr_req = '0;
    if (!csr_rsp.ack || csr_rsp.rdata != QUANTUM_RESET) begin
      fail($sformatf("QUANTUM0 after reset read 0x%08h", csr_rsp.rdata));
    end
    if (deq_valid || line_cmd_valid || proc_cmd_valid || evt_ready) begin
      fail("outputs active after reset before run");
    end
    csr_expect(12'h000, 32'd0, "LINE_PKTS after reset");
    run_next = 1'b1;
    arrivals_on = 1'b1;
    run_cycles(3000);
    drain(20000);
    counters_match();
    $display("reset: %0d packets after the reset", line_cmds);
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
    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_linesched: test %s, seed %0d", test, seed);
    start(5);
    case (test)
      "random": test_random();
      "share":  test_share();
      "mixed":  test_mixed();
      "rate":   test_rate();
      "reset":  test_reset();
      default:  fail($sformatf("unknown test %s", test));
    endcase
    if (failures == 0) begin
      $display("PASS linesched_%s", test);
      $finish;
    end else begin
      $display("FAIL linesched_%s: %0d errors", test, failures);
      $fatal(1, "linesched_%s failed", test);
    end
  end

  initial begin
    #400ms;
    $display("FAIL linesched_%s: time-out", test);
    $fatal(1, "time-out");
  end

endmodule
