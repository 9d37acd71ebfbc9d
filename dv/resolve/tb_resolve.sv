// Resolution testbench

module tb_resolve;

  import mzp_pkg::*;
  import resolve_tb_pkg::*;

  localparam mzp_cfg_t CFG = MZP_CFG_DEFAULT;
  localparam int NUM_RAMS = 4;
  localparam int DEPTH = CFG.reorder_depth;
  localparam int NUM_BLOCKS = 2 * CFG.num_mc_groups;
  localparam int PORT_COUNT = 0;
  localparam int PORT_ENQ = 1;
  localparam int PORT_REL = 2;
  localparam int PORT_CREDIT = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic run;
  mzp_ram_ctl_t ram_ctl;
  mzp_ram_err_t [NUM_RAMS-1:0] ram_err;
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
  logic hdr_rec_valid;
  logic hdr_rec_ready;
  mzp_hdr_rec_t hdr_rec;
  logic route_req_valid;
  logic route_req_ready;
  mzp_route_req_t route_req;
  logic route_rsp_valid;
  logic route_rsp_ready;
  mzp_route_rsp_t route_rsp;
  logic exact_req_valid;
  logic exact_req_ready;
  mzp_exact_req_t exact_req;
  logic exact_rsp_valid;
  logic exact_rsp_ready;
  mzp_exact_rsp_t exact_rsp;
  logic gf_req_valid;
  logic gf_req_ready;
  mzp_gf_req_t gf_req;
  logic gf_rsp_valid;
  logic gf_rsp_ready;
  mzp_gf_rsp_t gf_rsp;
  logic count_wr_valid;
  logic count_wr_ready;
  mzp_count_wr_t count_wr;
  logic enq_valid;
  logic enq_ready;
  mzp_enq_t enq;
  logic rel_valid;
  logic rel_ready;
  mzp_release_t rel;
  logic proc_credit_valid;
  logic proc_credit_ready;
  logic [PQ_W-1:0] proc_credit_queue;
  logic [3:0] proc_credit_count;
  mzp_stat_evt_t [mzp_resolve_pkg::NUM_OUTCOMES-1:0] stat_outcome;
  longint unsigned stat_count[mzp_resolve_pkg::NUM_OUTCOMES];
  longint unsigned stat_bytes[mzp_resolve_pkg::NUM_OUTCOMES];

  always #5 clk = !clk;

  // Add up the statistics events, which count the drops and errors in place of registers
  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (stat_count[n]) stat_count[n] = 0;
      foreach (stat_bytes[n]) stat_bytes[n] = 0;
    end else begin
      foreach (stat_count[n]) stat_count[n] += stat_outcome[n].packets;
      foreach (stat_bytes[n]) stat_bytes[n] += stat_outcome[n].bytes;
    end
  end

  mzp_resolve #(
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
      .hdr_rec_valid    (hdr_rec_valid),
      .hdr_rec_ready    (hdr_rec_ready),
      .hdr_rec          (hdr_rec),
      .route_req_valid  (route_req_valid),
      .route_req_ready  (route_req_ready),
      .route_req        (route_req),
      .route_rsp_valid  (route_rsp_valid),
      .route_rsp_ready  (route_rsp_ready),
      .route_rsp        (route_rsp),
      .exact_req_valid  (exact_req_valid),
      .exact_req_ready  (exact_req_ready),
      .exact_req        (exact_req),
      .exact_rsp_valid  (exact_rsp_valid),
      .exact_rsp_ready  (exact_rsp_ready),
      .exact_rsp        (exact_rsp),
      .gf_req_valid     (gf_req_valid),
      .gf_req_ready     (gf_req_ready),
      .gf_req           (gf_req),
      .gf_rsp_valid     (gf_rsp_valid),
      .gf_rsp_ready     (gf_rsp_ready),
      .gf_rsp           (gf_rsp),
      .count_wr_valid   (count_wr_valid),
      .count_wr_ready   (count_wr_ready),
      .count_wr         (count_wr),
      .enq_valid        (enq_valid),
      .enq_ready        (enq_ready),
      .enq              (enq),
      .rel_valid        (rel_valid),
      .rel_ready        (rel_ready),
      .rel              (rel),
      .proc_credit_valid(proc_credit_valid),
      .proc_credit_ready(proc_credit_ready),
      .proc_credit_queue(proc_credit_queue),
      .proc_credit_count(proc_credit_count),
      .stat_outcome     (stat_outcome)
  );

  typedef struct {
    packet p;
    longint due;
    mzp_route_rsp_t rsp;
  } pending_t;

  typedef struct {
    packet p;
    longint due;
    mzp_exact_rsp_t rsp;
  } exact_pending_t;

  typedef struct {
    packet p;
    longint due;
    mzp_gf_rsp_t rsp;
  } filter_pending_t;

  string test_name;
  int seed;
  int errors;
  longint cycle;
  resolve_model model;

  // Traffic and expectations, all in dispatch order
  packet to_send[$];
  packet route_wait[$];
  packet exact_wait[$];
  packet filter_wait[$];
  packet count_expect[$];
  packet enq_expect[$];
  packet rel_expect[$];
  packet credit_expect[$];
  packet phase_packets[$];
  packet enq_current;
  pending_t pending[$];
  exact_pending_t exact_pending[$];
  filter_pending_t filter_pending[$];
  int count_heads[int];
  bit enq_waiting;
  bit count_waiting;
  longint count_taken_cycle[int];

  // Copy lists as written through the window
  mzp_mc_copy_t list_words[int];

  // Port behaviour
  int gap_pct;
  int route_ready_pct;
  int engine_ready_pct;
  int count_ready_pct;
  int enq_ready_pct;
  int rel_ready_pct;
  int credit_ready_pct;
  int latency_min;
  int latency_max;
  int err_pct;
  int engine_err_pct;
  int hold_serial;

  // Errors reported by the RAM wrappers
  int corr_seen[NUM_RAMS];
  int uncorr_seen[NUM_RAMS];

  // Measurements
  longint accepted;
  longint enqueued;
  longint released;
  longint credited;
  longint count_writes;
  longint stall_cycles;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string reason);
    $display("FAIL resolve_%s: %s", test_name, reason);
    $fatal(1, "resolve_%s failed", test_name);
  endfunction

  function automatic void check(bit condition, string what);
    if (!condition) begin
      errors++;
      $display("[%0d] error: %s", cycle, what);
      if (errors > 10) fail(what);
    end
  endfunction

  function automatic string show_enq(mzp_enq_t value);
    return $sformatf(
        "qid %0d/%0d head %0d len %0d nchunks %0d port %0d if %0d cls %0d hash %03h flow %0d flags %05b",
        value.qid.kind,
        value.qid.index,
        value.desc.head,
        value.desc.len,
        value.desc.nchunks,
        value.desc.out_port,
        value.desc.out_if,
        value.desc.cls,
        value.desc.flow_hash,
        value.desc.flow_id,
        value.desc.flags
    );
  endfunction

  function automatic bit on_port(packet p, int port);
    prediction pr;
    if (p.cands.size() == 0) model.predict_all(p);
    pr = p.cands[0];
    case (port)
      PORT_COUNT: return pr.count > 0;
      PORT_ENQ: return pr.enqs.size() > 0;
      PORT_REL: return pr.freed;
      default: return pr.credit;
    endcase
  endfunction

  // Pop the next packet that owns an output on one port, checking the ones passed over
  function automatic packet next_with(ref packet queue[$], input int port, input string name);
    packet p;
    while (queue.size() > 0) begin
      p = queue.pop_front();
      if (!p.all_answered()) begin
        check(0, $sformatf("packet %0d retired before all its answers", p.serial));
      end
      if (on_port(p, port)) return p;
    end
    check(0, $sformatf("unexpected %s output", name));
    return null;
  endfunction

  // Every packet still waiting must have no output on that port
  function automatic void flush_expect(ref packet queue[$], input int port, input string name);
    foreach (queue[i]) begin
      check(!on_port(queue[i], port), $sformatf(
            "missing %s output of packet %0d", name, queue[i].serial));
    end
    queue.delete();
  endfunction

  // Keep the group versions that a copy or count agrees with
  function automatic void narrow_count(packet p, int value);
    prediction kept[$];
    foreach (p.cands[i]) if (p.cands[i].count == value) kept.push_back(p.cands[i]);
    if (kept.size() == 0) begin
      check(0, $sformatf(
            "count write of packet %0d is %0d, expected %0d", p.serial, value, p.cands[0].count));
      return;
    end
    p.cands = kept;
  endfunction

  function automatic void narrow_enq(packet p, mzp_enq_t value);
    prediction kept[$];
    foreach (p.cands[i]) begin
      if ((p.enq_index < p.cands[i].enqs.size()) && (p.cands[i].enqs[p.enq_index] == value)) begin
        kept.push_back(p.cands[i]);
      end
    end
    if (kept.size() == 0) begin
      check(0, $sformatf(
            "packet %0d copy %0d enqueued as %s, expected %s",
            p.serial,
            p.enq_index,
            show_enq(
                value
            ),
            (p.enq_index < p.cands[0].enqs.size()) ? show_enq(
                p.cands[0].enqs[p.enq_index]
            ) : "none"
            ));
      return;
    end
    p.cands = kept;
  endfunction

  // A packet whose copies are all seen fixes the oldest version its group may show from now on
  function automatic void settle_version(packet p);
    int group;
    group = model.mcast_group(p);
    if (group < 0) return;
    check(p.cands[0].version >= model.groups[group].seen, $sformatf(
          "packet %0d saw version %0d of group %0d after a later packet saw version %0d",
          p.serial,
          p.cands[0].version,
          group,
          model.groups[group].seen
          ));
    if (p.cands[0].version > model.groups[group].seen)
      model.groups[group].seen = p.cands[0].version;
  endfunction

  function automatic bit chance(int pct);
    return $urandom_range(99) < pct;
  endfunction

  // Answer out of order, but mostly the oldest due answer, so that none waits without bound
  function automatic int pick_due(int due[$]);
    return chance(75) ? due[0] : due[$urandom_range(due.size()-1)];
  endfunction

  function automatic bit held(packet p);
    return p.serial == hold_serial;
  endfunction

  // Port models and scoreboards, all sampled at the clock edge
  always @(posedge clk) begin
    packet p;
    int pick;
    int due[$];
    exact_answer_t exact_answer;
    filter_answer_t filter_answer;
    for (int r = 0; r < NUM_RAMS; r++) begin
      if (rst_n && ram_err[r].valid) begin
        if (ram_err[r].uncorr) uncorr_seen[r]++;
        else corr_seen[r]++;
      end
    end
    if (rst_n && run) begin
      if (hdr_rec_valid && !hdr_rec_ready) stall_cycles++;

      // Record an accepted header
      if (hdr_rec_valid && hdr_rec_ready) begin
        p = to_send.pop_front();
        accepted++;
        p.tag = -1;
        if (p.kind() == KIND_INGRESS) route_wait.push_back(p);
        if (p.classified()) begin
          exact_wait.push_back(p);
          filter_wait.push_back(p);
        end
        count_expect.push_back(p);
        enq_expect.push_back(p);
        rel_expect.push_back(p);
        credit_expect.push_back(p);
        phase_packets.push_back(p);
      end

      // Answer route lookups from the linear table
      if (route_req_valid && route_req_ready) begin
        if (route_wait.size() == 0) begin
          check(0, "route request with no ingress packet outstanding");
        end else begin
          p = route_wait.pop_front();
          check(
              (route_req.v6 == p.v6) &&
                (p.v6 ? (route_req.addr == p.dst_addr) : (route_req.addr[127:96] == p.dst_addr[127:96])),
              $sformatf(
              "route request of packet %0d has address %h, expected %h",
              p.serial,
              route_req.addr,
              p.dst_addr
              ));
          p.route = model.routes.lookup(p.v6, p.dst_addr);
          if (chance(err_pct)) p.route = '{hit: 0, err: 1, result: '0};
          p.answered = 1;
          check((p.tag < 0) || (p.tag == int'(route_req.tag)), "route tag differs");
          p.tag = int'(route_req.tag);
          pending.push_back('{p: p, due: cycle + $urandom_range(latency_max, latency_min),
                            rsp: '{
                                result: p.route.result,
                                err: p.route.err,
                                hit: p.route.hit,
                                tag: route_req.tag
                            }
                            });
        end
      end

      // Answer exact match lookups from the flow dictionary
      if (exact_req_valid && exact_req_ready) begin
        if (exact_wait.size() == 0) begin
          check(0, "exact match request with no classified packet outstanding");
        end else begin
          p = exact_wait.pop_front();
          check(
              (exact_req.key == p.key) && (exact_req.crc == p.crc) &&
                (exact_req.egress == (p.kind() == KIND_EGRESS)) && (exact_req.len == LEN_W'(p.len)),
              $sformatf(
              "exact match request of packet %0d has key %h crc %h, expected %h crc %h",
              p.serial,
              exact_req.key,
              exact_req.crc,
              p.key,
              p.crc
              ));
          check((p.tag < 0) || (p.tag == int'(exact_req.tag)), "exact match tag differs");
          p.tag = int'(exact_req.tag);
          exact_answer = model.flows.lookup(p.kind() == KIND_EGRESS, p.key);
          if (chance(engine_err_pct)) exact_answer = '{hit: 0, err: 1, flow_id: 0, action: '0};
          p.exact = exact_answer;
          p.exact_answered = 1;
          exact_pending.push_back('{p: p, due: cycle + $urandom_range(latency_max, latency_min),
                                  rsp: '{
                                      action: exact_answer.action,
                                      flow_id: FLOW_W'(exact_answer.flow_id),
                                      err: exact_answer.err,
                                      hit: exact_answer.hit,
                                      tag: exact_req.tag
                                  }
                                  });
        end
      end

      // Answer filter lookups from the rule scan
      if (gf_req_valid && gf_req_ready) begin
        if (filter_wait.size() == 0) begin
          check(0, "filter request with no classified packet outstanding");
        end else begin
          p = filter_wait.pop_front();
          check(
              (gf_req.key == p.key) && (gf_req.egress == (p.kind() == KIND_EGRESS)) &&
                (gf_req.src == p.src) && (gf_req.in_if == IF_W'(p.in_if)) &&
                (gf_req.in_port == PORT_W'(p.in_port)),
              $sformatf(
              "filter request of packet %0d has key %h, expected %h", p.serial, gf_req.key, p.key));
          check((p.tag < 0) || (p.tag == int'(gf_req.tag)), "filter tag differs");
          p.tag = int'(gf_req.tag);
          filter_answer = model.filters.lookup(p.kind() == KIND_EGRESS, p.key);
          if (chance(engine_err_pct)) begin
            filter_answer = '{
                err: 1,
                excl_hit: 0,
                excl_rule: 0,
                excl: '0,
                mon_hit: 0,
                mon_rule: 0,
                mon: '0
            };
          end
          p.filter = filter_answer;
          p.filter_answered = 1;
          filter_pending.push_back('{p: p, due: cycle + $urandom_range(latency_max, latency_min),
                                   rsp: '{
                                       mon_action: filter_answer.mon,
                                       mon_rule: RULE_W'(filter_answer.mon_rule),
                                       mon_hit: filter_answer.mon_hit,
                                       excl_action: filter_answer.excl,
                                       excl_rule: RULE_W'(filter_answer.excl_rule),
                                       excl_hit: filter_answer.excl_hit,
                                       err: filter_answer.err,
                                       tag: gf_req.tag
                                   }
                                   });
        end
      end

      // Check an enqueue against its count write
      if (enq_valid && !enq_waiting) begin
        check(count_heads.exists(int'(enq.desc.head)) && (count_heads[int'(enq.desc.head)] > 0),
              $sformatf("enqueue of head %0d presented before its count write", enq.desc.head));
      end
      enq_waiting = enq_valid && !enq_ready;
      if (enq_valid && enq_ready) begin
        if ((enq_current == null) || (enq_current.enq_index >= enq_current.cands[0].enqs.size())) begin
          enq_current = next_with(enq_expect, PORT_ENQ, "enqueue");
        end
        if (enq_current != null) begin
          narrow_enq(enq_current, enq);
          enq_current.enq_index++;
          if (enq_current.enq_index >= enq_current.cands[0].enqs.size()) begin
            settle_version(enq_current);
            if (count_heads.exists(int'(enq.desc.head))) count_heads[int'(enq.desc.head)]--;
          end
        end
        enqueued++;
      end
      if (count_wr_valid && count_wr_ready) begin
        p = next_with(count_expect, PORT_COUNT, "count write");
        if (p != null) begin
          check(count_wr.head == CHUNK_W'(p.head), $sformatf(
                "count write of head %0d, expected packet %0d head %0d",
                count_wr.head,
                p.serial,
                p.head
                ));
          narrow_count(p, int'(count_wr.count));
        end
        if (!count_heads.exists(int'(count_wr.head))) count_heads[int'(count_wr.head)] = 0;
        count_heads[int'(count_wr.head)]++;
        count_writes++;
      end
      if (rel_valid && rel_ready) begin
        p = next_with(rel_expect, PORT_REL, "release");
        if (p != null) begin
          check(
              (rel.head == CHUNK_W'(p.head)) && (rel.nchunks == NCHUNK_W'(p.nchunks)) && rel.direct,
              $sformatf(
              "release %0d/%0d/%0d, expected packet %0d head %0d",
              rel.head,
              rel.nchunks,
              rel.direct,
              p.serial,
              p.head
              ));
        end
        released++;
      end
      if (proc_credit_valid && proc_credit_ready) begin
        p = next_with(credit_expect, PORT_CREDIT, "credit");
        if (p != null) begin
          check(
              (proc_credit_queue == PQ_W'(p.credit_queue)) &&
                (proc_credit_count == 4'(p.credit_count)),
              $sformatf(
              "credit %0d/%0d, expected %0d/%0d",
              proc_credit_queue,
              proc_credit_count,
              p.credit_queue,
              p.credit_count
              ));
        end
        credited++;
      end

      // Present the next header
      if (!hdr_rec_valid || hdr_rec_ready) begin
        if ((to_send.size() > 0) && !chance(gap_pct)) begin
          hdr_rec_valid <= 1'b1;
          hdr_rec <= to_send[0].record();
        end else begin
          hdr_rec_valid <= 1'b0;
        end
      end

      // Present due answers, in any order
      if (!route_rsp_valid || route_rsp_ready) begin
        due.delete();
        foreach (pending[i]) begin
          if ((pending[i].due <= cycle) && !held(pending[i].p)) due.push_back(i);
        end
        if (due.size() > 0) begin
          pick = pick_due(due);
          route_rsp_valid <= 1'b1;
          route_rsp <= pending[pick].rsp;
          pending.delete(pick);
        end else begin
          route_rsp_valid <= 1'b0;
        end
      end
      if (!exact_rsp_valid || exact_rsp_ready) begin
        due.delete();
        foreach (exact_pending[i]) begin
          if ((exact_pending[i].due <= cycle) && !held(exact_pending[i].p)) due.push_back(i);
        end
        if (due.size() > 0) begin
          pick = pick_due(due);
          exact_rsp_valid <= 1'b1;
          exact_rsp <= exact_pending[pick].rsp;
          exact_pending.delete(pick);
        end else begin
          exact_rsp_valid <= 1'b0;
        end
      end
      if (!gf_rsp_valid || gf_rsp_ready) begin
        due.delete();
        foreach (filter_pending[i]) begin
          if ((filter_pending[i].due <= cycle) && !held(filter_pending[i].p)) due.push_back(i);
        end
        if (due.size() > 0) begin
          pick = pick_due(due);
          gf_rsp_valid <= 1'b1;
          gf_rsp <= filter_pending[pick].rsp;
          filter_pending.delete(pick);
        end else begin
          gf_rsp_valid <= 1'b0;
        end
      end

      route_req_ready <= chance(route_ready_pct);
      exact_req_ready <= chance(engine_ready_pct);
      gf_req_ready <= chance(engine_ready_pct);
      count_wr_ready <= chance(count_ready_pct);
      enq_ready <= chance(enq_ready_pct);
      rel_ready <= chance(rel_ready_pct);
      proc_credit_ready <= chance(credit_ready_pct);
    end else begin
      hdr_rec_valid   <= 1'b0;
      route_rsp_valid <= 1'b0;
      exact_rsp_valid <= 1'b0;
      gf_rsp_valid    <= 1'b0;
      if (rst_n) begin
        check(!hdr_rec_ready && !route_rsp_ready && !exact_rsp_ready && !gf_rsp_ready,
              "input ready before run");
      end
    end
  end

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic clear_models();
    to_send.delete();
    route_wait.delete();
    exact_wait.delete();
    filter_wait.delete();
    count_expect.delete();
    enq_expect.delete();
    rel_expect.delete();
    credit_expect.delete();
    phase_packets.delete();
    pending.delete();
    exact_pending.delete();
    filter_pending.delete();
    count_heads.delete();
    enq_current = null;
    enq_waiting = 0;
    hold_serial = -1;
  endtask

  // Every table word is zero after reset, so every group is empty
  task automatic clear_tables();
    model.groups.delete();
    model.active_groups.delete();
    model.group_bad.delete();
    model.list_bad.delete();
    list_words.delete();
  endtask

  task automatic reset_and_init(bit check_first_cycle = 0);
    // Reset between clock edges, so that no model sees half of it
    @(negedge clk);
    rst_n = 1'b0;
    run = 1'b0;
    ram_ctl = '0;
    csr_req = '0;
    tbl_req_valid = 1'b0;
    tbl_req = '0;
    tbl_barrier_req = 1'b0;
    hdr_rec_valid = 1'b0;
    hdr_rec = '0;
    route_rsp_valid = 1'b0;
    route_rsp = '0;
    exact_rsp_valid = 1'b0;
    exact_rsp = '0;
    gf_rsp_valid = 1'b0;
    gf_rsp = '0;
    route_req_ready = 1'b0;
    exact_req_ready = 1'b0;
    gf_req_ready = 1'b0;
    count_wr_ready = 1'b0;
    enq_ready = 1'b0;
    rel_ready = 1'b0;
    proc_credit_ready = 1'b0;
    clear_models();
    clear_tables();
    wait_cycles(3);
    rst_n <= 1'b1;
    if (check_first_cycle) begin
      // A register read in the first cycle out of reset
      csr_req.valid <= 1'b1;
      csr_req.we <= 1'b0;
      csr_req.addr <= {CSR_BLK_RESOLVE, 12'h004};
      @(posedge clk);
      csr_req.valid <= 1'b0;
      @(negedge clk);
      check(csr_rsp.ack && !csr_rsp.err && (csr_rsp.rdata == 32'd0), $sformatf(
            "first-cycle read answered ack %0d err %0d data %h",
            csr_rsp.ack,
            csr_rsp.err,
            csr_rsp.rdata
            ));
      check(!hdr_rec_ready && !tbl_req_ready, "inputs ready during reset recovery");
    end
    @(posedge clk);
    ram_ctl.init_start <= 1'b1;
    @(posedge clk);
    ram_ctl.init_start <= 1'b0;
    for (int i = 0; !init_done; i++) begin
      if (i > 40000) fail("initialization does not finish");
      @(posedge clk);
      if (init_done) $display("[%0d] initialization took %0d cycles", cycle, i + 1);
    end
    wait_cycles(2);
    check(!hdr_rec_ready, "header input ready before run");
    run <= 1'b1;
    @(posedge clk);
    model.class_map = '{default: 0};
    foreach (model.class_map[n]) model.class_map[n] = 3'(n >> 3);
    model.noroute_to_proc   = 0;
    model.exception_to_proc = 0;
    model.clear_counts();
  endtask

  task automatic csr_access(bit we, bit [11:0] offset, bit [31:0] wdata, output bit [31:0] data,
                            output bit err);
    @(posedge clk);
    csr_req.valid <= 1'b1;
    csr_req.we <= we;
    csr_req.addr <= {CSR_BLK_RESOLVE, offset};
    csr_req.wdata <= wdata;
    @(posedge clk);
    csr_req.valid <= 1'b0;
    for (int i = 0;; i++) begin
      if (i > 16) fail("register access not answered");
      @(negedge clk);
      if (csr_rsp.ack) break;
      @(posedge clk);
    end
    data = csr_rsp.rdata;
    err  = csr_rsp.err;
  endtask

  task automatic csr_write(bit [11:0] offset, bit [31:0] wdata);
    bit [31:0] data;
    bit err;
    csr_access(1, offset, wdata, data, err);
    check(!err, $sformatf("register write %h answered with an error", offset));
  endtask

  task automatic csr_read(bit [11:0] offset, output bit [31:0] data);
    bit err;
    csr_access(0, offset, '0, data, err);
    check(!err, $sformatf("register read %h answered with an error", offset));
  endtask

  // One access through the table window, returning its answer
  task automatic tbl_access(bit we, int table_id, int addr, bit [TBL_DATA_W-1:0] wdata,
                            output bit [TBL_DATA_W-1:0] rdata, output bit err);
    @(negedge clk);
    tbl_req_valid = 1'b1;
    tbl_req = '{we: we, table_id: TBL_ID_W'(table_id), addr: TBL_ADDR_W'(addr), wdata: wdata};
    for (int i = 0; !tbl_req_ready; i++) begin
      if (i > 1000) fail("window access not taken");
      @(negedge clk);
    end
    @(posedge clk);
    @(negedge clk);
    tbl_req_valid = 1'b0;
    for (int i = 0; !tbl_rsp_valid; i++) begin
      if (i > 100) fail("window access not answered");
      @(negedge clk);
    end
    rdata = tbl_rsp.rdata;
    err   = tbl_rsp.err;
  endtask

  task automatic tbl_write(int table_id, int addr, bit [TBL_DATA_W-1:0] wdata);
    bit [TBL_DATA_W-1:0] rdata;
    bit err;
    tbl_access(1, table_id, addr, wdata, rdata, err);
    check(!err, $sformatf("window write %0d/%0d answered with an error", table_id, addr));
  endtask

  // Write a copy list into a block, which is one window word
  task automatic write_list(int block, mzp_mc_copy_t copies[$]);
    bit [TBL_DATA_W-1:0] word;
    word = '0;
    for (int k = 0; k < 16; k++) begin
      list_words[block*16+k] = (k < copies.size()) ? copies[k] : '0;
      word[24*k+:24] = list_words[block*16+k];
    end
    tbl_write(TBL_RESOLVE_BASE + 1, block, word);
  endtask

  // Point a group at a block; packets in flight may see the old or the new version
  task automatic write_group(int group, int count, int block);
    group_version version;
    version = new();
    version.count = count;
    version.block = block;
    for (int k = 0; k < count; k++) version.copies.push_back(list_words[block*16+k]);
    if (!model.groups.exists(group)) model.add_group(group);
    model.groups[group].versions.push_back(version);
    tbl_write(TBL_RESOLVE_BASE, group, TBL_DATA_W'((count << 16) | block));
  endtask

  // With nothing in flight, only the newest version of each group can be seen
  function automatic void settle_groups();
    foreach (model.groups[g]) model.groups[g].seen = model.groups[g].versions.size() - 1;
  endfunction

  function automatic mzp_mc_copy_t random_copy();
    mzp_mc_copy_t copy;
    mzp_qid_t qid;
    case ($urandom_range(
        3
    ))
      0: qid = '{kind: QK_VOQ, index: QIDX_W'($urandom_range(CFG.num_fab_ports * 8 - 1))};
      1: qid = '{kind: QK_FLOW, index: QIDX_W'($urandom_range(CFG.num_flows - 1))};
      2: qid = '{kind: QK_BE, index: QIDX_W'($urandom_range(CFG.num_if * 4 - 1))};
      default: qid = '{kind: QK_PROC, index: QIDX_W'($urandom_range(63))};
    endcase
    copy.qid = 16'(qid);
    copy.out_if = IF_W'($urandom_range(CFG.num_if - 1));
    return copy;
  endfunction

  // Give a few groups lists of random length in blocks of their own
  task automatic setup_groups(int count, int min_copies, int max_copies);
    mzp_mc_copy_t copies[$];
    int group;
    int used[int];
    model.active_groups.delete();
    for (int i = 0; i < count; i++) begin
      do group = $urandom_range(CFG.num_mc_groups - 1); while (used.exists(group));
      used[group] = 1;
      copies.delete();
      repeat ($urandom_range(max_copies, min_copies)) copies.push_back(random_copy());
      write_list(2 * group, copies);
      write_group(group, copies.size(), 2 * group);
      model.active_groups.push_back(group);
    end
    settle_groups();
  endtask

  task automatic set_actions(bit noroute, bit exception);
    csr_write(12'h004, 32'(noroute));
    csr_write(12'h008, 32'(exception));
    model.noroute_to_proc   = noroute;
    model.exception_to_proc = exception;
  endtask

  task automatic random_class_map();
    bit [31:0] value;
    bit [31:0] back;
    for (int r = 0; r < 8; r++) begin
      value = $urandom & 32'h7777_7777;
      csr_write(12'h010 + 12'(4 * r), value);
      for (int k = 0; k < 8; k++) model.class_map[8*r+k] = value[4*k+:3];
      csr_read(12'h010 + 12'(4 * r), back);
      check(back == value, $sformatf("class map %0d reads %h, wrote %h", r, back, value));
    end
  endtask

  task automatic set_ports(int ready_pct, int gap, int lat_min, int lat_max, int route_err_pct);
    route_ready_pct = ready_pct;
    engine_ready_pct = ready_pct;
    count_ready_pct = ready_pct;
    enq_ready_pct = ready_pct;
    rel_ready_pct = ready_pct;
    credit_ready_pct = ready_pct;
    gap_pct = gap;
    latency_min = lat_min;
    latency_max = lat_max;
    err_pct = route_err_pct;
    engine_err_pct = 0;
  endtask

  // Wait until every packet has left and check the ones without output
  task automatic drain(string what);
    bit [31:0] status;
    for (int i = 0;; i++) begin
      if (i > 400000)
        fail($sformatf(
             "%s does not drain: %0d to send, %0d pending", what, to_send.size(), pending.size()));
      @(posedge clk);
      if ((to_send.size() == 0) && (pending.size() == 0) && (exact_pending.size() == 0) &&
          (filter_pending.size() == 0) && (route_wait.size() == 0) && (exact_wait.size() == 0) &&
          (filter_wait.size() == 0) && !hdr_rec_valid && !route_rsp_valid && !exact_rsp_valid &&
          !gf_rsp_valid && !count_wr_valid && !enq_valid && !rel_valid && !proc_credit_valid &&
          (i % 16 == 0)) begin
        wait_cycles(20);
        csr_read(12'h000, status);
        if ((status[15:8] == 0) && !status[1] && !count_wr_valid && !enq_valid && !rel_valid &&
            !proc_credit_valid) begin
          break;
        end
      end
    end
    if ((enq_current != null) && (enq_current.enq_index < enq_current.cands[0].enqs.size())) begin
      check(0, $sformatf(
            "packet %0d sent %0d of its copies", enq_current.serial, enq_current.enq_index));
    end
    flush_expect(enq_expect, PORT_ENQ, "enqueue");
    flush_expect(count_expect, PORT_COUNT, "count write");
    flush_expect(rel_expect, PORT_REL, "release");
    flush_expect(credit_expect, PORT_CREDIT, "credit");
    settle_groups();
  endtask

  // Add up the expected outcomes and compare the counters
  task automatic check_counters();
    result_e name;
    bit [31:0] value;
    foreach (phase_packets[i]) begin
      if (phase_packets[i].cands.size() == 0) model.predict_all(phase_packets[i]);
      model.count(phase_packets[i].cands[0]);
    end
    phase_packets.delete();
    for (int n = 0; n < R_COUNT; n++) begin
      name = result_e'(n);
      if (mzp_resolve_pkg::STATS_OUTCOMES[n]) begin
        bit err;
        bit [31:0] ignored;
        check(stat_count[n] == longint'(model.counts[n]), $sformatf(
              "statistics events %s add up to %0d, expected %0d",
              name.name(),
              stat_count[n],
              model.counts[n]
              ));
        check(stat_bytes[n] == longint'(model.drop_bytes[n]), $sformatf(
              "statistics events %s add up to %0d bytes, expected %0d",
              name.name(),
              stat_bytes[n],
              model.drop_bytes[n]
              ));
        csr_access(0, 12'h100 + 12'(4 * n), '0, ignored, err);
        check(err, $sformatf("retired counter %s answers with an error", name.name()));
      end else begin
        csr_read(12'h100 + 12'(4 * n), value);
        check(value == 32'(model.counts[n]), $sformatf(
              "counter %s is %0d, expected %0d", name.name(), value, model.counts[n]));
      end
    end
  endtask

  // Make packets, aim them at routes and filter rules, and give some flows an exact entry
  task automatic offer(int count, mix_t mix, int hit_pct, int filter_pct = 0, int flow_pct = 0,
                       int fwd_pct = 40, int queue_pct = 20, int proc_pct = 10, int drop_pct = 10,
                       int prio_max = 15);
    packet p;
    mzp_action_t action;
    int flow_id;
    for (int i = 0; i < count; i++) begin
      p = model.make(mix);
      if (p.kind() == KIND_INGRESS) model.aim(p, hit_pct);
      if (p.classified()) model.aim_filter(p, filter_pct);
      if (p.classified() && chance(flow_pct)) begin
        flow_id = $urandom_range(CFG.num_flows - 1);
        action  = model.random_action(fwd_pct, queue_pct, proc_pct, drop_pct, prio_max, flow_id);
        model.add_flow(p, action, flow_id);
      end
      to_send.push_back(p);
    end
  endtask

  task automatic phase(string what, int count, mix_t mix, int hit_pct, int filter_pct = 0,
                       int flow_pct = 0, int fwd_pct = 40, int queue_pct = 20, int proc_pct = 10,
                       int drop_pct = 10, int prio_max = 15);
    longint start_accepted;
    start_accepted = accepted;
    $display("[%0d] %s: %0d packets", cycle, what, count);
    offer(count, mix, hit_pct, filter_pct, flow_pct, fwd_pct, queue_pct, proc_pct, drop_pct,
          prio_max);
    drain(what);
    check_counters();
    $display("[%0d] %s: done, %0d enqueued, %0d released, %0d credits so far", cycle, what,
             enqueued, released, credited);
    check(accepted - start_accepted == count, "packets lost at the input");
  endtask

  // Flip one or two codeword bits of a resolution RAM word
  task automatic inject(int ram, int addr, bit two, int width);
    int bit0;
    int bit1;
    bit0 = $urandom_range(width - 1);
    bit1 = (bit0 + $urandom_range(width - 1, 1)) % width;
    @(posedge clk);
    ram_ctl.inj_valid <= 1'b1;
    ram_ctl.inj_ram   <= 8'(RAMID_RESOLVE_BASE + ram);
    ram_ctl.inj_addr  <= 24'(addr);
    ram_ctl.inj_bit0  <= 10'(bit0);
    ram_ctl.inj_bit1  <= 10'(bit1);
    ram_ctl.inj_two   <= two;
    @(posedge clk);
    ram_ctl.inj_valid <= 1'b0;
    wait_cycles(10);
  endtask

  // Hold one packet's answers while a word of a held packet is damaged
  task automatic ecc_case(int ram, bit two);
    mix_t mix;
    packet first;
    packet second;
    int reported;
    mix = '{
        line_pct: 100,
        fabric_pct: 0,
        v6_pct: 50,
        ext_pct: 20,
        frag_pct: 10,
        short_pct: 0,
        long_chain_pct: 0
    };
    first = model.make(mix);
    model.aim(first, 80);
    second = model.make(mix);
    model.aim(second, 80);
    hold_serial = first.serial;
    to_send.push_back(first);
    to_send.push_back(second);
    for (
        int i = 0;
        !(first.all_answered() && second.all_answered() && (pending.size() <= 1) &&
          (exact_pending.size() <= 1) && (filter_pending.size() <= 1));
        i++
    ) begin
      if (i > 1000) fail("held packets not looked up");
      @(posedge clk);
    end
    wait_cycles(40);
    reported = uncorr_seen[ram] + corr_seen[ram];
    if (ram == 0) begin
      // The held packet's own record
      inject(0, first.tag, two, $bits(mzp_resolve_pkg::mzp_resolve_rec_t));
      first.record_lost = two;
    end else begin
      // The answers of the packet queued behind it, which share one identifier
      inject(1, second.tag, two, $bits(mzp_resolve_pkg::mzp_resolve_route_t));
      second.answer_lost = two;
    end
    hold_serial = -1;
    drain("error case");
    check(uncorr_seen[ram] + corr_seen[ram] == reported + 1, $sformatf(
          "RAM %0d reported %0d errors, expected one",
          ram,
          uncorr_seen[ram] + corr_seen[ram] - reported
          ));
  endtask

  // Mixes
  function automatic mix_t mix_default();
    return
    '{
        line_pct: 45,
        fabric_pct: 30,
        v6_pct: 40,
        ext_pct: 50,
        frag_pct: 20,
        short_pct: 10,
        long_chain_pct: 10
    }
    ;
  endfunction

  // Tests

  task automatic test_random();
    mix_t mix;
    mix = mix_default();
    set_ports(75, 20, 1, 40, 5);
    model.routes.fill(200, 100, 10, 10, CFG.num_fab_ports, CFG.num_if);
    random_class_map();
    for (int a = 0; a < 4; a++) begin
      set_actions(a[0], a[1]);
      phase($sformatf("mixed traffic, no-route %0d, exception %0d", a[0], a[1]), 600, mix, 70);
    end
  endtask

  task automatic test_ipv6();
    mix_t mix;
    mix = '{
        line_pct: 50,
        fabric_pct: 40,
        v6_pct: 100,
        ext_pct: 85,
        frag_pct: 35,
        short_pct: 20,
        long_chain_pct: 30
    };
    set_ports(80, 10, 1, 30, 2);
    model.routes.fill(50, 300, 5, 5, CFG.num_fab_ports, CFG.num_if);
    random_class_map();
    set_actions(1, 1);
    phase("IPv6 extension chains", 1500, mix, 80);
  endtask

  task automatic test_ipv4();
    mix_t mix;
    mix = '{
        line_pct: 50,
        fabric_pct: 40,
        v6_pct: 0,
        ext_pct: 0,
        frag_pct: 35,
        short_pct: 20,
        long_chain_pct: 0
    };
    set_ports(80, 10, 1, 30, 2);
    model.routes.fill(300, 10, 5, 5, CFG.num_fab_ports, CFG.num_if);
    random_class_map();
    set_actions(0, 1);
    phase("IPv4 options and fragments", 1500, mix, 80);
  endtask

  task automatic test_egress();
    mix_t mix;
    mix = '{
        line_pct: 0,
        fabric_pct: 85,
        v6_pct: 50,
        ext_pct: 40,
        frag_pct: 20,
        short_pct: 10,
        long_chain_pct: 10
    };
    set_ports(70, 10, 1, 10, 0);
    phase("egress hashing", 1500, mix, 0);
  endtask

  task automatic test_proc();
    mix_t mix;
    mix = '{
        line_pct: 0,
        fabric_pct: 0,
        v6_pct: 40,
        ext_pct: 30,
        frag_pct: 10,
        short_pct: 10,
        long_chain_pct: 5
    };
    set_ports(70, 20, 1, 20, 10);
    model.routes.fill(100, 50, 20, 20, CFG.num_fab_ports, CFG.num_if);
    random_class_map();
    set_actions(0, 1);
    phase("processor commands", 800, mix, 60);
    set_actions(1, 0);
    phase("processor commands, other actions", 800, mix, 60);
  endtask

  task automatic test_actions();
    mix_t mix;
    mix = '{
        line_pct: 100,
        fabric_pct: 0,
        v6_pct: 40,
        ext_pct: 20,
        frag_pct: 10,
        short_pct: 5,
        long_chain_pct: 5
    };
    set_ports(70, 10, 1, 40, 30);
    model.routes.fill(60, 30, 25, 25, CFG.num_fab_ports, CFG.num_if);
    random_class_map();
    for (int a = 0; a < 4; a++) begin
      set_actions(a[0], a[1]);
      phase($sformatf("misses and exceptions, no-route %0d, exception %0d", a[0], a[1]), 500, mix,
            40);
    end
  endtask

  task automatic test_sustained();
    mix_t mix;
    longint start_cycle;
    longint start_accepted;
    longint start_enqueued;
    real in_rate;
    real out_rate;
    int window;
    mix = '{
        line_pct: 60,
        fabric_pct: 40,
        v6_pct: 40,
        ext_pct: 30,
        frag_pct: 10,
        short_pct: 0,
        long_chain_pct: 5
    };
    set_ports(100, 0, 1, 60, 0);
    model.routes.fill(200, 100, 0, 0, CFG.num_fab_ports, CFG.num_if);
    set_actions(1, 1);
    window = 3000;
    $display("[%0d] sustained: %0d packets back to back", cycle, window + 1000);
    offer(window + 1000, mix, 90);
    wait_cycles(400);
    start_cycle = cycle;
    start_accepted = accepted;
    start_enqueued = enqueued;
    wait_cycles(window);
    in_rate  = real'(accepted - start_accepted) / real'(cycle - start_cycle);
    out_rate = real'(enqueued - start_enqueued) / real'(cycle - start_cycle);
    $display("[%0d] sustained: %.3f packets accepted and %.3f enqueued per cycle", cycle, in_rate,
             out_rate);
    check(in_rate >= 0.995, $sformatf("input rate %.3f below one per cycle", in_rate));
    check(out_rate >= 0.995, $sformatf("enqueue rate %.3f below one per cycle", out_rate));
    drain("sustained");
    check_counters();
  endtask

  task automatic test_reset();
    mix_t mix;
    mix = mix_default();
    set_ports(80, 10, 1, 40, 5);
    model.routes.fill(200, 100, 10, 10, CFG.num_fab_ports, CFG.num_if);
    random_class_map();
    set_actions(1, 1);
    for (int round = 0; round < 2; round++) begin
      $display("[%0d] reset: traffic, then reset in mid-traffic", cycle);
      offer(2000, mix, 70);
      wait_cycles(300 + $urandom_range(300));
      check(to_send.size() > 0, "traffic ended reported the reset");
      reset_and_init(1);
      $display("[%0d] reset: restarted", cycle);
      phase("after reset", 500, mix, 70);
    end
  endtask

  task automatic test_ecc();
    mix_t mix;
    mix = mix_default();
    set_ports(80, 10, 1, 20, 5);
    model.routes.fill(200, 100, 10, 10, CFG.num_fab_ports, CFG.num_if);
    random_class_map();
    for (int round = 0; round < 8; round++) begin
      set_actions(round[0], round[1]);
      $display("[%0d] ecc: round %0d, record and route words, one and two bits", cycle, round);
      ecc_case(0, 1'b0);
      ecc_case(0, 1'b1);
      ecc_case(1, 1'b0);
      ecc_case(1, 1'b1);
      check_counters();
      phase("traffic after the errors", 200, mix, 70);
    end
  endtask


  // Mixes of classified traffic, with every packet's tables set by the test
  function automatic mix_t mix_classified();
    return
    '{
        line_pct: 55,
        fabric_pct: 35,
        v6_pct: 40,
        ext_pct: 30,
        frag_pct: 10,
        short_pct: 5,
        long_chain_pct: 5
    }
    ;
  endfunction

  task automatic test_classify();
    mix_t mix;
    mix = mix_classified();
    set_ports(70, 20, 1, 40, 3);
    engine_err_pct = 3;
    model.routes.fill(200, 100, 10, 10, CFG.num_fab_ports, CFG.num_if);
    model.fill_filters(48, 30, 30, 25, 15, 15, 3);
    random_class_map();
    setup_groups(6, 1, 16);
    for (int a = 0; a < 4; a++) begin
      set_actions(a[0], a[1]);
      phase($sformatf("priorities and ties, no-route %0d, exception %0d", a[0], a[1]), 600, mix, 70,
            60, 50, 30, 25, 15, 10, 3);
    end
  endtask

  task automatic test_monitor();
    mix_t mix;
    filter_table::rule_t rule;
    mix = mix_classified();
    set_ports(60, 10, 1, 30, 2);
    engine_err_pct = 2;
    model.routes.fill(200, 100, 10, 10, CFG.num_fab_ports, CFG.num_if);
    model.fill_filters(40, 60, 40, 20, 10, 20, 15);
    random_class_map();
    setup_groups(4, 14, 16);
    for (int a = 0; a < 2; a++) begin
      set_actions(1, a[0]);
      phase($sformatf("monitor copies, exception %0d", a[0]), 800, mix, 70, 80, 40, 30, 20, 10, 20,
            15);
    end

    // Full 16-copy groups leave no room for the monitor copy
    setup_groups(3, 15, 16);
    model.filters.rules.delete();
    for (int v = 0; v < 2; v++) begin
      rule = '{
          exclusive: 0,
          v6: v[0],
          length: 0,
          prefix: '0,
          proto: -1,
          port_lo: 0,
          port_hi: 65535,
          direction: -1,
          action: '0
      };
      rule.action.kind = ACT_QUEUE;
      rule.action.arg = {2'(QK_PROC), 14'(9 + v)};
      model.filters.rules.push_back(rule);
    end
    phase("monitor copies beside full groups", 300, mix, 70, 0, 100, 0, 0, 0, 0, 15);
    check(model.counts[R_MON_SKIP] > 0 && model.counts[R_MON] > 0,
          "no monitor copy was both made and left out");
  endtask

  task automatic test_mcast();
    mix_t mix;
    mix = mix_classified();
    set_ports(50, 10, 1, 30, 0);
    model.routes.fill(200, 100, 0, 0, CFG.num_fab_ports, CFG.num_if);
    model.fill_filters(16, 100, 0, 0, 0, 0, 15);
    random_class_map();
    setup_groups(12, 1, 16);
    for (int a = 0; a < 2; a++) begin
      set_actions(1, a[0]);
      phase($sformatf("multicast up to 16 copies, exception %0d", a[0]), 700, mix, 80, 20, 100, 0,
            0, 0, 0, 15);
    end
  endtask

  // Replace group lists under traffic, reusing each freed block once its barrier is done
  task automatic test_swap();
    mix_t mix;
    mzp_mc_copy_t copies[$];
    int spare[int];
    int group;
    int block;
    int latency;
    int rounds;
    mix = mix_classified();
    set_ports(60, 5, 1, 20, 0);
    model.routes.fill(200, 100, 0, 0, CFG.num_fab_ports, CFG.num_if);
    setup_groups(4, 1, 16);
    foreach (model.active_groups[i]) spare[model.active_groups[i]] = 2 * model.active_groups[i] + 1;
    set_actions(1, 1);
    $display("[%0d] swap: lists replaced under traffic", cycle);
    offer(3000, mix, 80, 0, 100, 0, 0, 0, 0, 15);
    rounds = 0;
    while (to_send.size() > 200) begin
      group = model.active_groups[$urandom_range(model.active_groups.size()-1)];
      block = spare[group];
      spare[group] = model.groups[group].versions[$].block;
      copies.delete();
      repeat ($urandom_range(16, 1)) copies.push_back(random_copy());
      write_list(block, copies);
      write_group(group, copies.size(), block);
      @(negedge clk);
      tbl_barrier_req = 1'b1;
      @(negedge clk);
      tbl_barrier_req = 1'b0;
      for (latency = 1; !tbl_barrier_done; latency++) begin
        if (latency > 2000) fail("barrier not answered");
        @(negedge clk);
      end
      rounds++;
    end
    $display("[%0d] swap: %0d lists replaced, draining", cycle, rounds);
    check(rounds >= 10, $sformatf("only %0d swaps under traffic", rounds));
    drain("swap");
    check_counters();
  endtask

  // One copy per cycle from 16-copy groups, and a monitored header path at 0.49 per cycle
  task automatic test_copyrate();
    mix_t mix;
    filter_table::rule_t rule;
    longint start_cycle;
    longint start_enqueued;
    longint start_accepted;
    longint start_stalls;
    real copy_rate;
    real in_rate;
    real stall_rate;
    mix = mix_classified();
    mix.line_pct = 50;
    mix.fabric_pct = 50;
    set_ports(100, 0, 1, 20, 0);
    model.routes.fill(200, 100, 0, 0, CFG.num_fab_ports, CFG.num_if);
    setup_groups(4, 16, 16);
    set_actions(1, 1);
    $display("[%0d] copyrate: 16-copy packets back to back", cycle);
    offer(600, mix, 80, 0, 100, 0, 0, 0, 0, 15);
    wait_cycles(300);
    start_cycle = cycle;
    start_enqueued = enqueued;
    wait_cycles(6000);
    copy_rate = real'(enqueued - start_enqueued) / real'(cycle - start_cycle);
    $display("[%0d] copyrate: %.3f copies enqueued per cycle", cycle, copy_rate);
    check(copy_rate >= 0.99, $sformatf("copy rate %.3f below one per cycle", copy_rate));
    drain("copy rate");
    check_counters();

    // A monitor rule that every packet matches, and no exclusive rule
    model.filters.rules.delete();
    for (int v = 0; v < 2; v++) begin
      rule = '{
          exclusive: 0,
          v6: v[0],
          length: 0,
          prefix: '0,
          proto: -1,
          port_lo: 0,
          port_hi: 65535,
          direction: -1,
          action: '0
      };
      rule.action.kind = ACT_PROC;
      rule.action.arg = 16'(5 + v);
      model.filters.rules.push_back(rule);
    end
    gap_pct = 51;
    $display("[%0d] copyrate: monitored packets offered at 0.49 per cycle", cycle);
    offer(6000, mix, 100, 0, 0);
    wait_cycles(300);
    start_cycle = cycle;
    start_enqueued = enqueued;
    start_accepted = accepted;
    start_stalls = stall_cycles;
    wait_cycles(8000);
    in_rate = real'(accepted - start_accepted) / real'(cycle - start_cycle);
    copy_rate = real'(enqueued - start_enqueued) / real'(cycle - start_cycle);
    stall_rate = real'(stall_cycles - start_stalls) / real'(cycle - start_cycle);
    $display("[%0d] copyrate: %.3f packets and %.3f copies per cycle, input held in %.4f of cycles",
             cycle, in_rate, copy_rate, stall_rate);
    check(in_rate >= 0.47, $sformatf("monitored input rate %.3f below the offered 0.49", in_rate));
    check(stall_rate < 0.05, $sformatf("input held in %.4f of cycles", stall_rate));
    drain("monitored header path");
    check_counters();
  endtask

  // Uncorrectable group and list words turn their packets into exceptions
  task automatic test_mcecc();
    mix_t mix;
    int bad_group;
    int bad_list_group;
    int good_group;
    int addr;
    mzp_mc_copy_t copies[$];
    group_version latest;
    mix = mix_classified();
    set_ports(70, 10, 1, 20, 0);
    model.routes.fill(200, 100, 0, 0, CFG.num_fab_ports, CFG.num_if);
    for (int round = 0; round < 2; round++) begin
      setup_groups(3, 2, 16);
      bad_group = model.active_groups[0];
      bad_list_group = model.active_groups[1];
      good_group = model.active_groups[2];
      set_actions(1, round[0]);
      $display("[%0d] mcecc: round %0d, group %0d and a list word of group %0d made bad", cycle,
               round, bad_group, bad_list_group);
      inject(2, bad_group, 1, 16);
      model.group_bad[bad_group] = 1;
      addr = model.groups[bad_list_group].versions[$].block;
      inject(3, addr, 1, 16 * 24);
      model.list_bad[addr] = 1;
      inject(2, good_group, 0, 16);
      phase("multicast over bad words", 400, mix, 80, 0, 100, 0, 0, 0, 0, 15);
      check(uncorr_seen[2] > 0 && uncorr_seen[3] > 0 && corr_seen[2] > 0,
            "uncorrectable group and list words not reported");

      // Rewrite the words, which encodes them afresh
      model.group_bad.delete();
      model.list_bad.delete();
      latest = model.groups[bad_list_group].versions[$];
      copies = latest.copies;
      write_list(addr, copies);
      latest = model.groups[bad_group].versions[$];
      write_group(bad_group, latest.count, latest.block);
      settle_groups();
      phase("multicast after the rewrite", 300, mix, 80, 0, 100, 0, 0, 0, 0, 15);
    end
  endtask

  // Window accesses, refused accesses and barriers
  task automatic test_window();
    bit [TBL_DATA_W-1:0] data;
    bit [TBL_DATA_W-1:0] expected;
    bit err;
    int latency;
    int done_count;
    mix_t mix;
    set_ports(70, 10, 1, 20, 0);
    setup_groups(8, 1, 16);
    $display("[%0d] window: reading back every written word", cycle);
    foreach (model.active_groups[i]) begin
      tbl_access(0, TBL_RESOLVE_BASE, model.active_groups[i], '0, data, err);
      check(
          !err && (data == TBL_DATA_W'((model.groups[model.active_groups[i]].versions[$].count << 16) |
                                         model.groups[model.active_groups[i]].versions[$].block)),
          $sformatf("group %0d reads %h", model.active_groups[i], data[31:0]));
    end
    foreach (list_words[a]) begin
      if (a % 16 != 0) continue;
      expected = '0;
      for (int k = 0; k < 16; k++) expected[24*k+:24] = list_words[a+k];
      tbl_access(0, TBL_RESOLVE_BASE + 1, a / 16, '0, data, err);
      check(!err && (data == expected), $sformatf("list block %0d reads %h", a / 16, data));
    end

    $display("[%0d] window: refused accesses", cycle);
    tbl_access(1, TBL_RESOLVE_BASE, 3, TBL_DATA_W'((17 << 16) | 5), data, err);
    check(err, "group count of 17 accepted");
    tbl_access(1, TBL_RESOLVE_BASE, 3, TBL_DATA_W'((2 << 16) | NUM_BLOCKS), data, err);
    check(err, "block past the end accepted");
    tbl_access(1, TBL_RESOLVE_BASE, CFG.num_mc_groups, '0, data, err);
    check(err, "group past the end accepted");
    tbl_access(0, TBL_RESOLVE_BASE + 1, NUM_BLOCKS, '0, data, err);
    check(err, "list word past the end accepted");
    tbl_access(0, TBL_RESOLVE_BASE + 2, 0, '0, data, err);
    check(err, "unused table identifier accepted");

    $display("[%0d] window: barrier with nothing in flight", cycle);
    @(negedge clk);
    tbl_barrier_req = 1'b1;
    @(negedge clk);
    tbl_barrier_req = 1'b0;
    check(tbl_barrier_done, "idle barrier not answered in the next cycle");

    $display("[%0d] window: three barriers in a row under multicast traffic", cycle);
    mix = mix_classified();
    set_actions(1, 1);
    offer(1500, mix, 80, 0, 100, 0, 0, 0, 0, 15);
    wait_cycles(500);
    for (int b = 0; b < 3; b++) begin
      @(negedge clk);
      tbl_barrier_req = 1'b1;
    end
    @(negedge clk);
    tbl_barrier_req = 1'b0;
    done_count = 0;
    for (latency = 0; done_count < 3; latency++) begin
      if (latency > 5000) fail("barriers not answered");
      if (tbl_barrier_done) done_count++;
      @(negedge clk);
    end
    $display("[%0d] window: three barriers answered after %0d cycles", cycle, latency);
    drain("window traffic");
    check_counters();
  endtask

  // Reset with multicast and monitor copies in flight
  task automatic test_reset_mcast();
    mix_t mix;
    mix = mix_classified();
    set_ports(70, 10, 1, 40, 2);
    model.routes.fill(200, 100, 10, 10, CFG.num_fab_ports, CFG.num_if);
    for (int round = 0; round < 2; round++) begin
      model.fill_filters(32, 40, 30, 20, 10, 10, 7);
      setup_groups(6, 1, 16);
      set_actions(1, 1);
      $display("[%0d] reset: multicast traffic, then reset in mid-traffic", cycle);
      offer(2000, mix, 70, 60, 60, 20, 20, 10, 10, 7);
      wait_cycles(300 + $urandom_range(300));
      check(to_send.size() > 0, "traffic ended before the reset");
      reset_and_init(1);
      $display("[%0d] reset: restarted", cycle);
      model.fill_filters(32, 40, 30, 20, 10, 10, 7);
      setup_groups(6, 1, 16);
      set_actions(1, 1);
      phase("after reset", 500, mix, 70, 60, 60, 20, 20, 10, 10, 7);
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    accepted = 0;
    enqueued = 0;
    released = 0;
    credited = 0;
    count_writes = 0;
    stall_cycles = 0;
    hold_serial = -1;
    model = new(CFG.num_if, CFG.num_fab_ports, CFG.num_mc_groups);
    set_ports(100, 0, 1, 1, 0);
    $display("resolve_%s: seed %0d", test_name, seed);
    reset_and_init();
    case (test_name)
      "random": test_random();
      "ipv6": test_ipv6();
      "ipv4": test_ipv4();
      "egress": test_egress();
      "proc": test_proc();
      "actions": test_actions();
      "sustained": test_sustained();
      "reset": test_reset();
      "ecc": test_ecc();
      "classify": test_classify();
      "monitor": test_monitor();
      "mcast": test_mcast();
      "swap": test_swap();
      "copyrate": test_copyrate();
      "mcecc": test_mcecc();
      "window": test_window();
      "reset_mcast": test_reset_mcast();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    if (errors > 0) fail($sformatf("%0d errors", errors));
    $display("PASS resolve_%s", test_name);
    $finish;
  end

endmodule
