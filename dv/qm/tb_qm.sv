// Queue manager testbench

module tb_qm #(
    parameter int unsigned BUILD = mzp_pkg::MZP_BUILD_SMALL
);

  import mzp_pkg::*;
  import mzp_qm_pkg::*;
  import mzp_qm_model_pkg::*;

  localparam mzp_cfg_t CFG = mzp_cfg_preset(BUILD);
  localparam int NUM_RAMS = 6;
  localparam int RAM_DESC = RAMID_QM_BASE + 0;
  localparam int RAM_LINK = RAMID_QM_BASE + 1;
  localparam int RAM_EREC = RAMID_QM_BASE + 3;
  localparam int RAM_DREC = RAMID_QM_BASE + 4;
  localparam int RAM_BE = RAMID_QM_BASE + 5;
  localparam int DESC_DATA_W = $bits(mzp_desc_t);
  localparam int LINK_DATA_W = 36;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  // Admission discards per class as the statistics events count them
  mzp_stat_evt_t [7:0] stat_admit;
  longint stat_admit_pkts[8];
  longint stat_admit_bytes[8];

  // The other unit counters, in the order of the model's counters
  mzp_stat_evt_t [3:0] stat_discard;
  mzp_stat_evt_t stat_pushout;
  mzp_stat_evt_t stat_desc_err;
  mzp_stat_evt_t stat_link_err;
  mzp_stat_evt_t stat_leak_desc;
  mzp_stat_evt_t stat_leak_chunk;
  mzp_stat_evt_t stat_drop_broken;
  mzp_stat_evt_t [12:0] stat_unit;
  longint stat_pkts[13];
  longint stat_bytes[13];

  // Counters that keep a register
  localparam logic [12:0] REG_COUNTED = 13'b0_0000_0000_0111;

  // Counters that the statistics engine takes as events
  localparam logic [12:0] EVT_COUNTED = 13'b1_1111_1111_1000;

  logic run = 1'b0;
  mzp_ram_ctl_t ram_ctl = '0;
  mzp_ram_err_t [NUM_RAMS-1:0] ram_err;
  logic init_done;
  mzp_csr_req_t csr_req = '0;
  mzp_csr_rsp_t csr_rsp;
  logic [NUM_IRQ-1:0] irq_evt;
  logic tbl_req_valid = 1'b0;
  logic tbl_req_ready;
  mzp_tbl_req_t tbl_req = '0;
  logic tbl_rsp_valid;
  mzp_tbl_rsp_t tbl_rsp;
  logic tbl_barrier_req = 1'b0;
  logic tbl_barrier_done;
  mzp_buf_status_t buf_status;
  logic enq_valid = 1'b0;
  logic enq_ready;
  mzp_enq_t enq = '0;
  logic line_deq_valid = 1'b0, fab_deq_valid = 1'b0;
  logic line_deq_ready, fab_deq_ready;
  mzp_deq_req_t line_deq = '0, fab_deq = '0;
  logic line_rsp_valid, fab_rsp_valid;
  mzp_deq_rsp_t line_rsp, fab_rsp;
  logic line_evt_valid, fab_evt_valid;
  logic line_evt_ready = 1'b1, fab_evt_ready = 1'b1;
  mzp_qevent_t line_evt, fab_evt;
  logic rel_valid;
  logic rel_ready = 1'b1;
  mzp_release_t rel;
  localparam int VOQ_W = $clog2(CFG.num_fab_ports * 8);
  localparam int BACKLOG_MAX = (1 << QM_BACKLOG_W) - 1;
  logic [QM_BACKLOG_LANES-1:0] backlog_valid;
  logic [QM_BACKLOG_LANES-1:0][VOQ_W-1:0] backlog_voq;
  logic [QM_BACKLOG_LANES-1:0][QM_BACKLOG_W-1:0] backlog_bytes;

  mzp_qm #(
      .CFG(CFG)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .run             (run),
      .ram_ctl         (ram_ctl),
      .ram_err         (ram_err),
      .init_done       (init_done),
      .csr_req         (csr_req),
      .csr_rsp         (csr_rsp),
      .irq_evt         (irq_evt),
      .tbl_req_valid   (tbl_req_valid),
      .tbl_req_ready   (tbl_req_ready),
      .tbl_req         (tbl_req),
      .tbl_rsp_valid   (tbl_rsp_valid),
      .tbl_rsp         (tbl_rsp),
      .tbl_barrier_req (tbl_barrier_req),
      .tbl_barrier_done(tbl_barrier_done),
      .buf_status      (buf_status),
      .enq_valid       (enq_valid),
      .enq_ready       (enq_ready),
      .enq             (enq),
      .line_deq_valid  (line_deq_valid),
      .line_deq_ready  (line_deq_ready),
      .line_deq        (line_deq),
      .line_rsp_valid  (line_rsp_valid),
      .line_rsp        (line_rsp),
      .line_evt_valid  (line_evt_valid),
      .line_evt_ready  (line_evt_ready),
      .line_evt        (line_evt),
      .fab_deq_valid   (fab_deq_valid),
      .fab_deq_ready   (fab_deq_ready),
      .fab_deq         (fab_deq),
      .fab_rsp_valid   (fab_rsp_valid),
      .fab_rsp         (fab_rsp),
      .fab_evt_valid   (fab_evt_valid),
      .fab_evt_ready   (fab_evt_ready),
      .fab_evt         (fab_evt),
      .backlog_valid   (backlog_valid),
      .backlog_voq     (backlog_voq),
      .backlog_bytes   (backlog_bytes),
      .rel_valid       (rel_valid),
      .rel_ready       (rel_ready),
      .rel             (rel),
      .stat_admit      (stat_admit),
      .stat_discard    (stat_discard),
      .stat_pushout    (stat_pushout),
      .stat_desc_err   (stat_desc_err),
      .stat_link_err   (stat_link_err),
      .stat_leak_desc  (stat_leak_desc),
      .stat_leak_chunk (stat_leak_chunk),
      .stat_drop_broken(stat_drop_broken)
  );

  always_comb begin
    stat_unit = '0;
    for (int k = 0; k < 4; k++) stat_unit[3+k] = stat_discard[k];
    stat_unit[7]  = stat_pushout;
    stat_unit[8]  = stat_desc_err;
    stat_unit[9]  = stat_link_err;
    stat_unit[10] = stat_leak_desc;
    stat_unit[11] = stat_leak_chunk;
    stat_unit[12] = stat_drop_broken;
  end

  // Add them up
  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (stat_admit_pkts[c]) stat_admit_pkts[c] = 0;
      foreach (stat_admit_bytes[c]) stat_admit_bytes[c] = 0;
      foreach (stat_pkts[i]) stat_pkts[i] = 0;
      foreach (stat_bytes[i]) stat_bytes[i] = 0;
    end else begin
      foreach (stat_pkts[i]) stat_pkts[i] += stat_unit[i].packets;
      foreach (stat_bytes[i]) stat_bytes[i] += stat_unit[i].bytes;
      foreach (stat_admit_pkts[c]) stat_admit_pkts[c] += stat_admit[c].packets;
      foreach (stat_admit_bytes[c]) stat_admit_bytes[c] += stat_admit[c].bytes;
    end
  end

  always #5 clk = ~clk;

  qm_model model;
  string test_name;
  longint cycle = 0;
  int fails = 0;
  int checks = 0;

  // Traffic settings of the running phase
  int enq_rate = 0;
  int line_rate = 0;
  int fab_rate = 0;
  int evt_ready_rate = 100;
  int rel_ready_rate = 100;
  int max_len = MAX_PKT_BYTES;
  int hit_rate = 90;
  mzp_qid_t enq_set[$];
  mzp_qid_t line_set[$];
  mzp_qid_t fab_set[$];
  int chunk_free0 = 30000;
  int chunk_free1 = 30000;
  int chunk_reserve0 = 0;
  int chunk_reserve1 = 0;
  int serial = 0;

  // Arrivals of a directed test, offered ahead of the random ones
  mzp_enq_t enq_script[$];

  // Cycle-by-cycle requests of a directed test, taken ahead of the scripts. An entry of -1, or
  // one with valid clear, is an idle cycle.
  typedef struct {
    bit valid;
    mzp_enq_t enq;
  } planned_enq_t;
  planned_enq_t enq_plan[$];
  int line_plan[$];
  int fab_plan[$];

  // Accept cycles of the requests made while a directed case is logged
  bit case_log = 0;
  int case_queue = -1;
  longint case_enq_cycles[$];
  longint case_deq_cycles[$];

  // Handshake bookkeeping
  bit enq_fired, line_fired, fab_fired, tbl_fired;
  longint enq_accepts = 0;
  longint deq_accepts = 0;
  longint drop_slots = 0;
  longint busy_cycles = 0;
  longint enq_stalls = 0;

  // Output FIFO sizes from the specification, and the fill seen
  localparam int LINE_EVT_ENTRIES = 32;
  localparam int FAB_EVT_ENTRIES = 16;
  localparam int REL_ENTRIES = 16;
  int line_evt_peak = 0;
  int fab_evt_peak = 0;
  int rel_peak = 0;
  int corr_reports = 0;
  int uncorr_reports = 0;
  int qm_err_irqs = 0;

  assign buf_status = '{free_chan1: 17'(chunk_free1), free_chan0: 17'(chunk_free0)};

  function automatic void fail(string msg);
    fails++;
    $error("%s", msg);
  endfunction

  // Build one random descriptor with a serial number in its flow fields
  function automatic mzp_desc_t make_desc();
    mzp_desc_t d;
    int len;
    d = '0;
    len = 40 + ($urandom % (max_len - 39));
    d.len = LEN_W'(len);
    d.nchunks = NCHUNK_W'((len + IH_BYTES + CHUNK_BYTES - 1) / CHUNK_BYTES);
    d.head = CHUNK_W'($urandom);
    d.flow_id = FLOW_W'(serial);
    d.flow_hash = HASH_W'(serial >> FLOW_W);
    d.cls = CLASS_W'($urandom);
    d.out_if = IF_W'($urandom);
    d.out_port = PORT_W'($urandom);
    d.flags = 5'($urandom);
    serial++;
    return d;
  endfunction

  // Build a descriptor of the given length
  function automatic mzp_desc_t sized_desc(int len);
    mzp_desc_t d;
    d = make_desc();
    d.len = LEN_W'(len);
    d.nchunks = NCHUNK_W'((len + IH_BYTES + CHUNK_BYTES - 1) / CHUNK_BYTES);
    return d;
  endfunction

  // Pick a queue, usually one the model holds packets in
  function automatic mzp_qid_t pick(ref mzp_qid_t set[$]);
    mzp_qid_t busy[$];
    foreach (set[i]) if (model.qs[model.flat(set[i])].size() != 0) busy.push_back(set[i]);
    if (busy.size() != 0 && ($urandom % 100) < hit_rate) return busy[$urandom%busy.size()];
    return set[$urandom%set.size()];
  endfunction

  // Drive requests between edges
  always @(negedge clk) begin
    planned_enq_t planned;
    int planned_q;
    if (enq_fired || !enq_valid) begin
      enq_valid = 1'b0;
      if (run && enq_plan.size() != 0) begin
        planned = enq_plan.pop_front();
        if (planned.valid) enq = planned.enq;
        enq_valid = planned.valid;
      end else if (run && enq_script.size() != 0) begin
        enq = enq_script.pop_front();
        enq_valid = 1'b1;
      end else if (run && enq_set.size() != 0 && ($urandom % 100) < enq_rate) begin
        enq.qid   = enq_set[$urandom%enq_set.size()];
        enq.desc  = make_desc();
        enq_valid = 1'b1;
      end
    end
    if (line_fired || !line_deq_valid) begin
      line_deq_valid = 1'b0;
      if (run && line_plan.size() != 0) begin
        planned_q = line_plan.pop_front();
        if (planned_q >= 0) line_deq.qid = model.qid_of(planned_q);
        line_deq_valid = planned_q >= 0;
      end else if (run && line_set.size() != 0 && ($urandom % 100) < line_rate) begin
        line_deq.qid   = pick(line_set);
        line_deq_valid = 1'b1;
      end
    end
    if (fab_fired || !fab_deq_valid) begin
      fab_deq_valid = 1'b0;
      if (run && fab_plan.size() != 0) begin
        planned_q = fab_plan.pop_front();
        if (planned_q >= 0) fab_deq.qid = model.qid_of(planned_q);
        fab_deq_valid = planned_q >= 0;
      end else if (run && fab_set.size() != 0 && ($urandom % 100) < fab_rate) begin
        fab_deq.qid   = pick(fab_set);
        fab_deq_valid = 1'b1;
      end
    end
    line_evt_ready = ($urandom % 100) < evt_ready_rate;
    fab_evt_ready = ($urandom % 100) < evt_ready_rate;
    rel_ready = ($urandom % 100) < rel_ready_rate;
    enq_fired = 0;
    line_fired = 0;
    fab_fired = 0;
    tbl_fired = 0;
  end

  // Monitor the slots and feed the model
  always @(posedge clk) begin
    int d_kind, e_kind, flush_due;
    mzp_qid_t d_qid;
    bit chunk_ok;
    if (rst_n) begin
      cycle++;
      d_kind = SLOT_NONE;
      d_qid  = '0;
      e_kind = SLOT_NONE;
      if (line_deq_valid && line_deq_ready) begin
        d_kind = SLOT_LINE;
        d_qid = line_deq.qid;
        line_fired = 1;
      end
      if (fab_deq_valid && fab_deq_ready) begin
        if (d_kind != SLOT_NONE) fail("two dequeues accepted in one cycle");
        d_kind = SLOT_FAB;
        d_qid = fab_deq.qid;
        fab_fired = 1;
      end
      if (enq_valid && enq_ready) begin
        e_kind = SLOT_ENQ;
        enq_fired = 1;
        enq_accepts++;
      end
      if (tbl_req_valid && tbl_req_ready) begin
        if (e_kind != SLOT_NONE) fail("enqueue and table access accepted in one cycle");
        e_kind = SLOT_TBL;
        tbl_fired = 1;
      end
      if (d_kind != SLOT_NONE) deq_accepts++;
      if (case_log && d_kind != SLOT_NONE && model.flat(d_qid) == case_queue)
        case_deq_cycles.push_back(cycle);
      if (case_log && e_kind == SLOT_ENQ && model.flat(enq.qid) == case_queue)
        case_enq_cycles.push_back(cycle);
      if (model.drop_at.exists(cycle)) drop_slots++;
      if (enq_valid && (line_deq_valid || fab_deq_valid)) busy_cycles++;
      if (enq_valid && !enq_ready) enq_stalls++;
      chunk_ok  = (chunk_free0 >= chunk_reserve0) && (chunk_free1 >= chunk_reserve1);
      flush_due = model.flush_next;
      model.step(cycle, d_kind, d_qid, e_kind, enq, chunk_ok, tbl_req);
      if (d_kind != SLOT_NONE) note_backlog(model.flat(d_qid));
      if (e_kind == SLOT_ENQ) note_backlog(model.flat(enq.qid));
      if (flush_due >= 0) note_backlog(flush_due);
      check_outputs();
      check_backlog_reports();
    end
  end


  // Learn where each admitted descriptor was placed
  always @(posedge clk) begin
    if (rst_n && dut.u_pipe.u_mem.u_desc.wr_en) begin
      model.stored(int'(dut.u_pipe.u_mem.u_desc.wr_addr), dut.u_pipe.u_mem.u_desc.wr_data);
    end
    if (rst_n) begin
      for (int r = 0; r < NUM_RAMS; r++) begin
        if (ram_err[r].valid && ram_err[r].uncorr) uncorr_reports++;
        else if (ram_err[r].valid) corr_reports++;
      end
      if (irq_evt[IRQ_QM_ERR]) qm_err_irqs++;

      // Track the fill of the output FIFOs
      if (int'(dut.line_evt_count) > line_evt_peak) line_evt_peak = int'(dut.line_evt_count);
      if (int'(dut.fab_evt_count) > fab_evt_peak) fab_evt_peak = int'(dut.fab_evt_count);
      if (int'(dut.rel_count) > rel_peak) rel_peak = int'(dut.rel_count);
    end
  end

  // Byte backlogs as reported, and the model's recent totals of each VOQ
  int backlog_seen[int];
  int backlog_recent[int][$];
  int backlog_reports = 0;

  function automatic int saturated_bytes(int q);
    int bytes = model.bytes_of(q);
    return (bytes > BACKLOG_MAX) ? BACKLOG_MAX : bytes;
  endfunction

  // Keep the last totals of a VOQ that a slot changed, for reports still in the pipeline
  function automatic void note_backlog(int q);
    if (q >= model.flow_base) return;
    backlog_recent[q].push_back(saturated_bytes(q));
    if (backlog_recent[q].size() > 16) void'(backlog_recent[q].pop_front());
  endfunction

  // Check that every report is a total the model held in the last slots
  task automatic check_backlog_reports();
    int q;
    int found;
    for (int lane = 0; lane < QM_BACKLOG_LANES; lane++) begin
      if (backlog_valid[lane]) begin
        q = int'(backlog_voq[lane]);
        backlog_seen[q] = int'(backlog_bytes[lane]);
        backlog_reports++;
        checks++;
        found = 0;
        if (backlog_recent.exists(q)) begin
          for (int i = 0; i < backlog_recent[q].size(); i++) begin
            if (backlog_recent[q][i] == backlog_seen[q]) found = 1;
          end
        end
        if (!found)
          fail($sformatf(
               "VOQ %0d reported %0d bytes, which the model never held lately", q, backlog_seen[q]
               ));
      end
    end
  endtask

  // Compare the last report of every VOQ with the model once the pipeline is empty
  task automatic check_backlog_totals();
    int seen;
    int nonzero;
    nonzero = 0;
    for (int q = 0; q < model.flow_base; q++) begin
      seen = backlog_seen.exists(q) ? backlog_seen[q] : 0;
      checks++;
      if (seen != 0) nonzero++;
      if (seen != saturated_bytes(q))
        fail($sformatf("VOQ %0d backlog reported %0d, expected %0d", q, seen, saturated_bytes(q)));
    end
    $display("tb_qm: VOQ backlogs match the model, %0d reports, %0d VOQs backlogged",
             backlog_reports, nonzero);
  endtask

  // Compare every output with the model
  task automatic check_outputs();
    if (line_evt_valid && line_evt_ready) check_evt(0, line_evt);
    if (fab_evt_valid && fab_evt_ready) check_evt(1, fab_evt);
    if (line_rsp_valid) check_rsp(0, line_rsp);
    if (fab_rsp_valid) check_rsp(1, fab_rsp);
    if (rel_valid && rel_ready) begin
      checks++;
      if (model.exp_rel.size() == 0) fail($sformatf("unexpected release %p", rel));
      else if (model.exp_rel[0] != rel)
        fail($sformatf("release %p, expected %p", rel, model.exp_rel[0]));
      if (model.exp_rel.size() != 0) void'(model.exp_rel.pop_front());
    end
    if (tbl_rsp_valid) begin
      checks++;
      if (model.exp_tbl.size() == 0) fail("unexpected table response");
      else if (model.exp_tbl[0] != tbl_rsp)
        fail($sformatf("table response %h, expected %h", tbl_rsp, model.exp_tbl[0]));
      if (model.exp_tbl.size() != 0) void'(model.exp_tbl.pop_front());
    end
  endtask

  task automatic check_rsp(int port, mzp_deq_rsp_t rsp);
    checks++;
    if (model.exp_rsp[port].size() == 0) begin
      fail($sformatf("unexpected response on port %0d: %p", port, rsp));
      return;
    end
    if (model.exp_rsp[port][0] != rsp)
      fail($sformatf(
           "cycle %0d port %0d response %p, expected %p", cycle, port, rsp, model.exp_rsp[port][0]
           ));
    void'(model.exp_rsp[port].pop_front());
    if (rsp.qid.kind == QK_FLOW) held_after_rsp(rsp, model.exp_rsp_view[port][0]);
    void'(model.exp_rsp_view[port].pop_front());
  endtask

  task automatic check_evt(int port, mzp_qevent_t evt);
    checks++;
    if (model.exp_evt[port].size() == 0) begin
      fail($sformatf("unexpected event on port %0d: %p", port, evt));
      return;
    end
    if (model.exp_evt[port][0] != evt)
      fail($sformatf(
           "cycle %0d port %0d event %p, expected %p", cycle, port, evt, model.exp_evt[port][0]));
    void'(model.exp_evt[port].pop_front());
    if (evt.qid.kind == QK_FLOW) held_after_evt(evt, model.exp_evt_view[port][0]);
    void'(model.exp_evt_view[port].pop_front());
  endtask

  // Lengths held for each reserved flow by a line scheduler that takes the events and responses
  // in the order they come out, the event first in a shared cycle
  int held[int][$];
  longint held_checks = 0;
  longint ahead_seen = 0;
  longint join_seen = 0;

  function automatic string held_text(int q);
    string text = "";
    foreach (held[q][i]) text = {text, $sformatf(" %0d", held[q][i])};
    return text;
  endfunction

  // Compare the held lengths with those of the queue after the slot that sent the output
  task automatic compare_held(int q, qm_view_t view, string what);
    bit same;
    same = (held[q].size() == view.n);
    for (int i = 0; same && i < view.n; i++) same = (held[q][i] == view.len[i]);
    held_checks++;
    if (!same)
      fail($sformatf(
           "cycle %0d flow queue %0d after %s holds lengths%s, expected %0d: %0d %0d %0d",
           cycle,
           q,
           what,
           held_text(
               q
           ),
           view.n,
           view.len[0],
           view.len[1],
           view.len[2]
           ));
  endtask

  task automatic held_after_evt(mzp_qevent_t evt, qm_view_t view);
    int q;
    q = model.flat(evt.qid);
    if (!evt.nonempty) begin
      held[q].delete();
    end else if (!evt.join_valid) begin
      held[q] = '{int'(evt.head_len)};
    end else begin
      join_seen++;
      if (held[q].size() == 0 || held[q].size() >= LEN_AHEAD || held[q][0] != int'(evt.head_len))
        fail($sformatf(
             "cycle %0d flow queue %0d join of %0d behind head %0d, held lengths%s",
             cycle,
             q,
             evt.join_len,
             evt.head_len,
             held_text(
                 q
             )
             ));
      held[q].push_back(int'(evt.join_len));
    end
    compare_held(q, view, "an event");
  endtask

  task automatic held_after_rsp(mzp_deq_rsp_t rsp, qm_view_t view);
    int q;
    q = model.flat(rsp.qid);
    if (!rsp.err && held[q].size() != 0 && held[q][0] != int'(rsp.desc.len))
      fail($sformatf(
           "cycle %0d flow queue %0d returned a packet of %0d bytes, held lengths%s",
           cycle,
           q,
           rsp.desc.len,
           held_text(
               q
           )
           ));
    if (!rsp.next_valid) begin
      held[q].delete();
    end else begin
      if (held[q].size() != 0) void'(held[q].pop_front());
      if (rsp.ahead_valid) begin
        ahead_seen++;
        held[q].push_back(int'(rsp.ahead_len));
      end
    end
    compare_held(q, view, "a response");
  endtask

  // Register and table access
  task automatic csr_write(logic [11:0] offset, logic [31:0] data);
    @(negedge clk);
    csr_req = '{valid: 1'b1, we: 1'b1, addr: {CSR_BLK_QM, offset}, wdata: data};
    @(negedge clk);
    csr_req = '0;
    while (!csr_rsp.ack) @(negedge clk);
    if (csr_rsp.err) fail($sformatf("register write %h refused", offset));
  endtask

  task automatic csr_read(logic [11:0] offset, output logic [31:0] data, input bit want_err = 1'b0);
    @(negedge clk);
    csr_req = '{valid: 1'b1, we: 1'b0, addr: {CSR_BLK_QM, offset}, wdata: '0};
    @(negedge clk);
    csr_req = '0;
    while (!csr_rsp.ack) @(negedge clk);
    if (csr_rsp.err && !want_err) fail($sformatf("register read %h refused", offset));
    if (!csr_rsp.err && want_err) fail($sformatf("register read %h answered without err", offset));
    data = csr_rsp.rdata;
  endtask

  task automatic tbl_access(bit we, int q, logic [31:0] word0);
    @(negedge clk);
    tbl_req = '0;
    tbl_req.we = we;
    tbl_req.table_id = TBL_QM_QCFG;
    tbl_req.addr = TBL_ADDR_W'(q);
    tbl_req.wdata[31:0] = word0;
    tbl_req_valid = 1'b1;
    @(posedge clk);
    while (!tbl_req_ready) @(posedge clk);
    @(negedge clk);
    tbl_req_valid = 1'b0;
  endtask

  // Set a queue's packet limit and admission class
  task automatic queue_config(mzp_qid_t qid, int limit, int aclass);
    tbl_access(1'b1, model.flat(qid), 32'(limit) | (32'(aclass) << 24));
  endtask

  // Inject an error into a RAM word while traffic is held
  task automatic inject(int ram, int addr, bit two);
    int width;
    case (ram)
      RAM_DESC: width = DESC_DATA_W;
      RAM_EREC: width = $bits(mzp_qm_erec_t);
      RAM_DREC: width = $bits(mzp_qm_drec_t);
      RAM_BE:   width = $bits(mzp_qm_be_t);
      default:  width = LINK_DATA_W;
    endcase
    @(negedge clk);
    ram_ctl.inj_valid = 1'b1;
    ram_ctl.inj_ram   = 8'(ram);
    ram_ctl.inj_addr  = 24'(addr);
    ram_ctl.inj_bit0  = 10'($urandom % width);
    ram_ctl.inj_bit1  = 10'((int'(ram_ctl.inj_bit0) + 1 + $urandom % (width - 1)) % width);
    ram_ctl.inj_two   = two;
    @(negedge clk);
    ram_ctl.inj_valid = 1'b0;
    repeat (6) @(negedge clk);

    // Let every copy of a queue state word finish its registered read and write
    if (ram >= RAM_EREC) repeat (4) @(negedge clk);
  endtask

  function automatic mzp_qid_t qid(mzp_qkind_e kind, int index);
    return '{kind: kind, index: QIDX_W'(index)};
  endfunction

  // Stop new requests and let the pipeline empty
  task automatic hold();
    int saved_enq, saved_line, saved_fab;
    enq_rate  = 0;
    line_rate = 0;
    fab_rate  = 0;
    while (enq_valid || line_deq_valid || fab_deq_valid) @(negedge clk);
    repeat (8) @(negedge clk);
  endtask

  // Wait until the scripted arrivals are accepted
  task automatic wait_script();
    while (enq_script.size() != 0 || enq_valid) @(negedge clk);
  endtask

  task automatic set_rates(int enq_pct, int line_pct, int fab_pct);
    enq_rate  = enq_pct;
    line_rate = line_pct;
    fab_rate  = fab_pct;
  endtask

  // Dequeue until the model holds nothing, then wait for the outputs
  task automatic drain();
    int guard;
    hold();
    repeat (8) @(negedge clk);
    check_backlog_totals();
    set_rates(0, 100, 100);
    hit_rate = 100;
    evt_ready_rate = 100;
    rel_ready_rate = 100;
    guard = 0;
    while (model.total_queued() != 0 && guard < 200000) begin
      if (guard % 64 == 0) begin
        line_set.delete();
        fab_set.delete();
        foreach (model.qs[q]) begin
          if (model.qs[q].size() != 0) begin
            if (q < model.flow_base) fab_set.push_back(model.qid_of(q));
            else line_set.push_back(model.qid_of(q));
          end
        end
        if (line_set.size() == 0) line_set.push_back(qid(QK_PROC, 0));
        if (fab_set.size() == 0) fab_set.push_back(qid(QK_VOQ, 0));
      end
      @(negedge clk);
      guard++;
    end
    hold();
    repeat (40) @(negedge clk);
    if (model.total_queued() != 0) fail("queues did not drain");
  endtask

  // Compare counters and occupancy with the model
  task automatic final_checks();
    logic [31:0] value;
    for (int c = 0; c < 8; c++) begin
      checks++;
      if (stat_admit_pkts[c] != model.admit_pkts[c] || stat_admit_bytes[c] != model.admit_bytes[c])
        fail($sformatf(
             "class %0d discard events add up to %0d packets, %0d bytes, expected %0d, %0d",
             c,
             stat_admit_pkts[c],
             stat_admit_bytes[c],
             model.admit_pkts[c],
             model.admit_bytes[c]
             ));
    end
    $display("tb_qm: discards %0d (%0d bytes), push-outs %0d (%0d bytes) reported",
             stat_pkts[3] + stat_pkts[4] + stat_pkts[5] + stat_pkts[6],
             stat_bytes[3] + stat_bytes[4] + stat_bytes[5] + stat_bytes[6], stat_pkts[7],
             stat_bytes[7]);
    for (int i = 0; i < NUM_CNT; i++) begin
      if (REG_COUNTED[i]) begin
        csr_read(12'h080 + 12'(4 * i), value);
        checks++;
        if (value != 32'(model.cnt[i]))
          fail($sformatf("counter %0d reads %0d, expected %0d", i, value, model.cnt[i]));
      end else begin
        csr_read(12'h080 + 12'(4 * i), value, 1'b1);
        checks++;
      end
      if (!EVT_COUNTED[i]) continue;
      checks++;
      if (stat_pkts[i] != model.cnt[i] || stat_bytes[i] != model.cnt_bytes[i])
        fail($sformatf(
             "counter %0d events add up to %0d, %0d bytes, expected %0d, %0d bytes",
             i,
             stat_pkts[i],
             stat_bytes[i],
             model.cnt[i],
             model.cnt_bytes[i]
             ));
    end
    csr_read(12'h060, value);
    checks++;
    if (int'(value) != model.free_desc())
      fail($sformatf("free descriptors %0d, expected %0d", value, model.free_desc()));
    csr_read(12'h064, value);
    checks++;
    if (int'(value) != model.queued)
      fail($sformatf("queued %0d, expected %0d", value, model.queued));
    csr_read(12'h068, value);
    checks++;
    if (int'(value) != model.leaked)
      fail($sformatf("leaked %0d, expected %0d", value, model.leaked));
    for (int c = 0; c < 8; c++) begin
      csr_read(12'h040 + 12'(4 * c), value);
      checks++;
      if (int'(value) != model.class_occ[c])
        fail($sformatf("class %0d occupancy %0d, expected %0d", c, value, model.class_occ[c]));
    end
    for (int p = 0; p < 2; p++) begin
      if (model.exp_rsp[p].size() != 0)
        fail($sformatf("%0d responses missing", model.exp_rsp[p].size()));
      if (model.exp_evt[p].size() != 0)
        fail($sformatf("%0d events missing", model.exp_evt[p].size()));
    end
    if (model.exp_rel.size() != 0) fail($sformatf("%0d releases missing", model.exp_rel.size()));
    if (model.exp_tbl.size() != 0) fail("table responses missing");
    if (model.errors != 0) fail("the model found slot errors");
    check_backlog_totals();
    $display("tb_qm: FIFO peaks %0d line events, %0d fabric events, %0d releases", line_evt_peak,
             fab_evt_peak, rel_peak);
    if (line_evt_peak > LINE_EVT_ENTRIES || fab_evt_peak > FAB_EVT_ENTRIES ||
        rel_peak > REL_ENTRIES)
      fail("an output FIFO held more entries than it has");
  endtask

  // Reset, initialize and start
  task automatic bring_up();
    logic [31:0] value;
    rst_n = 1'b0;
    run = 1'b0;
    csr_req = '0;
    repeat (3) @(negedge clk);

    // Read the status in the first cycle after reset
    rst_n = 1'b1;
    model.reset();
    held.delete();
    backlog_seen.delete();
    backlog_recent.delete();
    csr_req = '{valid: 1'b1, we: 1'b0, addr: {CSR_BLK_QM, 12'h000}, wdata: '0};
    @(negedge clk);
    csr_req = '0;
    while (!csr_rsp.ack) @(negedge clk);
    if (csr_rsp.err || csr_rsp.rdata[0]) fail("status read after reset is wrong");
    @(negedge clk);
    ram_ctl.init_start = 1'b1;
    @(negedge clk);
    ram_ctl.init_start = 1'b0;
    while (!init_done) @(negedge clk);
    csr_read(12'h000, value);
    if (!value[0]) fail("status does not show initialization done");
    run = 1'b1;
    @(negedge clk);
  endtask

  // Queue sets used by the tests
  task automatic mixed_sets(int spread);
    enq_set.delete();
    line_set.delete();
    fab_set.delete();
    for (int i = 0; i < spread; i++) begin
      mzp_qid_t v, f, b, p;
      v = qid(QK_VOQ, (i * 5) % (CFG.num_fab_ports * 8));
      f = qid(QK_FLOW, (i * 37) % CFG.num_flows);
      b = qid(QK_BE, (i * 3) % (CFG.num_if * 4));
      p = qid(QK_PROC, i % CFG.num_proc_queues);
      enq_set.push_back(v);
      enq_set.push_back(f);
      enq_set.push_back(b);
      enq_set.push_back(p);
      fab_set.push_back(v);
      line_set.push_back(f);
      line_set.push_back(b);
      line_set.push_back(p);
    end
  endtask

  task automatic run_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  // -------------------------------------------------------------------------
  // Tests

  task automatic test_random();
    mixed_sets(6);
    for (int phase = 0; phase < 4; phase++) begin
      $display("random: phase %0d at cycle %0d", phase, cycle);
      evt_ready_rate = (phase == 2) ? 40 : 100;
      rel_ready_rate = (phase == 2) ? 50 : 100;
      hit_rate = 70 + phase * 10;
      set_rates(60 + phase * 10, 40 + phase * 10, 40 + phase * 10);
      run_cycles(1500);
    end
  endtask

  task automatic test_samequeue();
    mzp_qid_t q0, q1;
    q0 = qid(QK_FLOW, 3);
    q1 = qid(QK_VOQ, 2);
    max_len = 600;
    hit_rate = 100;

    // One queue enqueued and dequeued every cycle, from empty
    $display("samequeue: one queue, both slots every cycle");
    enq_set  = '{q0};
    line_set = '{q0};
    fab_set.delete();
    set_rates(100, 100, 0);
    run_cycles(800);

    // Dequeue faster than arrivals, so the queue keeps emptying
    $display("samequeue: dequeues of an emptying queue");
    set_rates(50, 100, 0);
    hit_rate = 0;
    run_cycles(800);

    // Build a backlog, then drain it back to back
    $display("samequeue: backlog and back-to-back dequeues");
    hit_rate = 100;
    set_rates(100, 0, 0);
    run_cycles(300);
    set_rates(0, 100, 0);
    run_cycles(400);

    // Two queues on both ports
    $display("samequeue: two queues, both schedulers");
    enq_set = '{q0, q1};
    fab_set = '{q1};
    set_rates(100, 100, 100);
    run_cycles(1500);
  endtask

  // Covered spacings from the first arrival to the first dequeue, per queue kind, fill and
  // burst pattern
  localparam int GAP_MAX = 8;
  localparam int PATTERNS = 3;
  bit gap_seen[2][3][PATTERNS][2*GAP_MAX+1];

  // Spacings accepted on a reserved flow, which the join hold can delay, per fill and pattern
  localparam int FLOW_FILLS = 5;
  localparam int HOLD_CYCLES = 3;
  bit flow_gap_seen[FLOW_FILLS][PATTERNS][2*GAP_MAX+1];

  // One case: a queue holding fill packets takes arrivals and a burst of dequeues that starts
  // offset cycles after the first arrival (before it when negative). Pattern 0 runs the burst
  // back to back, pattern 1 leaves one idle cycle after the first dequeue, and pattern 2 also
  // fills every other cycle of the window with an arrival to and a dequeue from a neighbour
  // queue that shares the interface or fabric port.
  task automatic gap_case(mzp_qid_t q, mzp_qid_t neighbour, int kind, int fill, int arrivals,
                          int offset, int pattern);
    planned_enq_t arrival;
    int fq, fn, deqs, enq_start, deq_start, length, fails_before, spacing, split;
    int deq_at[$];
    bit deq_planned, arrival_planned;
    fq = model.flat(q);
    fn = model.flat(neighbour);
    split = (pattern == 1);
    fails_before = fails;

    // Fill the queue
    for (int i = 0; i < fill; i++) begin
      arrival.valid = 1'b1;
      arrival.enq.qid = q;
      arrival.enq.desc = sized_desc(40 + $urandom % 600);
      enq_plan.push_back(arrival);
    end
    while (enq_plan.size() != 0) @(negedge clk);
    hold();
    checks++;
    if (model.qs[fq].size() != fill)
      fail(
          $sformatf(
          "queue %0d holds %0d packets before the case, expected %0d", fq, model.qs[fq].size(), fill
          ));

    // Plan the arrivals and the dequeues cycle by cycle. A burst that starts early runs on
    // past the arrivals, so that it ends with the queue empty.
    deqs = fill + arrivals + 1 + ((offset < 0) ? -offset : 0);
    enq_start = (offset < 0) ? -offset : 0;
    deq_start = (offset < 0) ? 0 : offset;
    for (int i = 0; i < deqs; i++) deq_at.push_back(deq_start + i + ((split && i > 0) ? 1 : 0));
    length = deq_at[$] + 1;
    if (enq_start + arrivals > length) length = enq_start + arrivals;
    case_enq_cycles.delete();
    case_deq_cycles.delete();
    case_queue = fq;
    case_log   = 1;
    for (int t = 0; t < length; t++) begin
      arrival_planned = (t >= enq_start) && (t < enq_start + arrivals);
      arrival.valid = arrival_planned || (pattern == 2 && t % 2 == 0);
      arrival.enq.qid = arrival_planned ? q : neighbour;
      arrival.enq.desc = sized_desc(40 + $urandom % 600);
      enq_plan.push_back(arrival);
      deq_planned = 0;
      foreach (deq_at[i]) if (deq_at[i] == t) deq_planned = 1;
      if (kind != 1) line_plan.push_back(deq_planned ? fq : (pattern == 2 && t % 2 == 1) ? fn : -1);
      else fab_plan.push_back(deq_planned ? fq : (pattern == 2 && t % 2 == 1) ? fn : -1);
    end
    while (enq_plan.size() != 0 || line_plan.size() != 0 || fab_plan.size() != 0) @(negedge clk);
    hold();
    case_log = 0;

    // Empty the neighbour slowly
    for (int i = model.qs[fn].size(); i > 0; i--) begin
      if (kind != 1) line_plan = {line_plan, fn, -1, -1, -1};
      else fab_plan = {fab_plan, fn, -1, -1, -1};
    end
    while (line_plan.size() != 0 || fab_plan.size() != 0) @(negedge clk);
    hold();

    // Record the spacing the unit accepted, and whether the burst stayed as planned
    spacing = int'(case_deq_cycles[0] - case_enq_cycles[0]);
    if (kind == 2) begin
      // A flow's dequeue waits out the arrivals to it, so the burst may stretch
      if (case_enq_cycles.size() == arrivals && case_deq_cycles.size() == deqs &&
          spacing >= -GAP_MAX && spacing <= GAP_MAX)
        flow_gap_seen[fill][pattern][spacing+GAP_MAX] = 1;
      foreach (case_deq_cycles[d]) begin
        foreach (case_enq_cycles[e]) begin
          checks++;
          if (case_deq_cycles[d] > case_enq_cycles[e] &&
              case_deq_cycles[d] - case_enq_cycles[e] <= HOLD_CYCLES)
            fail($sformatf(
                 "flow queue %0d dequeued %0d cycles after an arrival to it",
                 fq,
                 case_deq_cycles[d] - case_enq_cycles[e]
                 ));
        end
      end
    end else if (case_enq_cycles.size() == arrivals && case_deq_cycles.size() == deqs &&
                 spacing >= -GAP_MAX && spacing <= GAP_MAX &&
                 case_deq_cycles[deqs-1] - case_deq_cycles[0] == deqs - 1 + split) begin
      gap_seen[kind][fill][pattern][spacing+GAP_MAX] = 1;
    end
    checks++;
    if (model.qs[fq].size() != 0 || model.qs[fn].size() != 0)
      fail($sformatf("queue %0d or %0d not empty after the case", fq, fn));
    if (fails != fails_before)
      $display(
          "samequeue_gap: FAILED queue %0d, %0d queued, %0d arrivals, spacing %0d, pattern %0d",
          fq,
          fill,
          arrivals,
          spacing,
          pattern
      );
  endtask

  task automatic test_samequeue_gap();
    mzp_qid_t queue[2];
    mzp_qid_t neighbour[2];
    int cases;
    queue[0] = qid(QK_BE, 19 % (CFG.num_if * 4));
    neighbour[0] = qid(QK_BE, 18 % (CFG.num_if * 4));
    queue[1] = qid(QK_VOQ, 2);
    neighbour[1] = qid(QK_VOQ, 3);
    cases = 0;
    foreach (queue[kind]) begin
      if (kind == 0) $display("samequeue_gap: line best-effort queue %0d", model.flat(queue[kind]));
      else $display("samequeue_gap: VOQ %0d", model.flat(queue[kind]));
      for (int fill = 0; fill < 3; fill++) begin
        for (int offset = -GAP_MAX; offset <= GAP_MAX; offset++) begin
          for (int arrivals = 1; arrivals <= 2; arrivals++) begin
            for (int pattern = 0; pattern < PATTERNS; pattern++) begin
              gap_case(queue[kind], neighbour[kind], kind, fill, arrivals, offset, pattern);
              cases++;
            end
          end
        end
      end
    end

    // Every spacing must have been met as planned
    foreach (gap_seen[kind, fill, pattern, gap]) begin
      checks++;
      if (!gap_seen[kind][fill][pattern][gap])
        fail($sformatf(
             "spacing %0d with %0d queued, pattern %0d, never met on queue kind %0d",
             gap - GAP_MAX,
             fill,
             pattern,
             kind
             ));
    end
    $display("samequeue_gap: %0d cases, spacings %0d to %0d covered", cases, -GAP_MAX, GAP_MAX);
  endtask

  // Reserved flows: joins at every depth, dequeues against arrivals at every spacing, events held
  // back beside push-outs, and bad link words with an arrival in the slot after the flush
  task automatic test_flows();
    mzp_qid_t flow, neighbour;
    int cases, fq;
    longint joins0;
    flow = qid(QK_FLOW, 9 % CFG.num_flows);
    neighbour = qid(QK_BE, 18 % (CFG.num_if * 4));
    fq = model.flat(flow);

    // Arrivals into every depth and dequeue bursts at every spacing
    $display("flows: spacings on flow queue %0d", fq);
    cases = 0;
    for (int fill = 0; fill < FLOW_FILLS; fill++) begin
      for (int offset = -GAP_MAX; offset <= GAP_MAX; offset++) begin
        for (int arrivals = 1; arrivals <= 3; arrivals++) begin
          for (int pattern = 0; pattern < PATTERNS; pattern++) begin
            gap_case(flow, neighbour, 2, fill, arrivals, offset, pattern);
            cases++;
          end
        end
      end
    end
    foreach (flow_gap_seen[fill, pattern, gap]) begin
      int spacing;
      bit needed;
      spacing = gap - GAP_MAX;
      needed  = (spacing <= 0) || (spacing > HOLD_CYCLES && (fill == 0 || fill >= LEN_AHEAD));
      checks++;
      if (needed && !flow_gap_seen[fill][pattern][gap])
        fail($sformatf(
             "flow spacing %0d with %0d queued, pattern %0d, never met", spacing, fill, pattern));
    end
    $display("flows: %0d cases, %0d joins and %0d lengths ahead taken so far", cases, join_seen,
             ahead_seen);

    // Flows beside best-effort push-outs on the same interfaces, with events held back
    $display("flows: mixed traffic with push-out and held events");
    csr_write(12'h004, 40);
    model.be_limit = 40;
    max_len = 400;
    enq_set.delete();
    line_set.delete();
    fab_set.delete();
    for (int i = 0; i < 6; i++) begin
      enq_set.push_back(qid(QK_FLOW, (i * 3) % CFG.num_flows));
      line_set.push_back(qid(QK_FLOW, (i * 3) % CFG.num_flows));
    end
    for (int i = 0; i < 4; i++) begin
      enq_set.push_back(qid(QK_BE, i));
      line_set.push_back(qid(QK_BE, i));
    end
    hit_rate = 90;
    for (int phase = 0; phase < 4; phase++) begin
      evt_ready_rate = (phase % 2 == 1) ? 30 : 100;
      set_rates(50 + phase * 15, 60 + phase * 10, 0);
      run_cycles(1500);
    end
    hold();
    evt_ready_rate = 100;
    csr_write(12'h004, 'h1FFFF);
    model.be_limit = 'h1FFFF;
    if (model.cnt[C_PUSHOUT] == 0) fail("no push-out beside the flows");

    // A bad link word of the packet behind the head, found with four packets queued, then an
    // arrival and a dequeue in the slot after the flush, where the arrival would have joined
    $display("flows: bad link words with an arrival in the slot after the flush");
    flow = qid(QK_FLOW, 11 % CFG.num_flows);
    fq = model.flat(flow);
    joins0 = model.suppressed_joins;
    for (int round = 0; round < 6; round++) begin
      planned_enq_t arrival;
      longint links;
      int fill;
      fill = 4 + round % 2;
      for (int i = 0; i < fill; i++) begin
        arrival.valid = 1'b1;
        arrival.enq.qid = flow;
        arrival.enq.desc = sized_desc(40 + $urandom % 600);
        enq_plan.push_back(arrival);
      end
      while (enq_plan.size() != 0) @(negedge clk);
      hold();
      if (model.qs[fq].size() != fill || model.qs[fq][1].idx < 0) begin
        fail($sformatf(
             "flow queue %0d holds %0d packets, expected %0d", fq, model.qs[fq].size(), fill));
        break;
      end
      links = model.cnt[C_LINK_ERR];
      inject(RAM_LINK, model.qs[fq][1].idx, 1'b1);
      model.mark_bad(model.qs[fq][1].idx, 1'b1);
      arrival.valid = 1'b0;
      enq_plan.push_back(arrival);
      arrival.valid = 1'b1;
      arrival.enq.qid = flow;
      arrival.enq.desc = sized_desc(40 + $urandom % 600);
      enq_plan.push_back(arrival);
      line_plan = {fq, fq, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, fq, fq};
      while (enq_plan.size() != 0 || line_plan.size() != 0) @(negedge clk);
      hold();
      checks++;
      if (model.cnt[C_LINK_ERR] != links + 1)
        fail($sformatf(
             "round %0d: the bad link word flushed %0d queues", round, model.cnt[C_LINK_ERR] - links
             ));
      for (int i = model.qs[fq].size(); i > 0; i--) line_plan = {line_plan, fq, -1, -1, -1};
      while (line_plan.size() != 0) @(negedge clk);
      hold();
    end
    $display("flows: %0d joins withheld from flushed queues", model.suppressed_joins - joins0);
    if (model.suppressed_joins == joins0) fail("no arrival met a flush where it would have joined");
    if (join_seen == 0 || ahead_seen == 0) fail("no join or no length ahead was taken");
    $display("flows: %0d joins, %0d lengths ahead, %0d held-length checks", join_seen, ahead_seen,
             held_checks);
  endtask

  task automatic test_limits();
    mzp_qid_t qa, qb, qc;
    logic [31:0] value;
    qa = qid(QK_FLOW, 10);
    qb = qid(QK_PROC, 5);
    qc = qid(QK_VOQ, 7);
    max_len = 1500;

    // Per-queue packet limit
    $display("limits: packet limit of a queue");
    queue_config(qa, 5, 1);
    queue_config(qb, 0, 2);
    queue_config(qc, 0, 2);
    tbl_access(1'b0, model.flat(qa), '0);
    enq_set  = '{qa};
    line_set = '{qa};
    set_rates(100, 0, 0);
    run_cycles(40);
    set_rates(100, 30, 0);
    run_cycles(400);
    tbl_access(1'b0, model.flat(qa), '0);

    // Class chunk limit shared by two queues
    $display("limits: class chunk limit");
    hold();
    csr_write(12'h020 + 12'(4 * 2), 60);
    model.class_limit[2] = 60;
    enq_set = '{qb, qc};
    line_set = '{qb};
    fab_set = '{qc};
    set_rates(100, 20, 20);
    run_cycles(600);
    tbl_access(1'b0, model.flat(qb), '0);
    hold();
    csr_write(12'h020 + 12'(4 * 2), 'h1FFFF);
    model.class_limit[2] = 'h1FFFF;

    // Chunk reserves against the buffer status
    $display("limits: per-channel chunk reserves");
    csr_write(12'h00C, 100);
    csr_write(12'h010, 200);
    chunk_reserve0 = 100;
    chunk_reserve1 = 200;
    enq_set = '{qb, qc, qa};
    set_rates(80, 50, 50);
    for (int i = 0; i < 20; i++) begin
      chunk_free0 = 90 + $urandom % 30;
      chunk_free1 = 190 + $urandom % 30;
      run_cycles(25);
    end
    hold();
    chunk_free0 = 30000;
    chunk_free1 = 30000;

    // Descriptor reserve with every descriptor queued
    $display("limits: descriptor reserve");
    csr_write(12'h008, 100);
    model.desc_reserve = 100;
    max_len = 200;
    enq_set = '{qb, qc};
    set_rates(100, 0, 0);
    run_cycles(CFG.num_desc + 300);
    csr_read(12'h060, value);
    $display("limits: %0d descriptors free with the reserve at 100", value);
    set_rates(100, 30, 30);
    run_cycles(500);
    hold();

    // Exhaust every descriptor, the same slot's dequeue feeding the enqueue
    csr_write(12'h008, 0);
    model.desc_reserve = 0;
    set_rates(100, 0, 0);
    run_cycles(200);
    set_rates(100, 60, 60);
    run_cycles(600);
  endtask

  task automatic test_pushout();
    int ifc;
    ifc = 5 % CFG.num_if;
    max_len = 2000;

    // Four queues of one interface against a small limit
    $display("pushout: best-effort limit on interface %0d", ifc);
    csr_write(12'h004, 40);
    model.be_limit = 40;
    enq_set.delete();
    line_set.delete();
    for (int k = 0; k < 4; k++) begin
      enq_set.push_back(qid(QK_BE, ifc * 4 + k));
      line_set.push_back(qid(QK_BE, ifc * 4 + k));
    end
    enq_set.push_back(qid(QK_BE, ifc * 4 + 1));
    enq_set.push_back(qid(QK_BE, ifc * 4 + 1));
    fab_set.delete();
    set_rates(100, 20, 0);
    run_cycles(1500);

    // Two interfaces with other traffic around them
    $display("pushout: two interfaces and mixed traffic");
    for (int k = 0; k < 4; k++) enq_set.push_back(qid(QK_BE, ((ifc + 1) % CFG.num_if) * 4 + k));
    enq_set.push_back(qid(QK_VOQ, 1));
    fab_set = '{qid(QK_VOQ, 1)};
    set_rates(90, 50, 50);
    run_cycles(1500);
    hold();
    csr_write(12'h004, 'h1FFFF);
    model.be_limit = 'h1FFFF;
  endtask

  task automatic test_errors();
    qm_pkt target;
    int q, pos, need;
    mixed_sets(4);
    max_len = 2500;
    for (int round = 0; round < 24; round++) begin
      set_rates(70, 35, 35);
      hit_rate = 80;
      run_cycles(150);
      hold();

      // Pick a queued packet that has a successor, or two for a bad link word, whose link word
      // is written only when the second one arrives
      need   = ((round % 4) == 1 || (round % 4) == 3) ? 3 : 2;
      target = null;
      for (int tries = 0; tries < 50 && target == null; tries++) begin
        q = model.flat(enq_set[$urandom%enq_set.size()]);
        if (model.qs[q].size() >= need) begin
          pos = $urandom % (model.qs[q].size() - need + 1);
          if (model.qs[q][pos].idx >= 0) target = model.qs[q][pos];
        end
      end
      if (target == null) continue;
      case (round % 4)
        0: begin
          $display("errors: round %0d, uncorrectable descriptor word %0d", round, target.idx);
          inject(RAM_DESC, target.idx, 1'b1);
          model.mark_bad(target.idx, 1'b0);
        end
        1: begin
          $display("errors: round %0d, uncorrectable link word %0d", round, target.idx);
          inject(RAM_LINK, target.idx, 1'b1);
          model.mark_bad(target.idx, 1'b1);
        end
        2: begin
          $display("errors: round %0d, correctable words %0d", round, target.idx);
          inject(RAM_DESC, target.idx, 1'b0);
          inject(RAM_LINK, target.idx, 1'b0);
        end
        default: begin
          $display("errors: round %0d, both words of %0d", round, target.idx);
          inject(RAM_DESC, target.idx, 1'b1);
          inject(RAM_LINK, target.idx, 1'b1);
          model.mark_bad(target.idx, 1'b0);
          model.mark_bad(target.idx, 1'b1);
        end
      endcase
    end

    // A bad link word found by a push-out drop
    $display("errors: bad link under push-out");
    csr_write(12'h004, 30);
    model.be_limit = 30;
    max_len = 300;
    enq_set = '{qid(QK_BE, 8), qid(QK_BE, 8), qid(QK_BE, 9)};
    line_set = '{qid(QK_BE, 8), qid(QK_BE, 9)};
    set_rates(100, 0, 0);
    run_cycles(30);
    hold();
    q = model.flat(qid(QK_BE, 8));
    if (model.qs[q].size() < 3 || model.qs[q][0].idx < 0) begin
      fail("push-out left no queue with two packets behind its head");
    end else begin
      inject(RAM_LINK, model.qs[q][0].idx, 1'b1);
      model.mark_bad(model.qs[q][0].idx, 1'b1);
    end
    q = model.flat(qid(QK_BE, 9));
    if (model.qs[q].size() >= 2 && model.qs[q][0].idx >= 0) begin
      inject(RAM_DESC, model.qs[q][0].idx, 1'b1);
      model.mark_bad(model.qs[q][0].idx, 1'b0);
    end
    set_rates(100, 0, 0);
    run_cycles(300);
    hold();
    csr_write(12'h004, 'h1FFFF);
    model.be_limit = 'h1FFFF;
    $display("errors: %0d flushes found by a push-out drop", model.drop_flushes);
    if (model.drop_flushes == 0) fail("no push-out drop found a bad link word");
    max_len = 2500;

    // Bad link words under back-to-back dequeues of two queues of one interface, so that the
    // slot after a flush dequeues from or enqueues to the flushed queue or its neighbour
    $display("errors: bad links under back-to-back dequeues");
    enq_set  = '{qid(QK_BE, 12), qid(QK_BE, 13)};
    line_set = '{qid(QK_BE, 12), qid(QK_BE, 13)};
    fab_set.delete();
    hit_rate = 100;
    for (int round = 0; round < 10; round++) begin
      longint links;
      int injected;
      set_rates(100, 0, 0);
      run_cycles(40);
      hold();
      links = model.cnt[C_LINK_ERR];
      injected = 0;
      for (int k = 0; k < 2; k++) begin
        q   = model.flat(line_set[k]);
        pos = (round + k) % 3;
        if (model.qs[q].size() >= pos + 3 && model.qs[q][pos].idx >= 0) begin
          inject(RAM_LINK, model.qs[q][pos].idx, 1'b1);
          model.mark_bad(model.qs[q][pos].idx, 1'b1);
          injected++;
        end
      end
      set_rates(60, 100, 0);
      run_cycles(150);
      hold();
      if (model.cnt[C_LINK_ERR] != links + injected)
        fail($sformatf(
             "round %0d flushed %0d queues for %0d bad link words",
             round,
             model.cnt[C_LINK_ERR] - links,
             injected
             ));
    end
    $display("errors: slots after a flush dequeued %0d and enqueued %0d times from the queue",
             model.after_flush_deq, model.after_flush_enq);
    if (model.after_flush_deq == 0 || model.after_flush_enq == 0)
      fail("no slot after a flush met the flushed queue");

    // Both words of a head with two packets behind it, found by a scheduler dequeue, and for a
    // reserved flow the head's descriptor word with the link word of the packet behind it
    for (int kind = 0; kind < 2; kind++) begin
      mzp_qid_t target_q;
      int link_pos;
      target_q = (kind == 0) ? qid(QK_PROC, 20 % CFG.num_proc_queues) : qid(QK_FLOW, 20);
      link_pos = kind;
      $display("errors: descriptor word of a head and link word %0d behind it both bad, queue %0d",
               link_pos, model.flat(target_q));
      enq_set = '{target_q};
      line_set = '{target_q};
      q = model.flat(target_q);
      set_rates(100, 0, 0);
      run_cycles(12);
      hold();
      if (model.qs[q].size() < 3 + link_pos || model.qs[q][link_pos].idx < 0) begin
        fail($sformatf("queue %0d has too few packets for the double error", q));
      end else begin
        int both;
        both = model.both_bad_flushes;
        inject(RAM_DESC, model.qs[q][0].idx, 1'b1);
        inject(RAM_LINK, model.qs[q][link_pos].idx, 1'b1);
        model.mark_bad(model.qs[q][0].idx, 1'b0);
        model.mark_bad(model.qs[q][link_pos].idx, 1'b1);
        set_rates(50, 100, 0);
        run_cycles(60);
        hold();
        if (model.both_bad_flushes == both) fail("the head with both words bad did not flush");
      end
    end
    $display("errors: %0d dequeues and drops found both words of the head bad",
             model.both_bad_flushes);

    if (model.cnt[C_DESC_ERR] == 0 || model.cnt[C_LINK_ERR] == 0)
      fail("error rounds hit no descriptor or no link");
    if (corr_reports == 0) fail("no correctable error was reported");
  endtask

  // Pick a queue of the arrival set that is not broken, a best-effort one if asked
  function automatic int unbroken_queue(bit be_only);
    int q;
    for (int tries = 0; tries < 200; tries++) begin
      q = model.flat(enq_set[$urandom%enq_set.size()]);
      if (model.broken[q]) continue;
      if (be_only && !(q >= model.be_base && q < model.proc_base)) continue;
      if (tries < 100 && model.qs[q].size() == 0) continue;
      return q;
    end
    return -1;
  endfunction

  // Two-bit flips in queue state and interface count words while traffic is held. Each breaks
  // its queue, or the four best-effort queues of its interface, and the model is told which.
  task automatic test_qstate();
    int q, ifc, other, broken_count;
    mixed_sets(6);
    max_len = 2000;
    csr_write(12'h004, 24);
    model.be_limit = 24;
    broken_count   = 0;
    for (int round = 0; round < 12; round++) begin
      set_rates(70, 40, 40);
      hit_rate = 80;
      run_cycles(200);
      hold();
      q = unbroken_queue((round % 4) == 3);
      if (q < 0) continue;
      case (round % 4)
        0: begin
          $display("qstate: round %0d, enqueue-side word of queue %0d (%0d packets)", round, q,
                   model.qs[q].size());
          inject(RAM_EREC, q, 1'b1);
          model.mark_broken(q);
        end
        1: begin
          $display("qstate: round %0d, dequeue-side word of queue %0d (%0d packets)", round, q,
                   model.qs[q].size());
          inject(RAM_DREC, q, 1'b1);
          model.mark_broken(q);
        end
        2: begin
          $display("qstate: round %0d, both words of queue %0d (%0d packets)", round, q,
                   model.qs[q].size());
          inject(RAM_EREC, q, 1'b1);
          inject(RAM_DREC, q, 1'b1);
          model.mark_broken(q);
        end
        default: begin
          ifc = (q - model.be_base) / 4;
          $display("qstate: round %0d, best-effort counts of interface %0d", round, ifc);
          inject(RAM_BE, ifc, 1'b1);
          for (int k = 0; k < 4; k++) model.mark_broken(model.be_base + ifc * 4 + k);
        end
      endcase
      broken_count++;

      // A correctable flip in another queue's word changes nothing
      other = unbroken_queue(1'b0);
      if (other >= 0) inject((round % 2) ? RAM_DREC : RAM_EREC, other, 1'b0);
    end
    set_rates(70, 40, 40);
    run_cycles(1500);
    hold();
    csr_write(12'h004, 'h1FFFF);
    model.be_limit = 'h1FFFF;
    $display("qstate: %0d words broken, %0d arrivals discarded and %0d dequeues refused at them",
             broken_count, model.broken_drops, model.broken_deqs);
    $display("qstate: %0d push-outs", model.cnt[C_PUSHOUT]);
    checks++;
    if (broken_count < 8) fail("too few queues held packets to break");
    if (model.broken_drops == 0 || model.broken_deqs == 0)
      fail("no arrival or dequeue met a broken queue");
    if (uncorr_reports == 0) fail("no uncorrectable read was reported");
    if (corr_reports == 0) fail("no correctable read was reported");
  endtask

  task automatic test_sustained();
    longint enq0, deq0, busy0, drop0;
    real enq_ratio, deq_ratio;
    mixed_sets(8);
    max_len  = 300;
    hit_rate = 100;

    // Build a backlog first so every dequeue finds a packet
    set_rates(100, 0, 0);
    run_cycles(400);
    enq0  = enq_accepts;
    deq0  = deq_accepts;
    busy0 = busy_cycles;
    drop0 = drop_slots;
    $display("sustained: both slots requested every cycle");
    set_rates(100, 100, 100);
    run_cycles(3000);
    enq_ratio = real'(enq_accepts - enq0) / 3000.0;
    deq_ratio = real'(deq_accepts - deq0) / 3000.0;
    $display("sustained: %0.3f enqueues and %0.3f dequeues per cycle", enq_ratio, deq_ratio);
    if (enq_ratio < 0.99 || deq_ratio < 0.99) fail("one enqueue and one dequeue per cycle not met");
  endtask

  task automatic test_heldevents();
    mzp_enq_t arrival;
    longint pushouts, stalls;
    int num_if;
    num_if = (CFG.num_if < 10) ? CFG.num_if : 10;
    enq_set.delete();
    line_set.delete();
    fab_set.delete();

    // Put one largest packet into queue 0 of each interface, which reaches the limit
    $display("heldevents: %0d interfaces hold one packet at the limit of 37 chunks", num_if);
    csr_write(12'h004, 37);
    model.be_limit = 37;
    for (int i = 0; i < num_if; i++) begin
      arrival.qid  = qid(QK_BE, i * 4);
      arrival.desc = sized_desc(MAX_PKT_BYTES);
      if (arrival.desc.nchunks != 37) fail("the largest packet does not take 37 chunks");
      enq_script.push_back(arrival);
    end
    wait_script();
    hold();

    // Hold the line events and send one arrival per cycle to queue 1 of each interface
    $display("heldevents: line events held, %0d arrivals back to back at cycle %0d", num_if, cycle);
    evt_ready_rate = 0;
    @(negedge clk);
    pushouts = model.cnt[C_PUSHOUT];
    for (int i = 0; i < num_if; i++) begin
      arrival.qid  = qid(QK_BE, i * 4 + 1);
      arrival.desc = sized_desc(64);
      enq_script.push_back(arrival);
    end
    wait_script();
    run_cycles(40);
    if (model.cnt[C_PUSHOUT] - pushouts != num_if)
      fail($sformatf("%0d push-outs for %0d arrivals", model.cnt[C_PUSHOUT] - pushouts, num_if));
    if (model.exp_evt[0].size() != 2 * num_if)
      fail($sformatf(
           "%0d line events waiting while held, %0d expected", model.exp_evt[0].size(), 2 * num_if
           ));
    $display("heldevents: %0d line events waiting, releasing them", model.exp_evt[0].size());
    evt_ready_rate = 100;
    run_cycles(60);
    if (model.exp_evt[0].size() != 0)
      fail($sformatf("%0d line events never came out", model.exp_evt[0].size()));
    hold();

    // Push out on every arrival while events and releases stay held
    $display("heldevents: push-out flood with events and releases held");
    csr_write(12'h004, 8);
    model.be_limit = 8;
    max_len = 1200;
    for (int k = 0; k < 8; k++) begin
      enq_set.push_back(qid(QK_BE, k));
      line_set.push_back(qid(QK_BE, k));
    end
    queue_config(qid(QK_BE, 2), 2, 0);
    enq_set.push_back(qid(QK_VOQ, 3));
    fab_set = '{qid(QK_VOQ, 3)};
    hit_rate = 60;
    evt_ready_rate = 0;
    rel_ready_rate = 0;
    stalls = enq_stalls;
    set_rates(100, 30, 30);
    run_cycles(200);
    if (enq_stalls == stalls) fail("arrivals were never held back with the outputs held");
    $display("heldevents: arrivals held back in %0d cycles", enq_stalls - stalls);
    evt_ready_rate = 100;
    rel_ready_rate = 100;
    run_cycles(100);

    // Hold and free the outputs in turn under the same traffic
    for (int round = 0; round < 12; round++) begin
      evt_ready_rate = (round % 2 == 0) ? 0 : ((round % 4 == 1) ? 100 : 30);
      rel_ready_rate = (round % 3 == 0) ? 0 : 100;
      run_cycles(60 + 20 * (round % 3));
    end
    hold();
    csr_write(12'h004, 'h1FFFF);
    model.be_limit = 'h1FFFF;
    $display("heldevents: %0d push-outs, %0d arrivals held back in all", model.cnt[C_PUSHOUT],
             enq_stalls);
  endtask

  // Barriers on an idle unit, then between table accesses under traffic
  localparam int BARRIER_LIMIT = 7;
  longint barrier_cycle = 0;
  longint tbl_open_accepts[$];
  longint barrier_requested[$];
  int barrier_answers = 0;
  longint barrier_longest = 0;

  task automatic barrier_pulse();
    @(negedge clk);
    tbl_barrier_req = 1'b1;
    @(negedge clk);
    tbl_barrier_req = 1'b0;
  endtask

  task automatic test_barrier();
    int requests;
    mixed_sets(4);
    hold();
    for (int n = 0; n < 4; n++) begin
      barrier_pulse();
      if (!tbl_barrier_done) fail("a barrier on an idle unit is not answered in the next cycle");
    end
    $display("barrier: four barriers on the idle unit answered in the next cycle");

    set_rates(90, 50, 50);
    requests = 4;
    for (int n = 0; n < 150; n++) begin
      automatic int q = $urandom_range(0, model.num_q - 1);
      fork
        tbl_access(1'b0, q, '0);
        begin
          repeat ($urandom_range(0, 6)) @(negedge clk);
          barrier_pulse();
        end
      join
      requests++;
      // The sequencer sends a barrier only once the last one is answered
      while (barrier_requested.size() != 0) @(negedge clk);
      repeat ($urandom_range(0, 8)) @(negedge clk);
      if ($urandom_range(0, 3) == 0) begin
        barrier_pulse();
        requests++;
        while (barrier_requested.size() != 0) @(negedge clk);
      end
    end
    repeat (BARRIER_LIMIT + 2) @(negedge clk);
    if (barrier_answers != requests) begin
      fail($sformatf("%0d barriers answered, %0d requested", barrier_answers, requests));
    end
    $display("barrier: %0d barriers between table reads under traffic, longest wait %0d cycles",
             requests, barrier_longest);
  endtask

  task automatic test_backlog();
    mzp_enq_t arrival;
    mzp_qid_t big;
    int big_q;
    mixed_sets(8);

    // Back up the VOQs with only the fabric dequeuing, then compare at rest
    $display("backlog: mixed traffic with the VOQs backing up");
    set_rates(90, 20, 30);
    run_cycles(3000);
    hold();
    check_backlog_totals();
    $display("backlog: %0d VOQ reports so far", backlog_reports);

    // Push one VOQ past the reported width with the largest packets, then take part of it out
    drain();
    big   = qid(QK_VOQ, 3);
    big_q = model.flat(big);
    fab_set.delete();
    fab_set.push_back(big);
    for (int i = 0; i < (BACKLOG_MAX / MAX_PKT_BYTES) + 8; i++) begin
      arrival.qid  = big;
      arrival.desc = sized_desc(MAX_PKT_BYTES);
      enq_script.push_back(arrival);
    end
    wait_script();
    hold();
    $display("backlog: VOQ %0d holds %0d bytes", big_q, model.bytes_of(big_q));
    if (model.bytes_of(big_q) <= BACKLOG_MAX) fail("the VOQ never passed the reported width");
    check_backlog_totals();
    set_rates(0, 0, 100);
    while (model.bytes_of(big_q) > BACKLOG_MAX - 30000 && cycle < 400000) run_cycles(1);
    hold();
    check_backlog_totals();
  endtask

  task automatic test_reset();
    mixed_sets(4);
    set_rates(80, 50, 50);
    run_cycles(700);

    // Reset in the middle of traffic and start over
    $display("reset: reset under traffic at cycle %0d", cycle);
    @(negedge clk);
    enq_valid = 1'b0;
    line_deq_valid = 1'b0;
    fab_deq_valid = 1'b0;
    bring_up();
    set_rates(80, 50, 50);
    run_cycles(700);
  endtask

  initial begin
    model = new(CFG);
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    $display("tb_qm: test %s, %0d queues, %0d descriptors", test_name, model.num_q, CFG.num_desc);
    bring_up();
    $display("tb_qm: initialized at cycle %0d", cycle);
    case (test_name)
      "random": test_random();
      "samequeue": test_samequeue();
      "samequeue_gap": test_samequeue_gap();
      "flows": test_flows();
      "limits": test_limits();
      "pushout": test_pushout();
      "errors": test_errors();
      "qstate": test_qstate();
      "sustained": test_sustained();
      "reset": test_reset();
      "heldevents": test_heldevents();
      "barrier": test_barrier();
      "backlog": test_backlog();
      default: fail({"unknown test ", test_name});
    endcase
    drain();
    final_checks();
    $display("tb_qm: %0d checks, %0d enqueues, %0d dequeues, %0d push-outs, %0d leaks", checks,
             model.cnt[C_ENQ], model.cnt[C_DEQ], model.cnt[C_PUSHOUT], model.cnt[C_LEAK_DESC]);
    $display(
        "tb_qm: discards by limit %0d, class %0d, descriptors %0d, chunks %0d; errors %0d desc %0d link",
        model.cnt[C_DROP_QLIMIT], model.cnt[C_DROP_CLASS], model.cnt[C_DROP_DESC],
        model.cnt[C_DROP_CHUNK], model.cnt[C_DESC_ERR], model.cnt[C_LINK_ERR]);
    if (checks < 50) fail("too few checks ran");
    if (fails == 0) begin
      $display("PASS qm_%s", test_name);
      $finish;
    end else begin
      $display("FAIL qm_%s: %0d mismatches", test_name, fails);
      $fatal(1, "qm_%s failed", test_name);
    end
  end

  // Stop a hung run
  initial begin
    #(1000 * 1000 * 50);
    $display("FAIL qm_%s: timeout", test_name);
    $fatal(1, "timeout");
  end

  // Check every barrier answer against the table accesses accepted up to its request. The block
  // comes after the other processes, so that their random streams stay as they were.
  always @(posedge clk) begin
    if (!rst_n) begin
      tbl_open_accepts.delete();
      barrier_requested.delete();
    end else begin
      barrier_cycle <= barrier_cycle + 1;
      if (tbl_req_valid && tbl_req_ready) tbl_open_accepts.push_back(barrier_cycle);
      if (tbl_rsp_valid && tbl_open_accepts.size() != 0) void'(tbl_open_accepts.pop_front());
      if (tbl_barrier_req) barrier_requested.push_back(barrier_cycle);
      if (tbl_barrier_done) begin
        barrier_answers++;
        if (barrier_requested.size() == 0) begin
          fail("barrier answer without a request");
        end else begin
          if (tbl_open_accepts.size() != 0 && tbl_open_accepts[0] <= barrier_requested[0]) begin
            fail($sformatf(
                 "barrier answered with the table access of cycle %0d still open",
                 tbl_open_accepts[0]
                 ));
          end
          if (barrier_cycle - barrier_requested[0] > BARRIER_LIMIT) begin
            fail($sformatf(
                 "barrier answered %0d cycles after its request",
                 barrier_cycle - barrier_requested[0]
                 ));
          end
          if (barrier_cycle - barrier_requested[0] > barrier_longest) begin
            barrier_longest = barrier_cycle - barrier_requested[0];
          end
          checks++;
          void'(barrier_requested.pop_front());
        end
      end
    end
  end

endmodule
