// Fabric scheduler testbench

`timescale 1ns / 1ps

module tb_fabsched;
  import mzp_pkg::*;
  import mzp_fabsched_pkg::*;

  localparam mzp_cfg_t CFG = MZP_CFG_DEFAULT;
  localparam int NUM_PORTS = CFG.num_fab_ports;
  localparam int NUM_VOQ = NUM_PORTS * 8;
  localparam int MAX_PKT = 9216;
  localparam int BURST_RESET = 4096;
  localparam int RESUME_MIN = 4;
  localparam logic [15:0] BLK = 16'hA000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic run = 1'b0;
  logic run_next = 1'b0;
  mzp_ram_ctl_t ram_ctl;
  mzp_ram_err_t [3:0] ram_err;
  logic init_done;
  mzp_csr_req_t csr_req;
  mzp_csr_rsp_t csr_rsp;
  logic [NUM_IRQ-1:0] irq_evt;
  logic tbl_req_valid;
  logic tbl_req_ready;
  mzp_tbl_req_t tbl_req;
  logic tbl_rsp_valid;
  mzp_tbl_rsp_t tbl_rsp;
  logic tbl_barrier_req;
  logic tbl_barrier_done;
  logic evt_valid;
  logic evt_ready;
  mzp_qevent_t evt;
  logic deq_valid;
  logic deq_ready;
  mzp_deq_req_t deq;
  logic rsp_valid;
  mzp_deq_rsp_t rsp;
  logic cmd_valid;
  logic cmd_ready;
  mzp_seg_cmd_t cmd;
  logic [NUM_PORTS-1:0] dst_credit_ok;
  logic [NUM_VOQ-1:0] voq_parked;
  logic [FAB_BACKLOG_LANES-1:0] backlog_valid;
  logic [FAB_BACKLOG_LANES-1:0][$clog2(NUM_VOQ)-1:0] backlog_voq;
  logic [FAB_BACKLOG_LANES-1:0][FAB_BACKLOG_W-1:0] backlog_bytes;

  always #5 clk = ~clk;

  mzp_fabsched #(
      .CFG(CFG)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .run           (run),
      .ram_ctl       (ram_ctl),
      .ram_err       (ram_err),
      .init_done     (init_done),
      .csr_req       (csr_req),
      .csr_rsp       (csr_rsp),
      .irq_evt       (irq_evt),
      .tbl_req_valid   (tbl_req_valid),
      .tbl_req_ready   (tbl_req_ready),
      .tbl_req         (tbl_req),
      .tbl_rsp_valid   (tbl_rsp_valid),
      .tbl_rsp         (tbl_rsp),
      .tbl_barrier_req (tbl_barrier_req),
      .tbl_barrier_done(tbl_barrier_done),
      .evt_valid     (evt_valid),
      .evt_ready     (evt_ready),
      .evt           (evt),
      .deq_valid     (deq_valid),
      .deq_ready     (deq_ready),
      .deq           (deq),
      .rsp_valid     (rsp_valid),
      .rsp           (rsp),
      .cmd_valid     (cmd_valid),
      .cmd_ready     (cmd_ready),
      .cmd           (cmd),
      .dst_credit_ok (dst_credit_ok),
      .voq_parked    (voq_parked),
      .ctrl_credit_ok(dst_credit_ok),
      .backlog_valid (backlog_valid),
      .backlog_voq   (backlog_voq),
      .backlog_bytes (backlog_bytes),
      .ctrl_rx_valid (1'b0),
      .ctrl_rx_hdr   ('0),
      .ctrl_rx_data  ('0),
      .ctrl_tx_valid (),
      .ctrl_tx_ready (1'b0),
      .ctrl_tx_hdr   (),
      .ctrl_tx_data  ()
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

  pkt_t voq[NUM_VOQ][$];
  timed_rsp_t rsp_sched[$];
  timed_evt_t evt_sched[$];
  int unsigned exp_cmd[NUM_VOQ][$];
  int exp_total;
  longint cyc;
  int unsigned next_id;
  int failures;
  string test;
  int seed;
  int rsp_delay;

  int deq_ready_pct;
  int cmd_ready_pct;
  int arrival_pct;
  int len_lo;
  int len_hi;
  int credit_flip_pct;
  int park_pct;
  bit arrivals_on;
  bit keep_backlog;
  bit keep_one;
  int burst_bytes;
  int flush_pct;
  bit flush_next[NUM_VOQ];
  bit err_cut[NUM_VOQ];
  int unsigned flush_after_id;
  int voq_sent[NUM_VOQ];

  // Output segmentation model
  bit parked[NUM_VOQ];
  longint parked_since[NUM_VOQ];
  int follower_ok[NUM_VOQ];
  int unpark_at[NUM_VOQ];
  longint unparked_cyc[NUM_VOQ];
  bit offer_parked;
  longint ignored_resumes;
  bit park_next[NUM_VOQ];
  logic [NUM_PORTS-1:0] credit_prev;
  logic [NUM_VOQ-1:0] parked_prev;
  int credit_run[NUM_PORTS];
  mzp_seg_cmd_t presented;
  bit presented_valid;
  longint last_cmd_cyc;
  longint closes;

  // Results
  longint pkts;
  longint bytes_total;
  longint bursts;
  longint resumes;
  longint empty_deqs;
  int burst_voq;
  longint burst_sum;
  int burst_count;
  longint max_burst;

  function automatic void fail(string msg);
    failures++;
    $display("ERROR %0t: %s", $time, msg);
  endfunction

  // Present a slot's events one cycle after its dequeue response
  function automatic longint event_time(longint slot);
    return slot + rsp_delay + 1;
  endfunction

  function automatic void arrive(int v, int unsigned len, longint slot);
    pkt_t p;
    timed_evt_t te;
    p.id  = next_id++;
    p.len = len;
    if (voq[v].size() == 0) begin
      te.t = event_time(slot);
      te.e = '0;
      te.e.qid.kind = QK_VOQ;
      te.e.qid.index = QIDX_W'(v);
      te.e.nonempty = 1'b1;
      te.e.head_len = LEN_W'(len);
      evt_sched.push_back(te);
    end
    voq[v].push_back(p);
  endfunction

  function automatic void dequeue(mzp_qid_t qid, longint slot);
    timed_rsp_t tr;
    pkt_t p;
    int v;
    tr.rsp = '0;
    tr.rsp.qid = qid;
    v = int'(qid.index);
    if (qid.kind != QK_VOQ || v >= NUM_VOQ) begin
      fail($sformatf("dequeue of queue kind %0d index %0d", qid.kind, v));
      tr.rsp.err = 1'b1;
    end else if (voq[v].size() == 0) begin
      tr.rsp.err = 1'b1;
      empty_deqs++;
    end else if (flush_next[v] || $urandom_range(999, 0) < flush_pct) begin
      // An uncorrectable head or a flush: the queue is emptied and the response has err set
      flush_next[v] = 1'b0;
      err_cut[v] = 1'b1;
      voq[v].delete();
      tr.rsp.err = 1'b1;
      empty_deqs++;
    end else begin
      p = voq[v].pop_front();
      if (p.id == flush_after_id) flush_next[v] = 1'b1;
      tr.rsp.next_valid = voq[v].size() > 0;
      if (tr.rsp.next_valid) tr.rsp.next_len = LEN_W'(voq[v][0].len);
      tr.rsp.desc.len = LEN_W'(p.len);
      tr.rsp.desc.head = CHUNK_W'(p.id);
      tr.rsp.desc.flow_id = FLOW_W'(p.id >> CHUNK_W);
      tr.rsp.desc.out_port = PORT_W'(v / 8);
      tr.rsp.desc.cls = CLASS_W'(v % 8);
      exp_cmd[v].push_back(p.id);
      exp_total++;
    end
    tr.t = slot + rsp_delay;
    rsp_sched.push_back(tr);
  endfunction

  function automatic int unsigned cmd_id(mzp_seg_cmd_t c);
    return {c.desc.flow_id, c.desc.head};
  endfunction

  // A burst cut short by an error response is closed by whatever command comes next
  function automatic bit cut_done();
    return err_cut[burst_voq] && exp_cmd[burst_voq].size() == 0;
  endfunction

  // Check one accepted command against queue order, bursts, parking and resumes
  function automatic void take_cmd(mzp_seg_cmd_t c);
    int v;
    int unsigned want;
    v = int'(c.qid.index);
    if (c.qid.kind != QK_VOQ || v >= NUM_VOQ) begin
      fail("command for a queue that is not a VOQ");
      return;
    end
    last_cmd_cyc = cyc;
    if (c.resume) begin
      resumes++;
      // A parked VOQ leaves no open cell, so only a running burst must not be split, except by the
      // resume that closes it
      if (burst_count > 0 && !parked[burst_voq] && v != burst_voq && !cut_done()) begin
        fail($sformatf("resume of VOQ %0d inside the burst of VOQ %0d", v, burst_voq));
      end
      if (burst_count > 0 && v != burst_voq && cut_done()) begin
        err_cut[burst_voq] = 1'b0;
        burst_count = 0;
        burst_sum = 0;
      end
      // A resume offered while the VOQ was parked can be taken after an earlier resume cleared it
      if (!parked[v]) begin
        if (burst_count > 0 && v == burst_voq && exp_cmd[v].size() == 0) closes++;
        else if (!offer_parked) begin
          fail($sformatf(
               "resume of VOQ %0d, which is not parked (burst of VOQ %0d, %0d packets, %0d expected)",
               v,
               burst_voq,
               burst_count,
               exp_cmd[v].size()
               ));
        end else ignored_resumes++;
      end else begin
        unpark_at[v] = RESUME_MIN + (($urandom_range(3, 0) == 0) ? $urandom_range(40, 1) : 0);
      end

      // The resumed packet ends the parked burst when the resume carries burst_last. Held packets
      // of a burst that an error cut still leave their cell open after it.
      if (burst_count > 0 && v == burst_voq && c.burst_last) begin
        if (exp_cmd[v].size() == 0) err_cut[v] = 1'b0;
        burst_count = 0;
        burst_sum   = 0;
      end
      return;
    end
    if (exp_cmd[v].size() == 0) begin
      fail($sformatf("packet command for VOQ %0d with no packet dequeued", v));
      return;
    end
    want = exp_cmd[v].pop_front();
    exp_total--;
    if (cmd_id(c) != want) fail($sformatf("command id %0d, expected %0d", cmd_id(c), want));
    if (parked[v]) begin
      if (follower_ok[v] == 0) fail($sformatf("second command for parked VOQ %0d", v));
      follower_ok[v] = 0;
    end
    // A burst cut by a park is left open, and its held packets come after the resume
    if (burst_count > 0 && v != burst_voq) begin
      if (!parked[burst_voq] && !cut_done()) begin
        fail($sformatf("VOQ %0d served inside the open burst of VOQ %0d", v, burst_voq));
      end
      burst_count = 0;
      burst_sum   = 0;
    end
    voq_sent[v]++;
    burst_voq = v;
    burst_sum += c.desc.len;
    burst_count++;
    pkts++;
    bytes_total += c.desc.len;
    // A speculative packet that closes the cell of a burst cut by an error is not bound by the
    // budget
    if (c.burst_last) begin
      if (burst_count > 1 && burst_sum > burst_bytes && !err_cut[v]) begin
        fail($sformatf("burst of %0d packets and %0d bytes on VOQ %0d", burst_count, burst_sum, v));
      end
      if (burst_sum > max_burst) max_burst = burst_sum;
      err_cut[v] = 1'b0;
      bursts++;
      burst_count = 0;
      burst_sum   = 0;
    end

    // Park the VOQ now and then, as a packet short of credit does
    if (!parked[v] && ($urandom_range(99, 0) < park_pct || credit_run[v/8] == 0))
      park_next[v] = 1'b1;
  endfunction

  // Check each new dequeue against the credit and parking the scheduler saw
  function automatic void check_deq();
    int v;
    v = int'(deq.qid.index);
    if (v < NUM_VOQ && (!credit_prev[v/8] || parked_prev[v])) begin
      fail($sformatf("VOQ %0d dequeued without credit or while parked", v));
    end
  endfunction

  bit evt_held;
  bit deq_new;
  bit deq_waiting;

  task automatic cycle_models();
    @(negedge clk);
    cyc++;
    run = run_next;
    credit_prev = dst_credit_ok;
    parked_prev = voq_parked;

    // Responses and events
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
    deq_ready = run && ($urandom_range(99, 0) < deq_ready_pct);

    // Output segmentation takes no command while it resumes a VOQ
    cmd_ready = $urandom_range(99, 0) < cmd_ready_pct;
    for (int v = 0; v < NUM_VOQ; v++) if (unpark_at[v] > 0) cmd_ready = 1'b0;

    // Credits flip now and then, and parked VOQs clear after their resume
    for (int d = 0; d < NUM_PORTS; d++) begin
      if ($urandom_range(999, 0) < credit_flip_pct * 10) dst_credit_ok[d] = !dst_credit_ok[d];
      credit_run[d] = dst_credit_ok[d] ? credit_run[d] + 1 : 0;
    end
    for (int v = 0; v < NUM_VOQ; v++) begin
      if (park_next[v]) begin
        park_next[v] = 1'b0;
        parked[v] = 1'b1;
        parked_since[v] = cyc;
        follower_ok[v] = (cmd_valid && !cmd.resume && int'(cmd.qid.index) == v) ? 1 : 0;
      end else if (unpark_at[v] > 0) begin
        unpark_at[v]--;
        if (unpark_at[v] == 0) begin
          if ($urandom_range(9, 0) == 0) begin
            parked_since[v] = cyc;
          end else begin
            parked[v] = 1'b0;
            unparked_cyc[v] = cyc;
          end
        end
      end
      voq_parked[v] = parked[v];
      if (parked[v] && credit_run[v/8] > 400 && cyc - parked_since[v] > 400) begin
        fail($sformatf("VOQ %0d parked with credit for 400 cycles and no resume", v));
        parked_since[v] = cyc;
      end
    end
    // A burst must not stay open once nothing of it is left to send
    if (burst_count > 0 && !parked[burst_voq] && exp_cmd[burst_voq].size() == 0 &&
        cyc - last_cmd_cyc > 300) begin
      fail($sformatf("burst of VOQ %0d left open for 300 cycles", burst_voq));
      burst_count = 0;
      burst_sum   = 0;
    end
    #1;

    evt_held = evt_valid && !evt_ready;
    deq_new  = deq_valid && !deq_waiting;
    if (deq_new) check_deq();
    deq_waiting = deq_valid && !deq_ready;
    if (cmd_valid && !presented_valid) begin
      offer_parked = cmd.resume && 32'(cmd.qid.index) < NUM_VOQ &&
          (parked[int'(cmd.qid.index)] || cyc - unparked_cyc[int'(cmd.qid.index)] <= 2);
    end
    if (cmd_valid && cmd_ready) take_cmd(cmd);
    if (deq_valid && deq_ready) dequeue(deq.qid, cyc);
    presented_valid = cmd_valid && !cmd_ready;
    presented = cmd;
    if (arrivals_on && $urandom_range(99, 0) < arrival_pct) begin
      arrive($urandom_range(NUM_VOQ - 1, 0), $urandom_range(len_hi, len_lo), cyc);
    end
    if (keep_one) begin
      for (int v = 0; v < NUM_VOQ; v++) if (voq[v].size() == 0) arrive(v, 64, cyc);
    end
    if (keep_backlog) begin
      for (int v = 0; v < NUM_VOQ; v++) begin
        while (voq[v].size() < 4) arrive(v, $urandom_range(len_hi, len_lo), cyc);
      end
    end
  endtask

  // Run the models from one process, and let the tests wait for each cycle. A single call site
  // keeps the Verilator build small.
  event cycle_done;
  bit   models_on;

  initial begin
    wait (models_on);
    forever begin
      cycle_models();
      ->cycle_done;
    end
  end

  task automatic tick();
    @(cycle_done);
  endtask

  task automatic csr_access(bit we, logic [11:0] offset, logic [31:0] wdata,
                            output logic [31:0] rdata, output logic err);
    int waited;
    tick();
    csr_req.valid = 1'b1;
    csr_req.we = we;
    csr_req.addr = BLK | 16'(offset);
    csr_req.wdata = wdata;
    tick();
    csr_req = '0;
    waited  = 1;
    while (!csr_rsp.ack && waited < 16) begin
      tick();
      waited++;
    end
    if (!csr_rsp.ack) fail($sformatf("no register response at 0x%03h", offset));
    rdata = csr_rsp.rdata;
    err   = csr_rsp.err;
  endtask

  task automatic csr_expect(logic [11:0] offset, logic [31:0] want, string name);
    logic [31:0] rdata;
    logic err;
    csr_access(1'b0, offset, '0, rdata, err);
    if (err || rdata !== want)
      fail($sformatf("%s reads 0x%08h, expected 0x%08h", name, rdata, want));
  endtask

  task automatic set_burst(int value);
    logic [31:0] rdata;
    logic err;
    burst_bytes = value;
    csr_access(1'b1, 12'h000, 32'(value), rdata, err);
    if (err) fail("BURST_BYTES write failed");
    csr_expect(12'h000, 32'(value), "BURST_BYTES");
  endtask

  task automatic run_cycles(int n);
    repeat (n) tick();
  endtask

  function automatic int queued();
    int n;
    n = 0;
    for (int v = 0; v < NUM_VOQ; v++) n += voq[v].size();
    return n;
  endfunction

  // Give every destination credit and wait until every VOQ is served
  task automatic drain(int limit);
    int waited;
    bit busy;
    arrivals_on = 1'b0;
    keep_backlog = 1'b0;
    keep_one = 1'b0;
    credit_flip_pct = 0;
    park_pct = 0;
    dst_credit_ok = '1;
    cmd_ready_pct = 100;
    deq_ready_pct = 100;
    waited = 0;
    do begin
      tick();
      waited++;
      busy = rsp_sched.size() > 0 || evt_sched.size() > 0 || exp_total > 0 || queued() > 0 ||
          burst_count > 0;
      for (int v = 0; v < NUM_VOQ; v++) if (parked[v]) busy = 1'b1;
    end while (busy && waited < limit);
    if (busy)
      fail($sformatf("VOQs not drained after %0d cycles, %0d packets queued", limit, queued()));
    run_cycles(50);
  endtask

  task automatic reset_models();
    for (int v = 0; v < NUM_VOQ; v++) begin
      voq[v].delete();
      parked[v] = 1'b0;
      park_next[v] = 1'b0;
      unpark_at[v] = 0;
      unparked_cyc[v] = -10;
      follower_ok[v] = 0;
      parked_since[v] = 0;
    end
    for (int d = 0; d < NUM_PORTS; d++) credit_run[d] = 0;
    rsp_sched.delete();
    evt_sched.delete();
    for (int v = 0; v < NUM_VOQ; v++) begin
      exp_cmd[v].delete();
      flush_next[v] = 1'b0;
      err_cut[v] = 1'b0;
    end
    exp_total = 0;
    flush_pct = 0;
    flush_after_id = 0;
    for (int v = 0; v < NUM_VOQ; v++) voq_sent[v] = 0;
    closes = 0;
    last_cmd_cyc = cyc;
    voq_parked = '0;
    evt_held = 1'b0;
    evt_valid = 1'b0;
    rsp_valid = 1'b0;
    presented_valid = 1'b0;
    deq_waiting = 1'b0;
    pkts = 0;
    bytes_total = 0;
    bursts = 0;
    resumes = 0;
    ignored_resumes = 0;
    empty_deqs = 0;
    burst_count = 0;
    burst_sum = 0;
    max_burst = 0;
    burst_bytes = BURST_RESET;
  endtask

  task automatic counters_match();
    csr_expect(12'h010, 32'(bursts), "BURSTS");
    csr_expect(12'h014, 32'(pkts), "PKTS");
    csr_expect(12'h018, 32'(bytes_total), "BYTES");
    csr_expect(12'h01C, 32'(resumes), "RESUMES");
    csr_expect(12'h020, 32'(empty_deqs), "EMPTY_DEQS");
  endtask

  // Random traffic, credits and parking
  task automatic test_random();
    logic [31:0] rdata;
    logic err;
    deq_ready_pct = 80;
    cmd_ready_pct = 60;
    arrival_pct = 25;
    len_lo = 64;
    len_hi = 3000;
    credit_flip_pct = 1;
    park_pct = 5;
    flush_pct = 4;
    dst_credit_ok = '1;
    csr_expect(12'h000, BURST_RESET, "BURST_BYTES after reset");
    set_burst($urandom_range(6000, 1500));
    csr_access(1'b0, 12'h300, '0, rdata, err);
    if (!err) fail("undecoded register answered without error");
    run_next = 1'b1;
    arrivals_on = 1'b1;
    for (int k = 0; k < 10; k++) begin
      run_cycles(2000);
      $display(
          "random: %0d cycles, %0d packets in %0d bursts, %0d resumes (%0d ignored), %0d queued",
          cyc, pkts, bursts, resumes, ignored_resumes, queued());
    end
    drain(100000);
    counters_match();
    if (pkts < 1000 || resumes < 20) fail("too little traffic to judge");
  endtask

  // Every VOQ backlogged with credit: burst sizes and cycles per packet
  task automatic test_burst();
    longint first_cyc;
    longint first_pkts;
    real per;
    deq_ready_pct = 100;
    cmd_ready_pct = 100;
    len_lo = 64;
    len_hi = 1500;
    credit_flip_pct = 0;
    park_pct = 0;
    dst_credit_ok = '1;
    keep_backlog = 1'b1;
    run_next = 1'b1;
    run_cycles(300);
    first_cyc  = cyc;
    first_pkts = pkts;
    run_cycles(8000);
    per = real'(cyc - first_cyc) / real'(pkts - first_pkts);
    $display("burst: %0d bursts, largest %0d bytes, %.2f cycles per packet", bursts, max_burst,
             per);
    if (bursts < 50) fail("too few bursts");
    if (per > 4.16) fail($sformatf("%.2f cycles per packet, target 4.16", per));
    if (empty_deqs != 0) fail($sformatf("%0d dequeues found a backlogged VOQ empty", empty_deqs));
    set_burst(9000);
    run_cycles(4000);
    $display("burst: at 9,000 bytes, largest burst %0d bytes", max_burst);
    drain(100000);
    counters_match();
  endtask

  // One VOQ of 65-byte packets against the fabric target of one packet every 4.16 cycles
  task automatic test_rate();
    longint first_cyc;
    longint first_pkts;
    real per;
    deq_ready_pct = 100;
    cmd_ready_pct = 100;
    credit_flip_pct = 0;
    park_pct = 0;
    dst_credit_ok = '1;
    for (int n = 0; n < 5000; n++) arrive(9, 65, cyc);
    run_next = 1'b1;
    run_cycles(300);
    first_cyc  = cyc;
    first_pkts = pkts;
    run_cycles(4000);
    per = real'(cyc - first_cyc) / real'(pkts - first_pkts);
    $display("rate: one VOQ of 65-byte packets, %.2f cycles per packet, %0d bursts", per, bursts);
    if (per > 4.16) fail($sformatf("%.2f cycles per packet, target 4.16", per));
    if (empty_deqs != 0) fail($sformatf("%0d dequeues found the backlogged VOQ empty", empty_deqs));

    // Share the dequeue port with the line scheduler, which takes about every other slot
    deq_ready_pct = 50;
    first_cyc = cyc;
    first_pkts = pkts;
    run_cycles(4000);
    per = real'(cyc - first_cyc) / real'(pkts - first_pkts);
    $display("rate: with half the dequeue slots, %.2f cycles per packet", per);
    if (per > 4.16) fail($sformatf("%.2f cycles per packet with half the slots, target 4.16", per));
    if (empty_deqs != 0) fail($sformatf("%0d dequeues found the backlogged VOQ empty", empty_deqs));
    drain(100000);
    counters_match();
  endtask

  // Every VOQ holds one 64-byte packet at a time, so that every burst is one packet. The fabric
  // needs one packet per 4.1 cycles for 10 Gb/s of them.
  task automatic test_spread();
    longint first_cyc;
    longint first_pkts;
    real per;
    deq_ready_pct = 100;
    cmd_ready_pct = 100;
    credit_flip_pct = 0;
    park_pct = 0;
    dst_credit_ok = '1;
    keep_one = 1'b1;
    run_next = 1'b1;
    run_cycles(500);
    first_cyc  = cyc;
    first_pkts = pkts;
    run_cycles(4000);
    per = real'(cyc - first_cyc) / real'(pkts - first_pkts);
    $display("spread: one-packet bursts over %0d VOQs, %.2f cycles per packet", NUM_VOQ, per);
    if (per > 4.1) fail($sformatf("%.2f cycles per packet, target 4.1", per));
    drain(100000);
    counters_match();
  endtask

  // A burst whose last response is an error leaves the cell of its last packet open, which a close
  // must end
  task automatic test_close();
    int v;
    int waited;
    deq_ready_pct = 100;
    cmd_ready_pct = 100;
    credit_flip_pct = 0;
    park_pct = 0;
    dst_credit_ok = '1;
    v = 9;
    run_next = 1'b1;
    run_cycles(20);
    for (int round = 0; round < 4; round++) begin
      // First packet joins a burst with the second, whose dequeue returns an error
      flush_after_id = next_id + 32'(round % 2);
      for (int n = 0; n < 2 + round % 2; n++) arrive(v, 100, cyc);
      waited = 0;
      while (closes == longint'(round) && waited < 400) begin
        tick();
        waited++;
      end
      if (closes != longint'(round + 1)) begin
        fail($sformatf(
             "round %0d: no close after a burst ended by an error, %0d packets sent", round, pkts));
      end
      run_cycles(30);
      if (burst_count != 0) fail($sformatf("round %0d: burst still open", round));
      $display("close: round %0d, %0d packets, %0d closes, %0d error responses at cycle %0d",
               round, pkts, closes, empty_deqs, cyc);
    end
    drain(10000);
    counters_match();
  endtask

  // A VOQ parked without credit must not hold up the others: its packets wait in the hold
  task automatic test_hold();
    localparam int PARK_VOQ = 24;
    int waited;
    int others;
    deq_ready_pct = 100;
    cmd_ready_pct = 100;
    credit_flip_pct = 0;
    park_pct = 0;
    dst_credit_ok = '1;
    for (int n = 0; n < 8; n++) arrive(PARK_VOQ, 300, cyc);
    run_next = 1'b1;
    while (voq_sent[PARK_VOQ] == 0) tick();

    // Its destination runs out of credit and the VOQ parks with the rest of its burst in flight
    dst_credit_ok[PARK_VOQ/8] = 1'b0;
    park_next[PARK_VOQ] = 1'b1;
    cmd_ready_pct = 60;
    run_cycles(5);
    others = 0;
    for (int k = 0; k < 12; k++) begin
      int v;
      v = (k * 37 + 5) % NUM_VOQ;
      if (v / 8 == PARK_VOQ / 8) continue;
      for (int n = 0; n < 5; n++) arrive(v, $urandom_range(1500, 64), cyc);
      others += 5;
    end
    waited = 0;
    while (queued() - voq[PARK_VOQ].size() + exp_total - exp_cmd[PARK_VOQ].size() > 0 &&
           waited < 3000) begin
      tick();
      waited++;
    end
    $display("hold: %0d packets of other VOQs sent in %0d cycles, VOQ %0d sent %0d, parked %0d",
             others, waited, PARK_VOQ, voq_sent[PARK_VOQ], voq_parked[PARK_VOQ]);
    if (waited >= 3000) fail("other VOQs not served while one VOQ was parked without credit");
    if (!voq_parked[PARK_VOQ]) fail("parked VOQ cleared without credit");

    // Credit comes back: the VOQ is resumed and its held packets follow in queue order
    dst_credit_ok[PARK_VOQ/8] = 1'b1;
    drain(10000);
    if (voq_sent[PARK_VOQ] != 8)
      fail($sformatf("VOQ %0d sent %0d of 8", PARK_VOQ, voq_sent[PARK_VOQ]));
    counters_match();
  endtask

  // Reset in mid-traffic, a register read in the first cycle after it, then traffic again
  task automatic test_reset();
    deq_ready_pct = 80;
    cmd_ready_pct = 70;
    arrival_pct = 30;
    len_lo = 64;
    len_hi = 1500;
    credit_flip_pct = 1;
    park_pct = 5;
    dst_credit_ok = '1;
    set_burst(2000);
    run_next = 1'b1;
    arrivals_on = 1'b1;
    run_cycles(3000);
    $display("reset: %0d packets before the reset", pkts);
    arrivals_on = 1'b0;
    rst_n = 1'b0;
    run = 1'b0;
    run_next = 1'b0;
    reset_models();
    tick();
    rst_n = 1'b1;
    csr_req.valid = 1'b1;
    csr_req.we = 1'b0;
    csr_req.addr = BLK;
    tick();
    csr_req = '0;
    if (!csr_rsp.ack || csr_rsp.rdata != BURST_RESET) begin
      fail($sformatf("BURST_BYTES after reset read 0x%08h", csr_rsp.rdata));
    end
    if (deq_valid || cmd_valid || evt_ready) fail("outputs active after reset before run");
    run_next = 1'b1;
    arrivals_on = 1'b1;
    run_cycles(3000);
    drain(100000);
    counters_match();
    $display("reset: %0d packets after the reset", pkts);
  endtask

  // One access through the table window, answered in the cycle after it is taken
  task automatic tbl_access(bit we, int unsigned id, int unsigned addr, int unsigned wdata,
                            output int unsigned rdata, output bit err);
    int waited;
    tick();
    tbl_req_valid = 1'b1;
    tbl_req = '0;
    tbl_req.we = we;
    tbl_req.table_id = TBL_ID_W'(id);
    tbl_req.addr = TBL_ADDR_W'(addr);
    tbl_req.wdata = TBL_DATA_W'(wdata);
    waited = 0;
    while (!tbl_req_ready && waited < 16) begin
      tick();
      waited++;
    end
    if (!tbl_req_ready) fail("table request not taken");
    @(posedge clk);
    #1;
    tbl_req_valid = 1'b0;
    if (!tbl_rsp_valid) fail("no table answer in the cycle after the request");
    rdata = tbl_rsp.rdata[31:0];
    err = tbl_rsp.err;
    if (tbl_rsp.rdata[TBL_DATA_W-1:16] != '0) fail("table answer has bits above the rate");
  endtask

  // Reservations written and read through table 60 and through RES_INDEX and RES_RATE, the
  // identifiers 61 to 63 and addresses past the build answered with an error, and barriers
  task automatic test_table();
    int unsigned want[NUM_VOQ];
    int unsigned rdata;
    bit err;
    logic [31:0] csr_data;
    logic csr_err;
    run_next = 1'b1;
    run_cycles(10);
    foreach (want[v]) want[v] = 0;
    for (int n = 0; n < 600; n++) begin
      int unsigned v;
      int unsigned rate;
      v = $urandom_range(0, NUM_VOQ - 1);
      rate = $urandom_range(0, 65535);
      case ($urandom_range(0, 4))
        0: begin
          tbl_access(1'b1, 60, v, rate | ($urandom << 16), rdata, err);
          if (err) fail($sformatf("table write of VOQ %0d answered with an error", v));
          want[v] = rate;
        end
        1: begin
          csr_access(1'b1, 12'h050, v, csr_data, csr_err);
          csr_access(1'b1, 12'h054, rate, csr_data, csr_err);
          want[v] = rate;
        end
        2: begin
          tbl_access(1'b0, 60, v, 0, rdata, err);
          if (err || rdata != want[v]) begin
            fail($sformatf("table 60 word %0d reads %0d (error %0d), expected %0d", v, rdata, err,
                           want[v]));
          end
        end
        3: begin
          csr_access(1'b1, 12'h050, v, csr_data, csr_err);
          csr_expect(12'h054, want[v], $sformatf("RES_RATE of VOQ %0d", v));
        end
        default: begin
          if ($urandom_range(0, 1) == 0) tbl_access($urandom_range(0, 1), $urandom_range(61, 63), v, rate,
                                                    rdata, err);
          else tbl_access($urandom_range(0, 1), 60, $urandom_range(NUM_VOQ, 1 << 19), rate, rdata, err);
          if (!err) fail("access outside table 60's VOQs answered without an error");
          if (rdata != 0) fail("access outside table 60's VOQs returned data");
        end
      endcase
    end

    // Every reservation once more, through both paths
    for (int v = 0; v < NUM_VOQ; v++) begin
      tbl_access(1'b0, 60, v, 0, rdata, err);
      if (err || rdata != want[v]) fail($sformatf("table 60 word %0d reads %0d, expected %0d", v, rdata, want[v]));
    end

    // A barrier is answered in the next cycle
    for (int n = 0; n < 4; n++) begin
      @(negedge clk);
      tbl_barrier_req = 1'b1;
      @(negedge clk);
      tbl_barrier_req = 1'b0;
      if (!tbl_barrier_done) fail("barrier not answered in the next cycle");
      @(negedge clk);
      if (tbl_barrier_done) fail("barrier answered twice");
    end
    $display("table: 600 random accesses and %0d reads back", NUM_VOQ);
  endtask

  // Write backlogs on both lanes, often to one VOQ, and follow the table the exchange reads
  task automatic test_backlog();
    logic [FAB_BACKLOG_W-1:0] expect_bytes[NUM_VOQ];
    int same_voq;
    int mismatches;
    same_voq   = 0;
    mismatches = 0;
    foreach (expect_bytes[v]) expect_bytes[v] = '0;
    for (int n = 0; n < 4000; n++) begin
      @(negedge clk);
      for (int lane = 0; lane < FAB_BACKLOG_LANES; lane++) begin
        backlog_valid[lane] = ($urandom % 4) != 0;
        backlog_voq[lane]   = $clog2(NUM_VOQ)'($urandom % NUM_VOQ);
        backlog_bytes[lane] = ($urandom % 8 == 0) ? '1 : FAB_BACKLOG_W'($urandom);
      end
      if ($urandom % 4 == 0) backlog_voq[1] = backlog_voq[0];
      if (&backlog_valid && backlog_voq[0] == backlog_voq[1]) same_voq++;
      for (int lane = 0; lane < FAB_BACKLOG_LANES; lane++) begin
        if (backlog_valid[lane]) expect_bytes[backlog_voq[lane]] = backlog_bytes[lane];
      end
      @(posedge clk);
      #1;
      for (int v = 0; v < NUM_VOQ; v++) begin
        if (dut.backlog[v] != expect_bytes[v]) mismatches++;
      end
    end
    @(negedge clk);
    backlog_valid = '0;
    $display("backlog: 4000 cycles of two lanes, %0d with both on one VOQ, %0d mismatches",
             same_voq, mismatches);
    if (same_voq < 100) fail("too few writes of both lanes to one VOQ");
    if (mismatches != 0) fail("the backlog table differs from the writes in lane order");
  endtask

  initial begin
    ram_ctl = '0;
    csr_req = '0;
    evt = '0;
    evt_valid = 1'b0;
    rsp = '0;
    rsp_valid = 1'b0;
    deq_ready = 1'b0;
    cmd_ready = 1'b0;
    dst_credit_ok = '0;
    voq_parked = '0;
    backlog_valid = '0;
    backlog_voq = '0;
    backlog_bytes = '0;
    tbl_req_valid = 1'b0;
    tbl_req = '0;
    tbl_barrier_req = 1'b0;
    cyc = 0;
    next_id = 1;
    failures = 0;
    arrivals_on = 1'b0;
    keep_backlog = 1'b0;
    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("rsp_delay=%d", rsp_delay)) rsp_delay = 5;
    void'($urandom(seed));
    $display("tb_fabsched: test %s, seed %0d, dequeue answered after %0d cycles", test, seed,
             rsp_delay);
    reset_models();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    models_on = 1'b1;
    case (test)
      "random": test_random();
      "burst": test_burst();
      "reset": test_reset();
      "rate": test_rate();
      "spread": test_spread();
      "close": test_close();
      "hold": test_hold();
      "backlog": test_backlog();
      "table": test_table();
      default: fail($sformatf("unknown test %s", test));
    endcase
    if (failures == 0) begin
      $display("PASS fabsched_%s", test);
      $finish;
    end else begin
      $display("FAIL fabsched_%s: %0d errors", test, failures);
      $fatal(1, "fabsched_%s failed", test);
    end
  end

  initial begin
    #400ms;
    $display("FAIL fabsched_%s: time-out", test);
    $fatal(1, "time-out");
  end

endmodule
