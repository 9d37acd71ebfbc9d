// General filter testbench

module tb_gfilter #(
    parameter int RULES = 256
);

  import mzp_pkg::*;
  import gfilter_tb_pkg::*;

  localparam mzp_cfg_t CFG = '{
      num_if: MZP_CFG_DEFAULT.num_if,
      num_fab_ports: MZP_CFG_DEFAULT.num_fab_ports,
      num_classes: MZP_CFG_DEFAULT.num_classes,
      num_flows: MZP_CFG_DEFAULT.num_flows,
      num_rules: RULES,
      num_chunks: MZP_CFG_DEFAULT.num_chunks,
      num_desc: MZP_CFG_DEFAULT.num_desc,
      route_node_words: MZP_CFG_DEFAULT.route_node_words,
      route_root_bits: MZP_CFG_DEFAULT.route_root_bits,
      num_mc_groups: MZP_CFG_DEFAULT.num_mc_groups,
      num_proc_queues: MZP_CFG_DEFAULT.num_proc_queues,
      free_cache_depth: MZP_CFG_DEFAULT.free_cache_depth,
      rob_beats: MZP_CFG_DEFAULT.rob_beats,
      rd_outstanding: MZP_CFG_DEFAULT.rd_outstanding,
      commit_depth: MZP_CFG_DEFAULT.commit_depth,
      reorder_depth: MZP_CFG_DEFAULT.reorder_depth,
      fab_rx_fifo_cells: MZP_CFG_DEFAULT.fab_rx_fifo_cells
  };
  localparam int NUM_RAMS = 6;
  localparam int TAGS = 1 << TAG_W;
  localparam int NUM_BOUNDS = 2 * RULES;
  localparam int MAP_ROWS = NUM_BOUNDS + 1;

  // Latencies from the specification: lookup answer and last table read after acceptance
  localparam int ANSWER_LATENCY = (RULES == 64) ? 29 : (RULES == 512) ? 38 : 35;
  localparam int LAST_READ = ANSWER_LATENCY - 3;
  localparam int WINDOW_ENTRY_LIMIT = 8;
  localparam int WINDOW_LIMIT = WINDOW_ENTRY_LIMIT + ANSWER_LATENCY;
  localparam int BARRIER_TO_ANSWER = ANSWER_LATENCY - LAST_READ + 1;
  localparam int RSP_DEPTH = ANSWER_LATENCY + 1;

  logic clk = 1'b0;
  logic rst_n;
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
  logic req_valid;
  logic req_ready;
  mzp_gf_req_t req;
  logic rsp_valid;
  logic rsp_ready;
  mzp_gf_rsp_t rsp;

  always #5 clk = !clk;

  mzp_gfilter #(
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
      .req_valid       (req_valid),
      .req_ready       (req_ready),
      .req             (req),
      .rsp_valid       (rsp_valid),
      .rsp_ready       (rsp_ready),
      .rsp             (rsp)
  );

  typedef struct {
    gf_key_t key;
    gf_result_t old_result;
    gf_result_t new_result;
    bit either;
    bit expect_err;
    bit maybe_err;
    longint seq;
  } lookup_t;

  typedef struct {
    int ram;
    int addr;
    bit uncorr;
  } err_report_t;

  typedef struct {
    string name;
    int field;
    int mem;
    int addr;
    int data_w;
  } word_t;

  string test_name;
  int errors;
  longint cycle;

  // Bench view of the two banks
  gf_table_builder builder;
  gf_ref_model bank_model[2];
  bit [511:0] bank_image[2][int];
  int active;
  gf_rule current_rules[$];

  // Scoreboard
  lookup_t pending[TAGS];
  bit tag_busy[TAGS];
  longint accept_cycle[TAGS];
  longint accepted_at[$];
  int next_tag;
  int outstanding;
  int sent;
  int received;
  int seen_excl;
  int seen_mon;
  int seen_err;
  int backpressure_pct;
  bit stream_stop;
  bit swap_open;
  longint seq_count;
  longint newest_old_seq;
  longint oldest_new_seq;
  int seen_old;
  int seen_new;
  int telling;
  longint latency_limit;
  int slowest_answer;

  // Window and barrier state
  int tbl_done;
  mzp_tbl_rsp_t tbl_last;
  longint tbl_rsp_cycle;
  int barrier_requests;
  int barrier_answers;
  longint barrier_answer_cycle;
  err_report_t reports[$];
  int monitor_outstanding;
  longint window_presented;
  bit window_took_cycle;
  int taken_cycles;

  // Word with two flipped bits, whose readers must answer with an error
  bit damage_on;
  word_t damage;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string reason);
    $display("FAIL gfilter_%s: %s", test_name, reason);
    $fatal(1, "gfilter_%s failed", test_name);
  endtask

  task automatic check(bit condition, string what);
    if (!condition) begin
      errors++;
      $display("[%0d] error: %s", cycle, what);
      if (errors > 10) fail(what);
    end
  endtask

  function automatic bit result_equal(gf_result_t expected);
    if (rsp.err) return 1'b0;
    if (rsp.excl_hit != expected.excl_hit || rsp.mon_hit != expected.mon_hit) return 1'b0;
    if (expected.excl_hit && (int'(rsp.excl_rule) != expected.excl_rule ||
                              ACTION_W'(rsp.excl_action) != expected.excl_action))
      return 1'b0;
    if (expected.mon_hit && (int'(rsp.mon_rule) != expected.mon_rule ||
                             ACTION_W'(rsp.mon_action) != expected.mon_action))
      return 1'b0;
    if (!expected.excl_hit && (rsp.excl_rule != '0 || rsp.excl_action != '0)) return 1'b0;
    if (!expected.mon_hit && (rsp.mon_rule != '0 || rsp.mon_action != '0)) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit same_result(gf_result_t a, gf_result_t b);
    return a.excl_hit == b.excl_hit && a.mon_hit == b.mon_hit &&
        (!a.excl_hit || (a.excl_rule == b.excl_rule && a.excl_action == b.excl_action)) &&
        (!a.mon_hit || (a.mon_rule == b.mon_rule && a.mon_action == b.mon_action));
  endfunction

  function automatic string describe_key(gf_key_t key);
    return $sformatf(
        "v6 %0b src %h dst %h proto %0d ports %0d %0d egress %0b src %0d port %0d if %0d",
        key.v6,
        key.src_addr,
        key.dst_addr,
        key.proto,
        key.src_port,
        key.dst_port,
        key.egress,
        key.src,
        key.in_port,
        key.in_if
    );
  endfunction

  function automatic string show(gf_result_t r);
    return $sformatf(
        "excl %0b rule %0d action %h, mon %0b rule %0d action %h",
        r.excl_hit,
        r.excl_rule,
        r.excl_action,
        r.mon_hit,
        r.mon_rule,
        r.mon_action
    );
  endfunction

  // Check every response against the reference answers, between clock edges
  always @(negedge clk) begin
    if (rst_n && rsp_valid && rsp_ready) begin
      lookup_t item;
      bit ok_old;
      bit ok_new;
      if (!tag_busy[rsp.tag]) begin
        check(1'b0, $sformatf("response with idle tag %0d", rsp.tag));
      end else begin
        item   = pending[rsp.tag];
        ok_old = result_equal(item.old_result);
        ok_new = item.either && result_equal(item.new_result);
        if (item.expect_err) begin
          check(
              rsp.err && !rsp.excl_hit && !rsp.mon_hit && rsp.excl_action == '0 &&
                rsp.mon_action == '0,
              $sformatf(
              "tag %0d: error answer expected, got err %0b excl %0b mon %0b",
              rsp.tag,
              rsp.err,
              rsp.excl_hit,
              rsp.mon_hit
              ));
        end else if (item.maybe_err && rsp.err) begin
          check(!rsp.excl_hit && !rsp.mon_hit, "error answer with a hit");
        end else begin
          check(ok_old || ok_new, $sformatf(
                "tag %0d key %s: got err %0b excl %0b rule %0d action %h mon %0b rule %0d action %h, expected %s%s",
                rsp.tag,
                describe_key(
                    item.key
                ),
                rsp.err,
                rsp.excl_hit,
                rsp.excl_rule,
                rsp.excl_action,
                rsp.mon_hit,
                rsp.mon_rule,
                rsp.mon_action,
                show(
                    item.old_result
                ),
                item.either ? {" or ", show(
                    item.new_result
                )} : ""
                ));
          if (item.either && ok_old && !ok_new) begin
            seen_old++;
            if (item.seq > newest_old_seq) newest_old_seq = item.seq;
          end
          if (item.either && ok_new && !ok_old) begin
            seen_new++;
            if (item.seq < oldest_new_seq) oldest_new_seq = item.seq;
          end
        end
        if (rsp.err) seen_err++;
        if (rsp.excl_hit) seen_excl++;
        if (rsp.mon_hit) seen_mon++;
        if (cycle - accept_cycle[rsp.tag] > slowest_answer)
          slowest_answer = int'(cycle - accept_cycle[rsp.tag]);
        if (latency_limit > 0) begin
          check(cycle - accept_cycle[rsp.tag] <= latency_limit, $sformatf(
                "tag %0d answered %0d cycles after acceptance, limit %0d",
                rsp.tag,
                cycle - accept_cycle[rsp.tag],
                latency_limit
                ));
        end
        tag_busy[rsp.tag] = 1'b0;
        outstanding--;
        received++;
      end
    end
  end

  // Collect window answers, barrier answers and error reports
  always @(negedge clk) begin
    if (rst_n) begin
      if (tbl_rsp_valid) begin
        tbl_done++;
        tbl_last = tbl_rsp;
        tbl_rsp_cycle = cycle;
      end
      if (tbl_barrier_done) begin
        barrier_answers++;
        barrier_answer_cycle = cycle;
      end
      for (int r = 0; r < NUM_RAMS; r++) begin
        if (ram_err[r].valid) reports.push_back('{r, int'(ram_err[r].addr), ram_err[r].uncorr});
      end
      check(irq_evt == '0, "unexpected event pulse");
    end
  end

  // A window access may leave one lookup cycle empty, and only after waiting seven cycles
  always @(negedge clk) begin
    if (!rst_n) begin
      monitor_outstanding = 0;
    end else begin
      if (run && init_done && req_valid && !req_ready && monitor_outstanding < RSP_DEPTH) begin
        check(
            window_presented >= 0 && cycle - window_presented >= WINDOW_ENTRY_LIMIT &&
              !window_took_cycle,
            $sformatf(
            "lookup refused with room for it, window access presented %0d cycles earlier",
            cycle - window_presented
            ));
        window_took_cycle = 1'b1;
        taken_cycles++;
      end
      if (req_valid && req_ready) monitor_outstanding++;
      if (rsp_valid && rsp_ready) monitor_outstanding--;
    end
  end

  always @(posedge clk) begin
    rsp_ready <= ($urandom_range(0, 99) >= backpressure_pct);
  end

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic clear_scoreboard();
    foreach (tag_busy[t]) tag_busy[t] = 1'b0;
    outstanding = 0;
    sent = 0;
    received = 0;
    seen_excl = 0;
    seen_mon = 0;
    seen_err = 0;
  endtask

  task automatic reset_and_init(bit keep_inputs = 1'b0);
    rst_n = 1'b0;
    run = 1'b0;
    ram_ctl = '0;
    csr_req = '0;
    tbl_barrier_req = 1'b0;
    if (!keep_inputs) begin
      tbl_req_valid = 1'b0;
      tbl_req = '0;
      req_valid = 1'b0;
      req = '0;
    end
    clear_scoreboard();
    bank_image[0].delete();
    bank_image[1].delete();
    bank_model[0] = new();
    bank_model[1] = new();
    active = 0;
    wait_cycles(3);
    rst_n <= 1'b1;
    @(posedge clk);
    ram_ctl.init_start <= 1'b1;
    @(posedge clk);
    ram_ctl.init_start <= 1'b0;
    for (int i = 0; !init_done; i++) begin
      if (i > 20000) fail("initialization does not finish");
      @(negedge clk);
      if (!init_done) begin
        check(!req_ready, "lookup ready during initialization");
        check(!tbl_req_ready, "window ready during initialization");
      end
      @(posedge clk);
    end
    run <= 1'b1;
    if (!keep_inputs) @(posedge clk);
  endtask

  // One window access, answered before the next
  task automatic window_access(bit we, int table_id, int addr, bit [511:0] data,
                               output bit [511:0] rdata, output bit err, output int latency);
    longint presented;
    int target;
    tbl_req_valid <= 1'b1;
    tbl_req.we <= we;
    tbl_req.table_id <= TBL_ID_W'(table_id);
    tbl_req.addr <= TBL_ADDR_W'(addr);
    tbl_req.wdata <= data;
    target = tbl_done + 1;
    @(negedge clk);
    presented = cycle;
    window_presented = cycle;
    window_took_cycle = 1'b0;
    while (!tbl_req_ready) begin
      @(posedge clk);
      @(negedge clk);
    end
    @(posedge clk);
    tbl_req_valid <= 1'b0;
    for (int i = 0; tbl_done < target; i++) begin
      if (i > 4 * WINDOW_LIMIT) fail($sformatf("window access to table %0d unanswered", table_id));
      @(posedge clk);
    end
    window_presented = -1;
    rdata = tbl_last.rdata;
    err = tbl_last.err;
    latency = int'(tbl_rsp_cycle - presented);
  endtask

  task automatic window_write(int table_id, int addr, bit [511:0] data);
    bit [511:0] rdata;
    bit err;
    int latency;
    window_access(1'b1, table_id, addr, data, rdata, err, latency);
    check(!err, $sformatf("window write to table %0d word %0d refused", table_id, addr));
  endtask

  task automatic window_read(int table_id, int addr, output bit [511:0] data, output bit err);
    int latency;
    window_access(1'b0, table_id, addr, '0, data, err, latency);
  endtask

  task automatic csr_read(bit [11:0] offset, output bit [31:0] data);
    @(posedge clk);
    csr_req.valid <= 1'b1;
    csr_req.we <= 1'b0;
    csr_req.addr <= {CSR_BLK_GFILTER, offset};
    @(posedge clk);
    csr_req.valid <= 1'b0;
    for (int i = 0;; i++) begin
      if (i > 16) fail("register read not answered");
      @(negedge clk);
      if (csr_rsp.ack) break;
      @(posedge clk);
    end
    check(!csr_rsp.err, $sformatf("register %h answered with an error", offset));
    data = csr_rsp.rdata;
    @(posedge clk);
  endtask

  // Write a rule set into the shadow bank, through the window
  task automatic load_rules(gf_rule rules[$]);
    table_write_t writes[$];
    longint start;
    int shadow;
    shadow = 1 - active;
    builder.build(rules);
    builder.diff(bank_image[shadow], writes);
    start = cycle;
    foreach (writes[i]) window_write(writes[i].table_id, writes[i].addr, writes[i].data);
    bank_image[shadow] = builder.image;
    bank_model[shadow] = new();
    bank_model[shadow].rules = rules;
    $display("[%0d] %0d rules written to bank %0d in %0d window writes, %0d cycles", cycle,
             rules.size(), shadow, writes.size(), cycle - start);
  endtask

  task automatic swap_banks();
    swap_open = 1'b1;
    window_write(TBL_SWAP, 0, '0);
    active = 1 - active;
    swap_open = 1'b0;
  endtask

  task automatic barrier(output int wait_cycles_taken);
    int target;
    longint requested;
    target = barrier_answers + 1;
    tbl_barrier_req <= 1'b1;
    @(negedge clk);
    requested = cycle;
    @(posedge clk);
    tbl_barrier_req <= 1'b0;
    barrier_requests++;
    for (int i = 0; barrier_answers < target; i++) begin
      if (i > 4 * ANSWER_LATENCY) fail("barrier not answered");
      @(posedge clk);
    end
    wait_cycles_taken = int'(barrier_answer_cycle - requested);
  endtask

  // Build a rule set and put it in service
  task automatic install(gf_rule rules[$]);
    int taken;
    load_rules(rules);
    swap_banks();
    barrier(taken);
    current_rules = rules;
  endtask

  function automatic void random_rules(int count, ref gf_rule rules[$]);
    bit [127:0] seeds[$];
    rules.delete();
    for (int i = 0; i < 4; i++) seeds.push_back(random128());
    for (int i = 0; i < count; i++) rules.push_back(random_rule(seeds));
  endfunction

  // Pick a value of a range near its ends, inside it, or anywhere
  function automatic bit [127:0] value_near(bit [127:0] lo, bit [127:0] hi, bit [127:0] top);
    case ($urandom_range(
        0, 7
    ))
      0: return lo;
      1: return hi;
      2: return (lo == 0) ? lo : lo - 1;
      3: return (hi == top) ? hi : hi + 1;
      4: return lo + (random128() % (hi - lo + 1));
      5: return (hi - lo < 4) ? lo : lo + 1;
      6: return (hi - lo < 4) ? hi : hi - 1;
      default: return random128() & top;
    endcase
  endfunction

  // Random key, mostly aimed at the boundaries of a rule
  function automatic gf_key_t random_key(gf_rule rules[$]);
    gf_key_t key;
    key.v6 = $urandom_range(0, 1);
    key.src_addr = random128();
    key.dst_addr = random128();
    key.src_port = 16'($urandom);
    key.dst_port = 16'($urandom);
    key.proto = ($urandom_range(0, 1)) ? 8'($urandom) : 8'(($urandom_range(0, 1)) ? 6 : 17);
    key.egress = $urandom_range(0, 1);
    key.src = ($urandom_range(0, 15) == 0) ? 2'd3 : 2'($urandom_range(0, 2));
    key.in_port = 5'($urandom);
    key.in_if = ($urandom_range(0, 1)) ? 8'($urandom_range(0, 7)) : 8'($urandom);
    if (rules.size() > 0 && $urandom_range(0, 9) < 8) begin
      gf_rule rule;
      bit [127:0] lo;
      bit [127:0] hi;
      rule = rules[$urandom_range(0, rules.size()-1)];
      if ($urandom_range(0, 9) != 0) key.v6 = rule.v6;
      for (int f = 0; f < NUM_RANGE_FIELDS; f++) begin
        bit [127:0] value;
        rule.range_of(f, lo, hi);
        if ($urandom_range(0, 4) == 0) rule = rules[$urandom_range(0, rules.size()-1)];
        rule.range_of(f, lo, hi);
        value = value_near(lo, hi, (f < 2) ? '1 : 128'(16'hFFFF));
        case (f)
          0: key.src_addr = value;
          1: key.dst_addr = value;
          2: key.src_port = value[15:0];
          default: key.dst_port = value[15:0];
        endcase
      end
      if (!rule.proto_any && $urandom_range(0, 4) != 0) key.proto = rule.proto;
      if ($urandom_range(0, 4) != 0) begin
        case (rule.in_kind)
          IN_LINE: begin
            key.src = SRC_LINE;
            if (!rule.in_any) key.in_if = rule.in_value;
          end
          IN_FABRIC: begin
            key.src = SRC_FABRIC;
            if (!rule.in_any) key.in_port = rule.in_value[4:0];
          end
          IN_PROC: key.src = SRC_PROC;
          default: ;
        endcase
        if (rule.direction != DIR_ANY) key.egress = (rule.direction == DIR_EGRESS);
      end
    end
    if (!key.v6) begin
      key.src_addr[95:0] = '0;
      key.dst_addr[95:0] = '0;
    end
    return key;
  endfunction

  function automatic lookup_t expect_key(gf_key_t key);
    lookup_t item;
    item = '{default: '0};
    item.key = key;
    item.old_result = bank_model[active].lookup(key);
    return item;
  endfunction

  // Send lookups back to back or with gaps. Expectations are settled at acceptance, when the
  // bank of the lookup is known to be the old one, the new one, or one of the two during a swap.
  task automatic stream(input gf_key_t keys[$], input int gap_pct = 0);
    @(posedge clk);
    foreach (keys[i]) begin
      lookup_t item;
      if (stream_stop) break;
      while ($urandom_range(
          0, 99
      ) < gap_pct) begin
        req_valid <= 1'b0;
        @(posedge clk);
      end
      while (tag_busy[next_tag]) begin
        next_tag = (next_tag + 1) % TAGS;
        if (outstanding >= TAGS) @(posedge clk);
      end
      req_valid <= 1'b1;
      req.tag <= TAG_W'(next_tag);
      req.key <= '{
          src_addr: keys[i].src_addr,
          dst_addr: keys[i].dst_addr,
          proto: keys[i].proto,
          src_l4: keys[i].src_port,
          dst_l4: keys[i].dst_port,
          v6: keys[i].v6
      };
      req.egress <= keys[i].egress;
      req.src <= mzp_src_e'(keys[i].src);
      req.in_port <= keys[i].in_port;
      req.in_if <= keys[i].in_if;
      forever begin
        @(negedge clk);
        if (req_ready) break;
        @(posedge clk);
      end
      item = '{default: '0};
      item.key = keys[i];
      item.old_result = bank_model[active].lookup(keys[i]);
      if (swap_open) begin
        item.either = 1'b1;
        item.new_result = bank_model[1-active].lookup(keys[i]);
      end
      if (damage_on) item.expect_err = reads_word(keys[i], damage, active);
      if (!swap_open && !same_result(item.old_result, bank_model[1-active].lookup(keys[i])))
        telling++;
      item.seq = seq_count++;
      pending[next_tag] = item;
      tag_busy[next_tag] = 1'b1;
      accept_cycle[next_tag] = cycle;
      accepted_at.push_back(cycle);
      outstanding++;
      sent++;
      next_tag = (next_tag + 1) % TAGS;
      @(posedge clk);
    end
    req_valid <= 1'b0;
  endtask

  task automatic wait_idle();
    for (int i = 0; outstanding > 0; i++) begin
      if (i > 20000) fail($sformatf("%0d lookups never answered", outstanding));
      @(posedge clk);
    end
  endtask

  task automatic random_lookups(int count, int gap_pct);
    gf_key_t keys[$];
    for (int i = 0; i < count; i++) keys.push_back(random_key(current_rules));
    stream(keys, gap_pct);
  endtask

  task automatic check_counters();
    bit [31:0] value;
    wait_idle();
    csr_read(12'h000, value);
    check(value == received, $sformatf("LOOKUP_COUNT %0d, expected %0d", value, received));
    csr_read(12'h004, value);
    check(value == seen_excl, $sformatf("EXCL_HIT_COUNT %0d, expected %0d", value, seen_excl));
    csr_read(12'h008, value);
    check(value == seen_mon, $sformatf("MON_HIT_COUNT %0d, expected %0d", value, seen_mon));
    csr_read(12'h00C, value);
    check(value == seen_err, $sformatf("ERROR_COUNT %0d, expected %0d", value, seen_err));
    csr_read(12'h010, value);
    check(value == active, $sformatf("BANK %0d, expected %0d", value, active));
    csr_read(12'h018, value);
    check(value == RULES, $sformatf("RULE_COUNT %0d, expected %0d", value, RULES));
    $display("[%0d] counters agree: %0d lookups, %0d exclusive hits, %0d monitor hits, %0d errors",
             cycle, received, seen_excl, seen_mon, seen_err);
  endtask

  // Read back table words of the shadow bank and refuse bad accesses
  task automatic check_window_reads(int count);
    int key;
    int shadow;
    int checked;
    bit [511:0] data;
    bit err;
    shadow  = 1 - active;
    checked = 0;
    if (bank_image[shadow].first(key)) begin
      do begin
        if ($urandom_range(0, bank_image[shadow].size() - 1) < count) begin
          window_read(key / 65536, key % 65536, data, err);
          check(!err && data == bank_image[shadow][key], $sformatf(
                "table %0d word %0d reads %h, wrote %h",
                key / 65536,
                key % 65536,
                data,
                bank_image[shadow][key]
                ));
          checked++;
        end
      end while (bank_image[shadow].next(
          key
      ));
    end
    window_read(TBL_BOUNDS, NUM_BOUNDS, data, err);
    check(err, "boundary past the end not refused");
    window_read(TBL_MAP + 6, MAP_ROWS, data, err);
    check(err, "map row past the end not refused");
    window_read(TBL_PROTO, PROTO_ROWS, data, err);
    check(err, "protocol row past the end not refused");
    window_read(TBL_INPUT, INPUT_ROWS, data, err);
    check(err, "input row past the end not refused");
    window_read(TBL_ACTION, RULES, data, err);
    check(err, "action past the end not refused");
    window_read(TBL_MASK, 1, data, err);
    check(err, "mask word 1 not refused");
    window_read(44, 0, data, err);
    check(err, "unused table 44 not refused");
    window_read(TBL_SWAP, 0, data, err);
    check(!err && data == 512'(active), "table 47 does not read the active bank");
    $display("[%0d] %0d table words of bank %0d read back, bad accesses refused", cycle, checked,
             shadow);
  endtask

  // Random rule sets against the linear scan
  task automatic test_random();
    gf_rule rules[$];
    int sizes[4];
    sizes = '{RULES, $urandom_range(1, RULES), 12, RULES / 2};
    foreach (sizes[s]) begin
      random_rules(sizes[s], rules);
      install(rules);
      backpressure_pct = (s % 2) ? 30 : 0;
      latency_limit = (backpressure_pct == 0) ? ANSWER_LATENCY : 0;
      $display("[%0d] %0d rules, lookups with gaps%s", cycle, rules.size(),
               backpressure_pct > 0 ? " and backpressure" : "");
      random_lookups(1500, 20);
      if (s % 2) begin
        // Read the shadow bank back while lookups stream
        fork
          random_lookups(1500, 0);
          check_window_reads(40);
        join
      end else begin
        random_lookups(1500, 0);
        wait_idle();
        check_window_reads(40);
      end
      wait_idle();
      latency_limit = 0;
    end
    check(seen_excl > 0 && seen_mon > 0, "no exclusive or no monitor hits seen");

    // Damage words of the last rule set that lookups read
    for (int trial = 0; trial < 4; trial++) begin
      gf_key_t key;
      word_t   word;
      pick_word($urandom_range(0, 7), $urandom_range(0, 1), key, word);
      damage_word(key, word, trial);
    end
    check_counters();
  endtask

  // Cycles per accepted lookup over a back-to-back stream
  task automatic measure(int count, bit window_busy, output real rate, output int window_slowest);
    gf_key_t keys[$];
    int first;
    bit stop;
    int accesses;
    window_slowest = 0;
    accesses = 0;
    for (int i = 0; i < count; i++) keys.push_back(random_key(current_rules));
    first = accepted_at.size();
    stop  = 1'b0;
    fork
      begin
        stream(keys, 0);
        stop = 1'b1;
      end
      if (window_busy) begin
        while (!stop) begin
          bit [511:0] data;
          bit err;
          int latency;
          window_access(1'b0, TBL_MAP, $urandom_range(0, MAP_ROWS - 1), '0, data, err, latency);
          if (latency > window_slowest) window_slowest = latency;
          accesses++;
        end
      end
    join
    wait_idle();
    rate = real'(accepted_at[first+count-1] - accepted_at[first]) / real'(count - 1);
    if (window_busy) $display("[%0d] %0d window reads during the stream", cycle, accesses);
  endtask

  task automatic test_rate();
    gf_rule rules[$];
    real rate;
    int window_slowest;
    random_rules(RULES, rules);
    install(rules);
    backpressure_pct = 0;
    latency_limit = ANSWER_LATENCY;
    measure(3000, 1'b0, rate, window_slowest);
    $display(
        "[%0d] %0d rules: %0.3f cycles per lookup, window idle (limit 1.0), answered within %0d cycles",
        cycle, RULES, rate, slowest_answer);
    check(rate <= 1.0, $sformatf("%0.3f cycles per lookup with the window idle", rate));
    check(slowest_answer == ANSWER_LATENCY, $sformatf(
          "answers within %0d cycles, specified %0d", slowest_answer, ANSWER_LATENCY));
    latency_limit = 0;
    measure(3000, 1'b1, rate, window_slowest);
    $display("[%0d] %0.3f cycles per lookup with the window reading back to back (limit %0.3f)",
             cycle, rate, 8.0 / 7.0);
    $display("[%0d] window accesses answered within %0d cycles of presentation (limit %0d)", cycle,
             window_slowest, WINDOW_LIMIT);
    check(rate <= 8.0 / 7.0, $sformatf("%0.3f cycles per lookup with the window busy", rate));
    check(window_slowest <= WINDOW_LIMIT, "window access waited too long");
    check_counters();
  endtask

  // Swap banks under traffic: every answer comes from the old or the new rule set as its bank says
  task automatic test_swap();
    gf_rule rules[$];
    random_rules(RULES / 2, rules);
    install(rules);
    for (int round = 0; round < 4; round++) begin
      gf_rule next_rules[$];
      int taken;
      bit stop;
      int old_count;
      random_rules((round % 2) ? RULES : $urandom_range(1, RULES), next_rules);
      newest_old_seq = -1;
      oldest_new_seq = 64'h7fffffffffffffff;
      old_count = seen_old;
      backpressure_pct = (round % 2) ? 20 : 0;
      stop = 1'b0;
      stream_stop = 1'b0;
      fork
        begin
          while (!stop) random_lookups(64, (round == 3) ? 30 : 0);
        end
        begin
          // Fill the shadow bank while the old set answers, then swap and wait for the barrier.
          // Keys aim at both sets so that many answers tell the two apart.
          current_rules = {current_rules, next_rules};
          load_rules(next_rules);
          wait_cycles(20);
          check(outstanding > 4, "no lookups in flight at the swap");
          swap_banks();
          current_rules = next_rules;
          barrier(taken);
          $display("[%0d] round %0d: swapped to bank %0d, barrier after %0d cycles", cycle, round,
                   active, taken);
          check(taken <= LAST_READ + 1, $sformatf("barrier took %0d cycles", taken));
          wait_cycles(200);
          stop = 1'b1;
          stream_stop = 1'b1;
        end
      join
      stream_stop = 1'b0;
      wait_idle();
      check(
          newest_old_seq < oldest_new_seq, $sformatf(
          "an old answer (lookup %0d) after a new one (lookup %0d)", newest_old_seq, oldest_new_seq
          ));
    end
    check(telling > 1000, $sformatf("only %0d answers told the two banks apart", telling));
    $display("[%0d] %0d answers told the banks apart, %0d old and %0d new answers during swaps",
             cycle, telling, seen_old, seen_new);
    check_counters();
  endtask

  // Barriers: idle, under traffic, back to back and under backpressure
  task automatic test_barrier();
    gf_rule rules[$];
    int taken;
    random_rules(RULES / 4, rules);
    install(rules);
    barrier(taken);
    check(taken == 1, $sformatf("idle barrier answered after %0d cycles, expected 1", taken));
    for (int trial = 0; trial < 12; trial++) begin
      bit stop;
      stop = 1'b0;
      backpressure_pct = (trial % 3 == 2) ? 90 : 0;
      fork
        begin
          while (!stop) random_lookups(32, trial % 2 ? 40 : 0);
        end
        begin
          longint requested;
          int first;
          int count;
          wait_cycles($urandom_range(20, 60));
          count = (trial % 4 == 3) ? 3 : 1;
          first = barrier_answers;
          tbl_barrier_req <= 1'b1;
          @(negedge clk);
          requested = cycle;
          repeat (count - 1) begin
            @(posedge clk);
            @(negedge clk);
          end
          @(posedge clk);
          tbl_barrier_req <= 1'b0;
          barrier_requests += count;
          for (int i = 0; barrier_answers < first + count; i++) begin
            if (i > 2 * ANSWER_LATENCY) fail("barrier under traffic not answered");
            @(posedge clk);
          end
          check(barrier_answer_cycle - requested <= LAST_READ + count, $sformatf(
                "barrier answered %0d cycles after its request", barrier_answer_cycle - requested));
          // Every lookup accepted up to the request has made its last table read
          if (backpressure_pct == 0) begin
            repeat (BARRIER_TO_ANSWER) @(posedge clk);
            @(negedge clk);
            foreach (tag_busy[t]) begin
              check(!tag_busy[t] || accept_cycle[t] > requested, $sformatf(
                    "tag %0d, accepted %0d cycles before the barrier, unanswered after it",
                    t,
                    requested - accept_cycle[t]
                    ));
            end
          end
          stop = 1'b1;
        end
      join
      backpressure_pct = 0;
      wait_idle();
    end
    wait_cycles(4);
    check(barrier_answers == barrier_requests, $sformatf(
          "%0d barrier answers for %0d requests", barrier_answers, barrier_requests));
    $display("[%0d] %0d barriers answered", cycle, barrier_answers);
    check_counters();
  endtask

  // Inject one or two flipped bits into a word and check what lookups of it return
  task automatic inject(int field, int mem, int addr, int bit0, int bit1, bit two);
    ram_ctl.inj_valid <= 1'b1;
    ram_ctl.inj_ram   <= 8'(RAMID_GFILTER_BASE + field);
    ram_ctl.inj_addr  <= 24'(mem * 4096 + addr);
    ram_ctl.inj_bit0  <= 10'(bit0);
    ram_ctl.inj_bit1  <= 10'(bit1);
    ram_ctl.inj_two   <= two;
    @(posedge clk);
    ram_ctl.inj_valid <= 1'b0;
    wait_cycles(12);
  endtask

  // Does a lookup of this key read the word
  function automatic bit reads_word(gf_key_t key, word_t word, int bank);
    bit [127:0] value[4];
    gf_result_t result;
    int positions[$];
    value[0] = key.src_addr;
    value[1] = key.dst_addr;
    value[2] = 128'(key.src_port);
    value[3] = 128'(key.dst_port);
    if (word.field < NUM_RANGE_FIELDS) begin
      if (word.mem == 0) begin
        return bank * MAP_ROWS + builder.interval(word.field, value[word.field]) == word.addr;
      end
      builder.search_path(word.field, value[word.field], positions);
      foreach (positions[p]) begin
        int mem;
        int index;
        int words;
        bound_location(NUM_BOUNDS, positions[p], mem, index);
        words = (mem <= 2) ? 1 : (1 << (mem - 2));
        if (mem == word.mem && bank * words + index == word.addr) return 1'b1;
      end
      return 1'b0;
    end
    if (word.field == 4) begin
      if (word.mem == 0) return bank * PROTO_ROWS + int'({key.v6, key.proto}) == word.addr;
      return bank * INPUT_ROWS + input_row(key) == word.addr;
    end
    if (word.mem == 2) return 1'b1;
    result = bank_model[bank].lookup(key);
    if (word.mem == 0) return result.excl_hit && bank * RULES + result.excl_rule == word.addr;
    return result.mon_hit && bank * RULES + result.mon_rule == word.addr;
  endfunction

  function automatic int input_row(gf_key_t key);
    int source;
    case (key.src)
      SRC_LINE: source = key.in_if;
      SRC_FABRIC: source = 256 + key.in_port;
      SRC_PROC: source = 288;
      default: source = 289;
    endcase
    return (key.egress ? INPUT_SOURCE_ROWS : 0) + source;
  endfunction

  // Pick a key with hits and one word of kind 0 to 7 that its lookup reads: a map row or a
  // boundary of a range field, the protocol or input row, an action or the mask
  task automatic pick_word(int kind, bit boundary, output gf_key_t key, output word_t word);
    gf_result_t result;
    int positions[$];
    bit [127:0] value;
    do begin
      key = random_key(current_rules);
      result = bank_model[active].lookup(key);
    end while (!(result.excl_hit && result.mon_hit) && $urandom_range(
        0, 19
    ) != 0);
    word.field = (kind < 4) ? kind : (kind < 6) ? 4 : 5;
    case (kind)
      0, 1, 2, 3: begin
        value = (kind == 0) ? key.src_addr : (kind == 1) ? key.dst_addr :
            (kind == 2) ? 128'(key.src_port) : 128'(key.dst_port);
        if (!boundary) begin
          word.name = $sformatf("field %0d map row", kind);
          word.mem = 0;
          word.addr = active * MAP_ROWS + builder.interval(kind, value);
          word.data_w = RULES;
        end else begin
          int index;
          int pick;
          builder.search_path(kind, value, positions);
          pick = positions[$urandom_range(0, positions.size()-1)];
          bound_location(NUM_BOUNDS, pick, word.mem, index);
          word.addr   = active * ((word.mem <= 2) ? 1 : (1 << (word.mem - 2))) + index;
          word.name   = $sformatf("field %0d boundary %0d (level %0d)", kind, pick, word.mem - 1);
          word.data_w = (kind < 2) ? 129 : 17;
        end
      end
      4: begin
        word.name = "protocol row";
        word.mem = 0;
        word.addr = active * PROTO_ROWS + int'({key.v6, key.proto});
        word.data_w = RULES;
      end
      5: begin
        word.name = "input row";
        word.mem = 1;
        word.addr = active * INPUT_ROWS + input_row(key);
        word.data_w = RULES;
      end
      6: begin
        word.name = result.excl_hit ? "exclusive action" : "exclusive mask";
        word.mem = result.excl_hit ? 0 : 2;
        word.addr = result.excl_hit ? active * RULES + result.excl_rule : active;
        word.data_w = result.excl_hit ? ACTION_W : RULES;
      end
      default: begin
        word.name = result.mon_hit ? "monitor action" : "exclusive mask";
        word.mem = result.mon_hit ? 1 : 2;
        word.addr = result.mon_hit ? active * RULES + result.mon_rule : active;
        word.data_w = result.mon_hit ? ACTION_W : RULES;
      end
    endcase
    check(reads_word(key, word, active), $sformatf("bench: key does not read its %s", word.name));
  endtask

  // Flip one bit of the word, then two, and check the answers of lookups that read it
  task automatic damage_word(gf_key_t key, word_t word, int trial);
    gf_key_t keys[$];
    int bit0;
    int bit1;
    int reads;
    int errors_before;
    bit0 = $urandom_range(0, word.data_w - 1);
    bit1 = (bit0 + $urandom_range(1, word.data_w - 1)) % word.data_w;

    // One bit: corrected, reported, and invisible to the answers
    reports.delete();
    inject(word.field, word.mem, word.addr, bit0, 0, 1'b0);
    keys.delete();
    for (int i = 0; i < 30; i++) begin
      keys.push_back(key);
      keys.push_back(random_key(current_rules));
    end
    errors_before = seen_err;
    stream(keys, 0);
    wait_idle();
    wait_cycles(4);
    check(seen_err == errors_before, $sformatf(
          "%s: a corrected word gave an error answer", word.name));
    check(reports.size() > 0, $sformatf("%s: no error report", word.name));
    foreach (reports[r]) begin
      check(
          reports[r].ram == word.field && reports[r].addr == word.mem * 4096 + word.addr &&
            !reports[r].uncorr,
          $sformatf(
          "%s: report from RAM %0d word %h uncorr %0b, expected RAM %0d word %h",
          word.name,
          reports[r].ram,
          reports[r].addr,
          reports[r].uncorr,
          word.field,
          word.mem * 4096 + word.addr
          ));
    end
    inject(word.field, word.mem, word.addr, bit0, 0, 1'b0);

    // Two bits: every lookup that reads the word answers with an error, the others are untouched
    reports.delete();
    inject(word.field, word.mem, word.addr, bit0, bit1, 1'b1);
    keys.delete();
    for (int i = 0; i < 30; i++) begin
      keys.push_back(key);
      keys.push_back(random_key(current_rules));
    end
    reads = 0;
    errors_before = seen_err;
    foreach (keys[i]) begin
      if (reads_word(keys[i], word, active)) reads++;
    end
    damage = word;
    damage_on = 1'b1;
    stream(keys, 0);
    wait_idle();
    damage_on = 1'b0;
    wait_cycles(4);
    check(seen_err - errors_before == reads, $sformatf(
          "%s: %0d error answers, %0d lookups read the word",
          word.name,
          seen_err - errors_before,
          reads
          ));
    check(
        reports.size() > 0 && reports[0].uncorr && reports[0].ram == word.field &&
          reports[0].addr == word.mem * 4096 + word.addr,
        $sformatf("%s: uncorrectable error not reported", word.name));
    inject(word.field, word.mem, word.addr, bit0, bit1, 1'b1);
    $display("[%0d] trial %0d: %s, %0d of 60 lookups read it", cycle, trial, word.name, reads);
  endtask

  task automatic test_ecc();
    gf_rule rules[$];
    random_rules(RULES < 40 ? RULES : 40, rules);
    install(rules);
    for (int trial = 0; trial < 16; trial++) begin
      gf_key_t key;
      word_t   word;
      pick_word(trial % 8, trial >= 8, key, word);
      damage_word(key, word, trial);
    end
    check_counters();
  endtask

  // Flip one bit in every word of a range field that one key reads, then look the key up in
  // back-to-back cycles, so that every memory of the field reports again before its last report
  // has been passed on
  task automatic test_ecc_burst();
    gf_rule rules[$];
    random_rules(RULES < 40 ? RULES : 40, rules);
    install(rules);
    for (int field = 0; field < NUM_RANGE_FIELDS; field++) begin
      gf_key_t key;
      gf_key_t keys[$];
      word_t map_word;
      word_t words[$];
      int positions[$];
      int bits[$];
      int per_word[int];
      bit [127:0] value;
      int lookups;

      // Pick the key's map row and every boundary on its search path
      pick_word(field, 1'b0, key, map_word);
      words.push_back(map_word);
      value = (field == 0) ? key.src_addr : (field == 1) ? key.dst_addr :
          (field == 2) ? 128'(key.src_port) : 128'(key.dst_port);
      builder.search_path(field, value, positions);
      foreach (positions[p]) begin
        word_t word;
        int index;
        bound_location(NUM_BOUNDS, positions[p], word.mem, index);
        word.field = field;
        word.addr = active * ((word.mem <= 2) ? 1 : (1 << (word.mem - 2))) + index;
        word.data_w = (field < 2) ? 129 : 17;
        word.name =
            $sformatf("field %0d boundary %0d (level %0d)", field, positions[p], word.mem - 1);
        check(reads_word(key, word, active), $sformatf("bench: key does not read its %s", word.name
              ));
        words.push_back(word);
      end

      // Flip one bit of each, then look the key up in every cycle
      foreach (words[w]) begin
        bits.push_back($urandom_range(0, words[w].data_w - 1));
        inject(words[w].field, words[w].mem, words[w].addr, bits[w], 0, 1'b0);
      end
      reports.delete();
      lookups = 40;
      keys.delete();
      repeat (lookups) keys.push_back(key);
      stream(keys, 0);
      wait_idle();
      wait_cycles(lookups * words.size() + 20);

      // Every read of a flipped word is reported once, as corrected, with its address
      check(reports.size() == lookups * words.size(), $sformatf(
            "field %0d: %0d reports for %0d lookups of %0d flipped words",
            field,
            reports.size(),
            lookups,
            words.size()
            ));
      foreach (reports[r]) begin
        if (reports[r].ram != field || reports[r].uncorr) begin
          fail($sformatf(
               "field %0d: report from RAM %0d uncorr %0b", field, reports[r].ram, reports[r].uncorr
               ));
        end
        per_word[reports[r].addr] = per_word.exists(reports[r].addr) ?
            per_word[reports[r].addr] + 1 : 1;
      end
      foreach (words[w]) begin
        int addr = words[w].mem * 4096 + words[w].addr;
        check(per_word.exists(addr) && per_word[addr] == lookups, $sformatf(
              "field %0d: %s reported %0d times in %0d lookups",
              field,
              words[w].name,
              per_word.exists(
                  addr
              ) ? per_word[addr] : 0,
              lookups
              ));
      end
      $display("[%0d] field %0d: %0d flipped words, %0d reports for %0d lookups", cycle, field,
               words.size(), reports.size(), lookups);

      // Flip the bits back
      foreach (words[w]) inject(words[w].field, words[w].mem, words[w].addr, bits[w], 0, 1'b0);
    end
    check_counters();
  endtask

  // Reset in mid-traffic, with a lookup and a window access waiting from the first cycle after it
  task automatic test_reset();
    gf_rule rules[$];
    int taken;
    random_rules(RULES / 2, rules);
    install(rules);
    fork
      random_lookups(400, 0);
      begin
        wait_cycles(100);
        stream_stop = 1'b1;
      end
    join
    stream_stop = 1'b0;
    check(outstanding > 0, "no lookup in flight at the reset");
    $display("[%0d] reset with %0d lookups in flight", cycle, outstanding);

    // Hold a lookup and a window write at the inputs through reset and initialization
    rst_n <= 1'b0;
    @(posedge clk);
    req_valid <= 1'b1;
    req <= '0;
    req.tag <= '0;
    tbl_req_valid <= 1'b1;
    tbl_req.we <= 1'b1;
    tbl_req.table_id <= TBL_ID_W'(TBL_ACTION);
    tbl_req.addr <= '0;
    tbl_req.wdata <= 512'h1234;
    reset_and_init(1'b1);
    check(dut.valid_pipe == '0, "lookups survive the reset");
    // The held lookup is accepted once the unit runs, and every table reads as zero
    forever begin
      @(negedge clk);
      if (req_ready) break;
      @(posedge clk);
    end
    pending[0] = expect_key('{default: '0});
    pending[0].key.src = SRC_LINE;
    tag_busy[0] = 1'b1;
    accept_cycle[0] = cycle;
    outstanding++;
    sent++;
    @(posedge clk);
    req_valid <= 1'b0;
    forever begin
      @(negedge clk);
      if (tbl_req_ready) break;
      @(posedge clk);
    end
    @(posedge clk);
    tbl_req_valid <= 1'b0;
    wait_idle();
    wait_cycles(WINDOW_LIMIT);
    check(tbl_last.err == 1'b0, "window write after reset refused");
    bank_image[1][gf_table_builder::key_of(TBL_ACTION, 0)] = 512'h1234;
    check_window_reads(bank_image[1].size());
    random_rules(RULES / 2, rules);
    install(rules);
    random_lookups(1000, 10);
    barrier(taken);
    check_counters();
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    errors = 0;
    cycle = 0;
    backpressure_pct = 0;
    next_tag = 0;
    stream_stop = 1'b0;
    swap_open = 1'b0;
    damage_on = 1'b0;
    window_presented = -1;
    window_took_cycle = 1'b0;
    taken_cycles = 0;
    seq_count = 0;
    seen_old = 0;
    seen_new = 0;
    telling = 0;
    latency_limit = 0;
    slowest_answer = 0;
    tbl_done = 0;
    barrier_requests = 0;
    barrier_answers = 0;
    builder = new(RULES);
    $display("gfilter_%s: starting with %0d rules", test_name, RULES);
    reset_and_init();
    $display("[%0d] initialization done", cycle);
    case (test_name)
      "random": test_random();
      "rate": test_rate();
      "swap": test_swap();
      "barrier": test_barrier();
      "ecc": test_ecc();
      "ecc_burst": test_ecc_burst();
      "reset": test_reset();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    wait_idle();
    check(received == sent, $sformatf("%0d lookups sent, %0d answered", sent, received));
    if (errors != 0) fail($sformatf("%0d errors", errors));
    $display("PASS gfilter_%s", test_name);
    $finish;
  end

  // Give up on a hung run
  initial begin
    #2000ms;
    fail("time limit");
  end

endmodule
