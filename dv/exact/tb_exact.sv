// Exact match testbench

module tb_exact;

  import mzp_pkg::*;
  import exact_tb_pkg::*;

  localparam mzp_cfg_t CFG = MZP_CFG_DEFAULT;
  localparam int NUM_RAMS = 6;
  localparam int TAGS = 1 << TAG_W;
  localparam int RSP_DEPTH = 4;
  localparam int RATE_WARMUP = 32;
  localparam int WINDOW_LIMIT = 12;
  localparam int HANG_LIMIT = 2000;
  localparam real RATE_TARGET = 0.5;

  localparam int RAM_BUCKET = 0;
  localparam int RAM_BANK0 = 1;
  localparam int RAM_COUNT = 5;

  localparam bit [11:0] REG_LOOKUPS = 12'h000;
  localparam bit [11:0] REG_HITS = 12'h004;
  localparam bit [11:0] REG_MISSES = 12'h008;
  localparam bit [11:0] REG_LIMITS = 12'h00C;
  localparam bit [11:0] REG_EXCEPTIONS = 12'h010;
  localparam bit [11:0] REG_COUNT_ERRORS = 12'h014;
  localparam bit [11:0] REG_STATUS = 12'h018;

  localparam bit [TBL_ID_W-1:0] TBL_BUCKETS = TBL_EXACT_BASE;
  localparam bit [TBL_ID_W-1:0] TBL_ENTRIES = TBL_EXACT_BASE + 1;
  localparam bit [TBL_ID_W-1:0] TBL_COUNTERS = TBL_EXACT_BASE + 2;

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
  mzp_exact_req_t req;
  logic rsp_valid;
  logic rsp_ready;
  mzp_exact_rsp_t rsp;

  always #5 clk = !clk;

  mzp_exact #(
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

  // Expected answers of one lookup. With either set, the answer of the table before an update
  // (hit, id, action, limit) or after it (new_*) is accepted.
  typedef struct {
    bit egress;
    key_bits_t key;
    int len;
    bit hit;
    int id;
    action_bits_t action;
    bit limit;
    bit expect_err;
    bit either;
    bit new_hit;
    int new_id;
    action_bits_t new_action;
    bit new_limit;
  } lookup_t;

  string test_name;
  int errors;
  longint cycle;
  exact_ref_model model;
  exact_table_builder builder;

  // Scoreboard state
  lookup_t pending[TAGS];
  bit tag_busy[TAGS];
  longint accept_cycle[TAGS];
  int next_tag;
  int outstanding;
  int sent;
  int received;
  int seen_hits;
  int seen_misses;
  int seen_limits;
  int seen_errors;
  int seen_old;
  int seen_new;
  longint last_latency;
  int backpressure_pct;
  bit stream_abort;
  longint accepted_at[$];
  longint first_write_cycle;
  longint last_write_cycle;
  longint bytes_history[int][$];

  // Table window state
  int tbl_done;
  mzp_tbl_rsp_t tbl_last;
  longint tbl_rsp_cycle;
  longint window_slowest;
  longint window_latency;

  // Barrier state
  bit barrier_open;
  int barrier_dones;

  // Error reports
  int corr_reports[NUM_RAMS];
  int uncorr_reports[NUM_RAMS];
  int last_report_addr[NUM_RAMS];

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string reason);
    $display("FAIL exact_%s: %s", test_name, reason);
    $fatal(1, "exact_%s failed", test_name);
  endtask

  task automatic check(bit condition, string what);
    if (!condition) begin
      errors++;
      $display("[%0d] error: %s", cycle, what);
      if (errors > 10) fail(what);
    end
  endtask

  function automatic bit answer_is(mzp_exact_rsp_t answer, bit hit, int id, action_bits_t action);
    return !answer.err && answer.hit == hit &&
        (!hit || (int'(answer.flow_id) == id && action_bits_t'(answer.action) == action)) &&
        (hit || (answer.flow_id == '0 && answer.action == '0));
  endfunction

  function automatic void count_hit(int id, int len);
    model.count(id, len);
    if (bytes_history.exists(id)) bytes_history[id].push_back(model.bytes[id]);
  endfunction

  // Check every response against the expected answers, between clock edges
  always @(negedge clk) begin
    if (rst_n && rsp_valid && rsp_ready) begin
      lookup_t item;
      bit ok_old;
      bit ok_new;
      bit took_new;
      if (!tag_busy[rsp.tag]) begin
        check(1'b0, $sformatf("response with idle tag %0d", rsp.tag));
      end else begin
        item = pending[rsp.tag];
        took_new = 1'b0;
        if (item.expect_err) begin
          check(rsp.err && !rsp.hit && rsp.flow_id == '0 && rsp.action == '0, $sformatf(
                "tag %0d: exception expected, got err %0b hit %0b", rsp.tag, rsp.err, rsp.hit));
        end else begin
          ok_old = answer_is(rsp, item.hit, item.id, item.action);
          ok_new = item.either && answer_is(rsp, item.new_hit, item.new_id, item.new_action);
          check(ok_old || ok_new, $sformatf(
                "%s %s key %h: got err %0b hit %0b flow %0d action %h, expected hit %0b flow %0d action %h%s",
                item.egress ? "egress" : "ingress",
                item.key[0] ? "IPv6" : "IPv4",
                item.key,
                rsp.err,
                rsp.hit,
                rsp.flow_id,
                rsp.action,
                item.hit,
                item.id,
                item.action,
                item.either ? $sformatf(
                    " or hit %0b flow %0d", item.new_hit, item.new_id
                ) : ""
                ));
          if (item.either) begin
            if (accept_cycle[rsp.tag] > last_write_cycle)
              check(ok_new, $sformatf("key %h: old answer after the update", item.key));
            if (cycle < first_write_cycle)
              check(ok_old, $sformatf("key %h: new answer before the update", item.key));
            if (ok_old && !ok_new) seen_old++;
            if (ok_new && !ok_old) seen_new++;
            took_new = ok_new && !ok_old;
          end
        end
        if (rsp.err) begin
          seen_errors++;
        end else if (rsp.hit) begin
          seen_hits++;
          count_hit(took_new ? item.new_id : item.id, item.len);
        end else begin
          seen_misses++;
          if (took_new ? item.new_limit : item.limit) seen_limits++;
        end
        last_latency = cycle - accept_cycle[rsp.tag];
        tag_busy[rsp.tag] = 1'b0;
        outstanding--;
        received++;
      end
    end
  end

  // Catch a lookup that is never answered
  always @(negedge clk) begin
    if (rst_n && outstanding > 0 && backpressure_pct < 100) begin
      foreach (tag_busy[t]) begin
        if (tag_busy[t] && cycle - accept_cycle[t] > HANG_LIMIT) begin
          fail($sformatf("tag %0d unanswered %0d cycles after acceptance", t, HANG_LIMIT));
        end
      end
    end
  end

  // Count table window answers and error reports
  always @(negedge clk) begin
    if (rst_n && tbl_rsp_valid) begin
      tbl_done++;
      tbl_last = tbl_rsp;
      tbl_rsp_cycle = cycle;
    end
    if (rst_n) begin
      for (int r = 0; r < NUM_RAMS; r++) begin
        if (ram_err[r].valid) begin
          if (ram_err[r].uncorr) uncorr_reports[r]++;
          else corr_reports[r]++;
          last_report_addr[r] = int'(ram_err[r].addr);
        end
      end
    end
  end

  // Every barrier answer belongs to an open request
  always @(negedge clk) begin
    if (rst_n && tbl_barrier_done) begin
      check(barrier_open, "barrier answered without a request");
      barrier_open = 1'b0;
      barrier_dones++;
    end
    if (rst_n && tbl_barrier_req) barrier_open = 1'b1;
  end

  // Tick the background scrub every fourth cycle while asked
  bit scrub_on;
  always @(posedge clk) begin
    ram_ctl.scrub_tick <= scrub_on && (cycle % 4 == 0);
  end

  // Apply response backpressure
  always @(posedge clk) begin
    rsp_ready <= ($urandom_range(0, 99) >= backpressure_pct);
  end

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic clear_inputs();
    run = 1'b0;
    ram_ctl = '0;
    csr_req = '0;
    tbl_req_valid = 1'b0;
    tbl_req = '0;
    tbl_barrier_req = 1'b0;
    req_valid = 1'b0;
    req = '0;
  endtask

  task automatic init_rams();
    @(posedge clk);
    ram_ctl.init_start <= 1'b1;
    @(posedge clk);
    ram_ctl.init_start <= 1'b0;
    for (int i = 0; !init_done; i++) begin
      if (i > 100000) fail("initialization does not finish");
      @(posedge clk);
    end
    run <= 1'b1;
    @(posedge clk);
  endtask

  task automatic reset_and_init();
    rst_n = 1'b0;
    clear_inputs();
    foreach (tag_busy[t]) tag_busy[t] = 1'b0;
    outstanding = 0;
    wait_cycles(3);
    rst_n <= 1'b1;
    @(posedge clk);
    init_rams();
  endtask

  // One window access, answered before the next is presented
  task automatic window(bit we, bit [TBL_ID_W-1:0] table_id, int addr, bit [TBL_DATA_W-1:0] wdata,
                        output bit [TBL_DATA_W-1:0] rdata, output bit err);
    int target;
    longint presented;
    @(posedge clk);
    target = tbl_done + 1;
    tbl_req_valid <= 1'b1;
    tbl_req.we <= we;
    tbl_req.table_id <= table_id;
    tbl_req.addr <= TBL_ADDR_W'(addr);
    tbl_req.wdata <= wdata;
    @(negedge clk);
    presented = cycle;
    while (!tbl_req_ready) begin
      @(posedge clk);
      @(negedge clk);
    end
    @(posedge clk);
    tbl_req_valid <= 1'b0;
    for (int i = 0; tbl_done < target; i++) begin
      if (i > 50) fail("window access not answered");
      @(posedge clk);
    end
    window_latency = tbl_rsp_cycle - presented;
    if (window_latency > window_slowest) window_slowest = window_latency;
    rdata = tbl_last.rdata;
    err   = tbl_last.err;
  endtask

  task automatic write_word(bit [TBL_ID_W-1:0] table_id, int addr, bit [TBL_DATA_W-1:0] data);
    bit [TBL_DATA_W-1:0] rdata;
    bit err;
    window(1'b1, table_id, addr, data, rdata, err);
    check(!err, $sformatf("window write to table %0d word %0d refused", table_id, addr));
  endtask

  task automatic read_word(bit [TBL_ID_W-1:0] table_id, int addr, output bit [TBL_DATA_W-1:0] data,
                           output bit err);
    window(1'b0, table_id, addr, '0, data, err);
  endtask

  // Write the builder's pending words in order
  task automatic load(string what);
    longint start;
    int count;
    start = cycle;
    count = builder.writes.size();
    while (builder.writes.size() > 0) begin
      table_write_t word;
      word = builder.writes.pop_front();
      write_word(word.table_id, word.addr, word.data);
    end
    if (what != "")
      $display("[%0d] %s: %0d words written in %0d cycles", cycle, what, count, cycle - start);
  endtask

  task automatic csr_read(bit [11:0] offset, output bit [31:0] data);
    @(posedge clk);
    csr_req.valid <= 1'b1;
    csr_req.we <= 1'b0;
    csr_req.addr <= {CSR_BLK_EXACT, offset};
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

  // Send lookups back to back, or with random gaps
  task automatic stream(input lookup_t items[$], input int gap_pct = 0);
    @(posedge clk);
    foreach (items[i]) begin
      if (stream_abort) break;
      while ($urandom_range(
          0, 99
      ) < gap_pct) begin
        req_valid <= 1'b0;
        @(posedge clk);
      end
      while (tag_busy[next_tag]) next_tag = (next_tag + 1) % TAGS;
      pending[next_tag] = items[i];
      req_valid <= 1'b1;
      req.tag <= TAG_W'(next_tag);
      req.key <= mzp_flow_key_t'(items[i].key);
      req.crc <= flow_crc(items[i].key);
      req.egress <= items[i].egress;
      req.len <= LEN_W'(items[i].len);
      forever begin
        @(negedge clk);
        if (req_ready) break;
        @(posedge clk);
      end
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
      if (i > 50000) fail($sformatf("%0d lookups never answered", outstanding));
      @(posedge clk);
    end
  endtask

  // Expected answer of a lookup from the flow dictionary and the chain positions
  function automatic void expect_answer(bit egress, key_bits_t key, output bit hit, output int id,
                                        output action_bits_t action, output bit limit);
    bit [1:0] valid;
    hit   = model.lookup(egress, key, id, action);
    valid = builder.valid_bits(builder.bucket_of(key));
    limit = 1'b0;
    if (hit && builder.position(egress, key) > WALK_LIMIT) begin
      hit = 1'b0;
      id = 0;
      action = '0;
      limit = 1'b1;
    end else if (!hit && valid[egress] && builder.chain_length(key) > WALK_LIMIT) begin
      limit = 1'b1;
    end
  endfunction

  function automatic lookup_t expect_lookup(bit egress, key_bits_t key);
    lookup_t item;
    item = '{default: '0};
    item.egress = egress;
    item.key = key;
    item.len = $urandom_range(20, 9216);
    expect_answer(egress, key, item.hit, item.id, item.action, item.limit);
    return item;
  endfunction

  // Add a flow to the model and to the table image
  function automatic int add_flow(bit egress, key_bits_t key);
    flow_t flow;
    int id;
    flow.egress = egress;
    flow.key = key;
    flow.action = random_action();
    id = builder.add(flow);
    model.add(flow, id);
    return id;
  endfunction

  function automatic bit flow_exists(bit egress, key_bits_t key);
    int id;
    action_bits_t action;
    return model.lookup(egress, key, id, action);
  endfunction

  // Random flows of both IP versions and directions
  function automatic void random_flows(int count);
    for (int i = 0; i < count; i++) begin
      bit egress;
      key_bits_t key;
      egress = 1'($urandom);
      key = random_key($urandom_range(0, 1));
      if (!flow_exists(egress, key) && builder.can_add(key)) void'(add_flow(egress, key));
    end
  endfunction

  // A chain of flows that share one bucket, linked so that the first key ends up last
  function automatic void chain_flows(bit v6, int length, int egress_pct, ref key_bits_t keys[$],
                                      ref bit dirs[$]);
    key_bits_t base;
    int bucket;
    do begin
      base = random_key(v6);
      base[40:33] = 8'd6;
      bucket = builder.bucket_of(base);
    end while (builder.head.exists(
        bucket
    ));
    colliding_keys(base, builder.bucket_w, length + 8, keys);
    dirs.delete();
    for (int i = 0; i < length + 8; i++) begin
      dirs.push_back($urandom_range(0, 99) < egress_pct);
      if (builder.bucket_of(keys[i]) != bucket) $fatal(1, "bench: colliding keys miss the bucket");
    end
    for (int i = 0; i < length; i++) void'(add_flow(dirs[i], keys[i]));
  endfunction

  task automatic check_counters();
    bit [31:0] value;
    wait_idle();
    wait_cycles(8);
    csr_read(REG_LOOKUPS, value);
    check(value == received, $sformatf("LOOKUP_COUNT %0d, expected %0d", value, received));
    csr_read(REG_HITS, value);
    check(value == seen_hits, $sformatf("HIT_COUNT %0d, expected %0d", value, seen_hits));
    csr_read(REG_MISSES, value);
    check(value == seen_misses, $sformatf("MISS_COUNT %0d, expected %0d", value, seen_misses));
    csr_read(REG_LIMITS, value);
    check(value == seen_limits, $sformatf("WALK_LIMIT_COUNT %0d, expected %0d", value, seen_limits
          ));
    csr_read(REG_EXCEPTIONS, value);
    check(value == seen_errors, $sformatf("EXCEPTION_COUNT %0d, expected %0d", value, seen_errors));
    csr_read(REG_STATUS, value);
    check(value == 32'd1, $sformatf("STATUS %h with the unit idle, expected 1", value));
    $display(
        "[%0d] registers agree: %0d lookups, %0d hits, %0d misses (%0d at the walk limit), %0d exceptions",
        cycle, received, seen_hits, seen_misses, seen_limits, seen_errors);
  endtask

  // Read flow counters through the window and compare them with the model
  task automatic check_flow_counts(int ids[$]);
    foreach (ids[i]) begin
      bit [TBL_DATA_W-1:0] data;
      bit err;
      longint unsigned packets;
      longint unsigned bytes;
      packets = model.packets.exists(ids[i]) ? model.packets[ids[i]] : 0;
      bytes   = model.bytes.exists(ids[i]) ? model.bytes[ids[i]] : 0;
      read_word(TBL_COUNTERS, ids[i], data, err);
      check(!err && data[63:0] == packets && data[127:64] == bytes, $sformatf(
            "flow %0d counts %0d packets %0d bytes (err %0b), expected %0d and %0d",
            ids[i],
            data[63:0],
            data[127:64],
            err,
            packets,
            bytes
            ));
    end
    $display("[%0d] counters of %0d flows agree with the model", cycle, ids.size());
  endtask

  // Directed and random tests

  task automatic test_random();
    key_bits_t keys4[$];
    key_bits_t keys6[$];
    bit dirs4[$];
    bit dirs6[$];
    int ids[$];
    int count_ids[$];
    int flow_ids[$];
    lookup_t items[$];
    chain_flows(1'b0, 20, 40, keys4, dirs4);
    chain_flows(1'b1, 18, 60, keys6, dirs6);
    random_flows(CFG.num_flows - builder.entry.size());
    for (int tries = 0; tries < 100000 && builder.free_count() > 0; tries++) random_flows(1);
    check(builder.free_count() == 0, "bench: table not filled");
    builder.build();
    $display("[%0d] %0d flows in %0d buckets, longest chains %0d and %0d", cycle,
             builder.entry.size(), builder.head.size(), builder.chain_length(keys4[0]),
             builder.chain_length(keys6[0]));
    load("full table");
    foreach (builder.entry[id]) flow_ids.push_back(id);
    for (int phase = 0; phase < 2; phase++) begin
      items.delete();
      for (int i = 0; i < 3000; i++) begin
        int pick;
        pick = $urandom_range(0, 99);
        if (pick < 65) begin
          flow_t flow;
          flow = builder.entry[flow_ids[$urandom_range(0, flow_ids.size()-1)]];
          items.push_back(expect_lookup(flow.egress, flow.key));
        end else if (pick < 75) begin
          flow_t flow;
          flow = builder.entry[flow_ids[$urandom_range(0, flow_ids.size()-1)]];
          items.push_back(expect_lookup(!flow.egress, flow.key));
        end else if (pick < 85) begin
          int n;
          n = $urandom_range(0, keys4.size() - 1);
          items.push_back(expect_lookup(1'($urandom), keys4[n]));
        end else if (pick < 92) begin
          int n;
          n = $urandom_range(0, keys6.size() - 1);
          items.push_back(expect_lookup(1'($urandom), keys6[n]));
        end else begin
          items.push_back(expect_lookup(1'($urandom), random_key($urandom_range(0, 1))));
        end
      end
      backpressure_pct = (phase == 0) ? 30 : 0;
      $display("[%0d] %0d random lookups, %s", cycle, items.size(),
               (phase == 0) ? "with gaps and 30% response backpressure" : "back to back");
      scrub_on = (phase == 0);
      fork
        stream(items, (phase == 0) ? 30 : 0);
        begin
          // Barriers under traffic, each answered once
          for (int b = 0; b < 8; b++) begin
            wait_cycles(200 + $urandom_range(0, 100));
            barrier(HANG_LIMIT);
          end
        end
      join
      wait_idle();
      scrub_on = 1'b0;
    end
    backpressure_pct = 0;
    foreach (corr_reports[r]) begin
      check(corr_reports[r] == 0 && uncorr_reports[r] == 0, $sformatf(
            "RAM %0d reported errors with none injected", r));
    end
    begin
      longint request_cycle;
      longint done_cycle;
      wait_cycles(10);
      barrier_timed(1, request_cycle, done_cycle);
      check(done_cycle == request_cycle + 1, "idle barrier not answered in the next cycle");
      wait_cycles(10);
      check(!barrier_open, "barrier left open");
      $display("[%0d] %0d barriers answered, the idle one in the next cycle", cycle, barrier_dones);
    end

    // Read a sample of the table back
    begin
      int checked;
      checked = 0;
      foreach (builder.entry[id]) begin
        if ($urandom_range(0, 49) == 0) begin
          bit [TBL_DATA_W-1:0] data;
          bit err;
          read_word(TBL_ENTRIES, id, data, err);
          check(!err && data == builder.entry_word(id), $sformatf(
                "entry %0d reads back %h", id, data));
          checked++;
        end
      end
      foreach (builder.head[bucket]) begin
        if ($urandom_range(0, 49) == 0) begin
          bit [TBL_DATA_W-1:0] data;
          bit err;
          read_word(TBL_BUCKETS, bucket, data, err);
          check(!err && data == builder.bucket_word(bucket, builder.valid_bits(bucket)), $sformatf(
                "bucket %0d reads back %h", bucket, data));
          check(window_latency == 4, $sformatf(
                "idle bucket read answered after %0d cycles", window_latency));
          checked++;
        end
      end
      $display("[%0d] %0d table words read back through the window", cycle, checked);
    end

    // Refuse words past a table's end and unknown tables
    begin
      bit [TBL_DATA_W-1:0] data;
      bit err;
      read_word(TBL_ENTRIES, CFG.num_flows, data, err);
      check(err, "entry read past the table not refused");
      read_word(TBL_BUCKETS, 2 * CFG.num_flows, data, err);
      check(err, "bucket read past the table not refused");
      read_word(TBL_EXACT_BASE + 3, 0, data, err);
      check(err, "unknown table not refused");
      check(window_latency == 4, $sformatf("refusal answered after %0d cycles", window_latency));
      read_word(TBL_COUNTERS, 0, data, err);
      check(!err && window_latency == 5, $sformatf(
            "idle counter read answered after %0d cycles", window_latency));
    end

    // Counters of a sample of flows, with and without hits
    foreach (model.packets[id]) if (count_ids.size() < 48) count_ids.push_back(id);
    for (int i = 0; i < 16; i++)
      count_ids.push_back(flow_ids[$urandom_range(0, flow_ids.size()-1)]);
    check_flow_counts(count_ids);
    check_counters();
  endtask

  // Measure lookups per cycle for flows at one chain position
  task automatic measure(input lookup_t items[$], input string what, input bit window_busy,
                         output real rate);
    int first;
    bit stop;
    int window_count;
    longint start;
    first = accepted_at.size();
    stop = 1'b0;
    window_count = 0;
    start = cycle;
    window_slowest = 0;
    fork
      stream(items, 0);
      if (window_busy) begin
        int ids[$];
        foreach (builder.entry[id]) ids.push_back(id);
        while (!stop) begin
          int id;
          id = ids[$urandom_range(0, ids.size()-1)];
          write_word(TBL_ENTRIES, id, builder.entry_word(id));
          window_count++;
          if (accepted_at.size() - first >= items.size()) stop = 1'b1;
        end
      end
    join_any
    stop = 1'b1;
    wait fork;
    rate = real'(items.size() - 1 - RATE_WARMUP) /
        real'(accepted_at[first+items.size()-1] - accepted_at[first+RATE_WARMUP]);
    $display("[%0d] %s: %0.3f lookups per cycle after the first %0d (target %0.2f)%s", cycle, what,
             rate, RATE_WARMUP, RATE_TARGET, window_busy ? $sformatf
             (", %0d window writes in %0d cycles, slowest answered %0d cycles after presentation",
              window_count, cycle - start, window_slowest) : "");
    check(rate >= RATE_TARGET, $sformatf("%s: %0.3f lookups per cycle", what, rate));
    if (window_busy) begin
      check(window_slowest <= WINDOW_LIMIT, $sformatf(
            "a window access took %0d cycles, limit %0d", window_slowest, WINDOW_LIMIT));
    end
    wait_idle();
  endtask

  task automatic test_rate();
    key_bits_t chains[$][$];
    bit dirs[$];
    real rate;
    // Chains of exactly four flows, one entry per bank
    while (builder.entry.size() + 4 <= CFG.num_flows - 64) begin
      key_bits_t keys[$];
      chain_flows($urandom_range(0, 1), 4, 50, keys, dirs);
      keys = keys[0:3];
      chains.push_back(keys);
    end
    builder.build();
    load("chains of four");

    // Latency of one lookup in an idle unit: 5 cycles at an empty bucket, 4p + 5 at position p
    for (int position = 0; position <= 5; position++) begin
      lookup_t items[$];
      key_bits_t key;
      int ids[$];
      bit egress;
      int expected;
      egress = 1'b0;
      if (position == 0) begin
        do key = random_key(1'b0); while (builder.head.exists(builder.bucket_of(key)));
        expected = 5;
      end else if (position <= 4) begin
        key = chains[0][0];
        builder.chain(builder.bucket_of(key), ids);
        key = builder.entry[ids[position-1]].key;
        egress = builder.entry[ids[position-1]].egress;
        expected = 4 * position + 5;
      end else begin
        // A key of the bucket that no entry holds misses after the fourth entry
        key = chains[0][0];
        egress = !builder.entry[ids[3]].egress;
        while (builder.position(
            egress, key
        ) != 0 || !builder.valid_bits(
            builder.bucket_of(key)
        ) [egress]) begin
          key = chains[$urandom_range(0, chains.size()-1)][$urandom_range(0, 3)];
          egress = 1'($urandom);
        end
        expected = 21;
      end
      items.push_back(expect_lookup(egress, key));
      stream(items, 0);
      wait_idle();
      $display("[%0d] %s answered %0d cycles after acceptance (expected %0d)", cycle,
               position == 0 ? "empty bucket" : position <= 4 ? $sformatf("hit at position %0d",
                                                                          position)
               : "miss after four entries", last_latency, expected);
      check(last_latency == expected, $sformatf(
            "lookup answered after %0d cycles, expected %0d", last_latency, expected));
    end
    for (int position = 1; position <= 4; position++) begin
      lookup_t items[$];
      for (int i = 0; i < 2000; i++) begin
        key_bits_t key;
        int ids[$];
        flow_t flow;
        key = chains[$urandom_range(0, chains.size()-1)][0];
        builder.chain(builder.bucket_of(key), ids);
        check(ids.size() == 4, "bench: chain is not four entries long");
        flow = builder.entry[ids[position-1]];
        items.push_back(expect_lookup(flow.egress, flow.key));
        check(items[$].hit && builder.position(flow.egress, flow.key) == position,
              "bench: flow is not at its position");
      end
      measure(items, $sformatf("chain position %0d, window idle", position), 1'b0, rate);
      if (position == 4) begin
        measure(items, "chain position 4, window writing entries", 1'b1, rate);
      end
    end
    check_counters();
  endtask

  task automatic test_counters();
    key_bits_t keys[$];
    bit dirs[$];
    int flows[3];
    int ids[$];
    lookup_t items[$];
    bit [TBL_DATA_W-1:0] reads[60];
    random_flows(200);
    chain_flows(1'b1, 3, 50, keys, dirs);
    builder.build();
    load("table");
    foreach (flows[f]) begin
      flows[f] = model.ids[flow_name(dirs[f], keys[f])];
      bytes_history[flows[f]] = '{0};
      ids.push_back(flows[f]);
    end

    // Back to back on one flow, then alternating, then mixed with gaps and backpressure
    for (int i = 0; i < 400; i++) items.push_back(expect_lookup(dirs[0], keys[0]));
    $display("[%0d] 400 back-to-back hits on flow %0d", cycle, flows[0]);
    stream(items, 0);
    items.delete();
    for (int i = 0; i < 400; i++) items.push_back(expect_lookup(dirs[i%2], keys[i%2]));
    $display("[%0d] 400 hits alternating between flows %0d and %0d", cycle, flows[0], flows[1]);
    stream(items, 0);
    wait_idle();
    check_flow_counts(ids);

    // Counter reads during traffic see a packet count and the byte count that belongs to it. The
    // unit counts a hit as its answer enters the output buffer, so the reads are judged once every
    // answer has arrived.
    items.delete();
    for (int i = 0; i < 600; i++) begin
      int f;
      f = $urandom_range(0, 2);
      items.push_back(expect_lookup(dirs[f], keys[f]));
    end
    backpressure_pct = 20;
    window_slowest   = 0;
    $display("[%0d] 600 hits on three flows with counter reads in between", cycle);
    fork
      stream(items, 10);
      begin
        for (int i = 0; i < 60; i++) begin
          bit err;
          int f;
          f = i % 3;
          read_word(TBL_COUNTERS, flows[f], reads[i], err);
          check(!err, "counter read in mid-traffic failed");
        end
      end
    join
    wait_idle();
    backpressure_pct = 0;
    foreach (reads[i]) begin
      int id;
      id = flows[i%3];
      check(
          reads[i][63:0] < bytes_history[id].size() &&
            reads[i][127:64] == bytes_history[id][reads[i][63:0]],
          $sformatf(
          "flow %0d read %0d packets and %0d bytes in mid-traffic, which no moment had",
          id,
          reads[i][63:0],
          reads[i][127:64]
          ));
    end
    $display(
        "[%0d] 60 counter reads in mid-traffic each match one moment of their flow, the slowest answered %0d cycles after presentation",
        cycle, window_slowest);
    check(window_slowest <= WINDOW_LIMIT, $sformatf(
          "a counter read took %0d cycles, limit %0d", window_slowest, WINDOW_LIMIT));
    check_flow_counts(ids);

    // Set a counter near the wrap, then count through it
    write_word(TBL_COUNTERS, flows[2], {64'hFFFF_FFFF_FFFF_FFF0, 64'hFFFF_FFFF_FFFF_FFF8});
    model.set_counts(flows[2], 64'hFFFF_FFFF_FFFF_FFF8, 64'hFFFF_FFFF_FFFF_FFF0);
    bytes_history.delete(flows[2]);
    items.delete();
    for (int i = 0; i < 40; i++) items.push_back(expect_lookup(dirs[2], keys[2]));
    stream(items, 0);
    wait_idle();
    check_flow_counts(ids);
    check_counters();
  endtask

  // Apply one update while lookups of its bucket stream through
  task automatic live_update(key_bits_t pool[$], bit pool_dirs[$], bit insert, int index);
    lookup_t items[$];
    exact_ref_model old_model;
    exact_table_builder old_builder;
    flow_t flow;
    int freed;
    old_model = new();
    old_model.flows = model.flows;
    old_model.ids = model.ids;
    old_builder = new(CFG.num_flows);
    old_builder.entry = builder.entry;
    old_builder.next_of = builder.next_of;
    old_builder.head = builder.head;
    freed = -1;
    if (insert) begin
      int id;
      flow.egress = pool_dirs[index];
      flow.key = pool[index];
      flow.action = random_action();
      id = builder.insert_live(flow);
      model.add(flow, id);
    end else begin
      flow.egress = pool_dirs[index];
      flow.key = pool[index];
      model.remove(flow);
      freed = builder.delete_live(flow.egress, flow.key);
    end
    for (int i = 0; i < 150; i++) begin
      lookup_t item;
      int n;
      n = $urandom_range(0, pool.size() - 1);
      item = '{default: '0};
      item.egress = ($urandom_range(0, 9) < 8) ? pool_dirs[n] : !pool_dirs[n];
      item.key = pool[n];
      item.len = $urandom_range(20, 1500);
      item.either = 1'b1;
      begin
        exact_ref_model keep_model;
        exact_table_builder keep_builder;
        keep_model = model;
        keep_builder = builder;
        model = old_model;
        builder = old_builder;
        expect_answer(item.egress, item.key, item.hit, item.id, item.action, item.limit);
        model   = keep_model;
        builder = keep_builder;
      end
      expect_answer(item.egress, item.key, item.new_hit, item.new_id, item.new_action,
                    item.new_limit);
      items.push_back(item);
    end
    first_write_cycle = 64'h7fffffffffffffff;
    last_write_cycle  = 64'h7fffffffffffffff;
    fork
      stream(items, 0);
      begin
        wait_cycles(20);
        first_write_cycle = cycle;
        load("");
        last_write_cycle = cycle;
        check(outstanding >= 4, $sformatf("only %0d lookups in flight at the update", outstanding));
      end
    join
    wait_idle();
    // The entry is reused only after a barrier
    if (freed >= 0) begin
      barrier(50);
      builder.release_id(freed);
    end
  endtask

  // Pulse the barrier and wait for its answer
  task automatic barrier_timed(int limit, output longint request_cycle, output longint done_cycle);
    tbl_barrier_req <= 1'b1;
    @(negedge clk);
    request_cycle = cycle;
    @(posedge clk);
    tbl_barrier_req <= 1'b0;
    for (int i = 0;; i++) begin
      if (i > limit) fail($sformatf("barrier not done %0d cycles after its request", i));
      @(negedge clk);
      if (tbl_barrier_done) break;
      @(posedge clk);
    end
    done_cycle = cycle;
    @(posedge clk);
  endtask

  task automatic barrier(int limit);
    longint request_cycle;
    longint done_cycle;
    barrier_timed(limit, request_cycle, done_cycle);
  endtask

  task automatic test_update();
    key_bits_t pool[$];
    bit pool_dirs[$];
    random_flows(1500);
    chain_flows(1'b0, 6, 50, pool, pool_dirs);
    builder.build();
    load("table");
    for (int trial = 0; trial < 24; trial++) begin
      int present[$];
      int absent [$];
      foreach (pool[i]) begin
        if (flow_exists(pool_dirs[i], pool[i])) present.push_back(i);
        else absent.push_back(i);
      end
      if ((trial % 2 == 0 && absent.size() > 0) || present.size() == 0) begin
        int n;
        n = absent[$urandom_range(0, absent.size()-1)];
        $display("[%0d] insert into a chain of %0d while its bucket is looked up", cycle,
                 present.size());
        live_update(pool, pool_dirs, 1'b1, n);
      end else begin
        int n;
        n = present[$urandom_range(0, present.size()-1)];
        $display("[%0d] delete position %0d of a chain of %0d while its bucket is looked up",
                 cycle, builder.position(pool_dirs[n], pool[n]), present.size());
        live_update(pool, pool_dirs, 1'b0, n);
      end
    end
    $display("[%0d] %0d answers of the old table and %0d of the new one", cycle, seen_old,
             seen_new);
    check(seen_old > 0 && seen_new > 0, "no lookup saw both tables");
    check_counters();
  endtask

  task automatic test_barrier();
    key_bits_t keys[$];
    bit dirs[$];
    lookup_t items[$];
    int deep_id;
    longint request_cycle;
    longint done_cycle;
    bit [TBL_DATA_W-1:0] data;
    bit err;
    random_flows(300);
    chain_flows(1'b1, 16, 0, keys, dirs);
    builder.build();
    load("table");
    deep_id = model.ids[flow_name(dirs[0], keys[0])];
    check(builder.position(dirs[0], keys[0]) == 16, "bench: flow is not at position 16");

    // An idle unit answers in the next cycle
    barrier_timed(1, request_cycle, done_cycle);
    check(done_cycle == request_cycle + 1, $sformatf(
          "idle barrier answered after %0d cycles", done_cycle - request_cycle));

    for (int trial = 0; trial < 6; trial++) begin
      int earlier_count;
      bit earlier[TAGS];
      longint unsigned packets;
      items.delete();
      for (int i = 0; i < 200; i++) items.push_back(expect_lookup(dirs[0], keys[0]));
      fork
        stream(items, trial * 5);
        begin
          wait_cycles(60 + trial * 7);
          barrier_timed(400, request_cycle, done_cycle);
          packets = model.packets.exists(deep_id) ? model.packets[deep_id] : 0;
          earlier_count = 0;
          foreach (tag_busy[t]) begin
            earlier[t] = tag_busy[t] && accept_cycle[t] <= request_cycle;
            if (earlier[t]) earlier_count++;
          end
          // Answers of earlier lookups may still wait in the output buffer
          repeat (RSP_DEPTH + 2) @(posedge clk);
          @(negedge clk);
          foreach (earlier[t]) begin
            check(!earlier[t] || !tag_busy[t] || accept_cycle[t] > request_cycle, $sformatf(
                  "tag %0d accepted before the barrier is unanswered after it", t));
          end
          $display(
              "[%0d] barrier done %0d cycles after its request, %0d lookups then left in the output",
              cycle, done_cycle - request_cycle, earlier_count);
        end
      join
      wait_idle();
    end

    // The counters hold every hit accepted before the barrier once it is done
    items.delete();
    for (int i = 0; i < 120; i++) items.push_back(expect_lookup(dirs[0], keys[0]));
    stream(items, 0);
    barrier_timed(400, request_cycle, done_cycle);
    wait_idle();
    read_word(TBL_COUNTERS, deep_id, data, err);
    check(!err && data[63:0] == model.packets[deep_id], $sformatf(
          "flow %0d counts %0d packets right after the barrier, expected %0d",
          deep_id,
          data[63:0],
          model.packets[deep_id]
          ));
    check_counters();
  endtask

  task automatic test_limit();
    key_bits_t long_keys[$];
    key_bits_t exact_keys[$];
    key_bits_t one_way_keys[$];
    bit long_dirs[$];
    bit exact_dirs[$];
    bit one_way_dirs[$];
    lookup_t items[$];
    int expected_limits;
    bit [31:0] value;
    random_flows(500);
    chain_flows(1'b0, 20, 50, long_keys, long_dirs);
    chain_flows(1'b1, 16, 50, exact_keys, exact_dirs);
    chain_flows(1'b1, 18, 0, one_way_keys, one_way_dirs);
    builder.build();
    load("table");
    expected_limits = 0;
    for (int repeat_count = 0; repeat_count < 5; repeat_count++) begin
      foreach (long_keys[i]) begin
        items.push_back(expect_lookup(long_dirs[i], long_keys[i]));
        if (items[$].limit) expected_limits++;
      end
      foreach (exact_keys[i]) begin
        items.push_back(expect_lookup(exact_dirs[i], exact_keys[i]));
        if (items[$].limit) expected_limits++;
      end
      // The egress valid bit of an ingress-only chain stops the walk before it starts
      foreach (one_way_keys[i]) begin
        items.push_back(expect_lookup(1'b1, one_way_keys[i]));
        check(!items[$].limit && !items[$].hit, "bench: egress lookup of an ingress chain");
        items.push_back(expect_lookup(1'b0, one_way_keys[i]));
        if (items[$].limit) expected_limits++;
      end
    end
    items.shuffle();
    check(expected_limits > 0, "bench: no lookup reaches the walk limit");
    $display("[%0d] %0d lookups of chains of 20, 16 and 18 entries, %0d expected at the limit",
             cycle, items.size(), expected_limits);
    backpressure_pct = 25;
    stream(items, 5);
    wait_idle();
    backpressure_pct = 0;
    check(seen_limits == expected_limits, $sformatf(
          "%0d lookups at the walk limit, expected %0d", seen_limits, expected_limits));
    csr_read(REG_LIMITS, value);
    check(value == expected_limits, $sformatf(
          "WALK_LIMIT_COUNT %0d, expected %0d", value, expected_limits));
    check_counters();
  endtask

  // Flip codeword bits of one word through the RAM control
  task automatic inject(int ram, int addr, int bit0, int bit1, bit two);
    @(posedge clk);
    ram_ctl.inj_valid <= 1'b1;
    ram_ctl.inj_ram   <= 8'(RAMID_EXACT_BASE + ram);
    ram_ctl.inj_addr  <= 24'(addr);
    ram_ctl.inj_bit0  <= 10'(bit0);
    ram_ctl.inj_bit1  <= 10'(bit1);
    ram_ctl.inj_two   <= two;
    @(posedge clk);
    ram_ctl.inj_valid <= 1'b0;
    wait_cycles(20);
  endtask

  // Look up every flow of a chain, expecting an exception from the given position on
  task automatic chain_lookups(key_bits_t keys[$], bit dirs[$], int length, int bad_from,
                               int repeats);
    lookup_t items[$];
    for (int r = 0; r < repeats; r++) begin
      for (int i = 0; i < length; i++) begin
        lookup_t item;
        item = expect_lookup(dirs[i], keys[i]);
        item.expect_err = (bad_from > 0) && (builder.position(dirs[i], keys[i]) >= bad_from);
        items.push_back(item);
      end
    end
    stream(items, 0);
    wait_idle();
  endtask

  task automatic test_ecc();
    key_bits_t keys[$];
    bit dirs[$];
    int ids[$];
    int bucket;
    int second;
    int entry_code;
    int bucket_code;
    int count_code;
    int errors_before;
    bit [31:0] value;
    random_flows(1000);
    chain_flows(1'b1, 5, 50, keys, dirs);
    builder.build();
    load("table");
    bucket = builder.bucket_of(keys[0]);
    builder.chain(bucket, ids);
    second = ids[1];
    entry_code = ENTRY_W + mzp_ecc_bits(ENTRY_W);
    bucket_code = FLOW_W + 2 + mzp_ecc_bits(FLOW_W + 2);
    count_code = 128 + mzp_ecc_bits(128);

    for (int kind = 0; kind < 4; kind++) begin
      int ram;
      int addr;
      int bits[2];
      int bad_from;
      string what;
      case (kind)
        0: begin
          what = "key of the second entry";
          ram = RAM_BANK0 + second % 4;
          addr = second / 4;
          bits[0] = $urandom_range(0, KEY_W - 1);
          bits[1] = $urandom_range(0, entry_code - 1);
          bad_from = 2;
        end
        1: begin
          what = "next pointer of the second entry";
          ram = RAM_BANK0 + second % 4;
          addr = second / 4;
          bits[0] = KEY_W + 1 + ACTION_W + $urandom_range(0, FLOW_W);
          bits[1] = KEY_W + 1 + ACTION_W + $urandom_range(0, FLOW_W);
          bad_from = 2;
        end
        2: begin
          what = "head pointer of the bucket";
          ram = RAM_BUCKET;
          addr = bucket;
          bits[0] = $urandom_range(0, FLOW_W - 1);
          bits[1] = $urandom_range(0, bucket_code - 1);
          bad_from = 1;
        end
        default: begin
          what = "valid bits of the bucket";
          ram = RAM_BUCKET;
          addr = bucket;
          bits[0] = FLOW_W + $urandom_range(0, 1);
          bits[1] = $urandom_range(0, bucket_code - 1);
          bad_from = 1;
        end
      endcase
      if (bits[1] == bits[0])
        bits[1] = (bits[0] + 1) % ((ram == RAM_BUCKET) ? bucket_code : entry_code);

      // One bit is corrected and changes nothing
      corr_reports[ram] = 0;
      inject(ram, addr, bits[0], 0, 1'b0);
      chain_lookups(keys, dirs, 5, 0, 4);
      check(corr_reports[ram] > 0 && last_report_addr[ram] == addr, $sformatf(
            "%s: no corrected error reported at word %0d", what, addr));
      inject(ram, addr, bits[0], 0, 1'b0);

      // Two bits stop every walk that reads the word
      uncorr_reports[ram] = 0;
      inject(ram, addr, bits[0], bits[1], 1'b1);
      chain_lookups(keys, dirs, 5, bad_from, 4);
      check(uncorr_reports[ram] > 0, $sformatf("%s: no uncorrectable error reported", what));

      // A window read of the word fails, and a window write repairs it
      begin
        bit [TBL_DATA_W-1:0] data;
        bit err;
        read_word((ram == RAM_BUCKET) ? TBL_BUCKETS : TBL_ENTRIES,
                  (ram == RAM_BUCKET) ? bucket : second, data, err);
        check(err, $sformatf("%s: window read of the bad word succeeds", what));
      end
      if (ram == RAM_BUCKET) builder.write_bucket(bucket);
      else builder.write_entry(second);
      load("");
      chain_lookups(keys, dirs, 5, 0, 2);
      $display("[%0d] %s: one flipped bit corrected, two stop the walk, rewrite repairs", cycle,
               what);
    end

    // Scrub writes a corrected word back, after which reads find no error
    begin
      int ram;
      int addr;
      bit [TBL_DATA_W-1:0] data;
      bit err;
      ram  = RAM_BANK0 + ids[2] % 4;
      addr = ids[2] / 4;
      inject(ram, addr, $urandom_range(0, entry_code - 1), 0, 1'b0);
      corr_reports[ram] = 0;
      scrub_on = 1'b1;
      for (int i = 0; corr_reports[ram] == 0 || last_report_addr[ram] != addr; i++) begin
        if (i > 20 * CFG.num_flows) fail("scrub never reached the flipped word");
        @(posedge clk);
      end
      scrub_on = 1'b0;
      wait_cycles(20);
      corr_reports[ram] = 0;
      read_word(TBL_ENTRIES, ids[2], data, err);
      chain_lookups(keys, dirs, 5, 0, 2);
      check(!err && data == builder.entry_word(ids[2]) && corr_reports[ram] == 0,
            "the word scrub found still reads with an error");
      $display("[%0d] scrub corrected a flipped bit of entry %0d", cycle, ids[2]);
    end

    // A pointer past the last entry is never followed
    begin
      bit [TBL_DATA_W-1:0] word;
      word = builder.bucket_word(bucket, builder.valid_bits(bucket));
      word[FLOW_W-1:0] = FLOW_W'(CFG.num_flows + $urandom_range(0, 1000));
      write_word(TBL_BUCKETS, bucket, word);
      chain_lookups(keys, dirs, 5, 1, 2);
      builder.write_bucket(bucket);
      load("");
      word = builder.entry_word(second);
      word[KEY_W+1+ACTION_W+:FLOW_W+1] = {
        1'b1, FLOW_W'((1 << FLOW_W) - 1 - $urandom_range(0, 100))
      };
      write_word(TBL_ENTRIES, second, word);
      chain_lookups(keys, dirs, 5, 3, 2);
      builder.write_entry(second);
      load("");
      chain_lookups(keys, dirs, 5, 0, 1);
      $display("[%0d] head and next pointers past the last entry end the walk with an exception",
               cycle);
    end

    // A bad counter word drops the hits that meet it and is counted
    begin
      int id;
      bit [TBL_DATA_W-1:0] data;
      bit err;
      lookup_t items[$];
      id = ids[0];
      csr_read(REG_COUNT_ERRORS, value);
      errors_before = value;
      inject(RAM_COUNT, id, 3, 100, 1'b1);
      for (int i = 0; i < 10; i++) items.push_back(expect_lookup(dirs[4], keys[4]));
      stream(items, 0);
      wait_idle();
      // Counter updates trail the answers by a few cycles
      wait_cycles(10);
      check(model.ids[flow_name(dirs[4], keys[4])] == id, "bench: head flow is not the fifth key");
      csr_read(REG_COUNT_ERRORS, value);
      check(value == errors_before + 10, $sformatf(
            "COUNTER_ERROR_COUNT rose by %0d for 10 hits on a bad counter", value - errors_before));
      read_word(TBL_COUNTERS, id, data, err);
      check(err, "window read of a bad counter succeeds");
      write_word(TBL_COUNTERS, id, '0);
      model.set_counts(id, 0, 0);
      stream(items, 0);
      wait_idle();
      check_flow_counts('{id});
      $display("[%0d] bad counter word: hits dropped and counted, rewrite repairs", cycle);
    end
    check_counters();
  endtask

  // Reset in mid-traffic, with a lookup, a window read and a register read from the first cycle
  task automatic test_reset();
    lookup_t items[$];
    int flow_ids[$];
    bit [31:0] value;
    random_flows(400);
    builder.build();
    load("table");
    foreach (builder.entry[id]) flow_ids.push_back(id);
    for (int i = 0; i < 300; i++) begin
      flow_t flow;
      flow = builder.entry[flow_ids[$urandom_range(0, flow_ids.size()-1)]];
      items.push_back(expect_lookup(flow.egress, flow.key));
    end
    stream_abort = 1'b0;
    backpressure_pct = 20;
    fork
      stream(items, 0);
      begin
        wait_cycles(80);
        stream_abort = 1'b1;
      end
    join
    stream_abort = 1'b0;
    check(outstanding > 0, "no lookup in flight at the reset");
    // A window access in flight as well
    tbl_req_valid <= 1'b1;
    tbl_req.we <= 1'b0;
    tbl_req.table_id <= TBL_ENTRIES;
    tbl_req.addr <= TBL_ADDR_W'(flow_ids[0]);
    @(posedge clk);
    $display("[%0d] reset with %0d lookups and a window read in flight", cycle, outstanding);
    rst_n = 1'b0;
    clear_inputs();
    foreach (tag_busy[t]) tag_busy[t] = 1'b0;
    outstanding = 0;
    backpressure_pct = 0;
    wait_cycles(3);
    check(!tbl_rsp_valid && !rsp_valid && !tbl_barrier_done, "outputs active in reset");
    model = new();
    builder = new(CFG.num_flows);
    received = 0;
    seen_hits = 0;
    seen_misses = 0;
    seen_limits = 0;
    seen_errors = 0;

    // Present a lookup and a window read from the first cycle after reset
    begin
      key_bits_t key;
      int target;
      bit lookup_taken;
      bit window_taken;
      key = random_key(1'b0);
      rst_n <= 1'b1;
      while (tag_busy[next_tag]) next_tag = (next_tag + 1) % TAGS;
      pending[next_tag] = expect_lookup(1'b0, key);
      req_valid <= 1'b1;
      req.tag <= TAG_W'(next_tag);
      req.key <= mzp_flow_key_t'(key);
      req.crc <= flow_crc(key);
      req.egress <= 1'b0;
      req.len <= LEN_W'(pending[next_tag].len);
      tbl_req_valid <= 1'b1;
      tbl_req.we <= 1'b0;
      tbl_req.table_id <= TBL_ENTRIES;
      tbl_req.addr <= TBL_ADDR_W'(flow_ids[0]);
      target = tbl_done + 1;
      @(posedge clk);
      fork
        csr_read(REG_STATUS, value);
        begin
          @(posedge clk);
          ram_ctl.init_start <= 1'b1;
          @(posedge clk);
          ram_ctl.init_start <= 1'b0;
        end
      join
      check(value == 32'd0, $sformatf("STATUS %h during initialization, expected 0", value));
      lookup_taken = 1'b0;
      window_taken = 1'b0;
      for (int i = 0; !(lookup_taken && window_taken); i++) begin
        if (i > 100000) fail("lookup or window access not taken after reset");
        if (i == 0 || init_done) run <= init_done;
        @(negedge clk);
        if (!lookup_taken && req_ready) begin
          check(init_done && run, "lookup accepted before initialization and run");
          lookup_taken = 1'b1;
          tag_busy[next_tag] = 1'b1;
          accept_cycle[next_tag] = cycle;
          outstanding++;
          sent++;
          next_tag = (next_tag + 1) % TAGS;
        end
        if (!window_taken && tbl_req_ready) begin
          check(init_done, "window access accepted before initialization");
          window_taken = 1'b1;
        end
        @(posedge clk);
        if (lookup_taken) req_valid <= 1'b0;
        if (window_taken) tbl_req_valid <= 1'b0;
      end
      for (int i = 0; tbl_done < target; i++) begin
        if (i > 50) fail("window read after reset not answered");
        @(posedge clk);
      end
      check(!tbl_last.err && tbl_last.rdata == '0, "entry after reset does not read as zero");
      wait_idle();
      $display("[%0d] lookup and window read from the first cycle after reset answered", cycle);
    end
    csr_read(REG_LOOKUPS, value);
    check(value == 1, $sformatf("LOOKUP_COUNT %0d after reset and one lookup", value));

    // Load a new table and run traffic again
    flow_ids.delete();
    items.delete();
    random_flows(400);
    builder.build();
    load("table after reset");
    foreach (builder.entry[id]) flow_ids.push_back(id);
    for (int i = 0; i < 600; i++) begin
      flow_t flow;
      flow = builder.entry[flow_ids[$urandom_range(0, flow_ids.size()-1)]];
      items.push_back(expect_lookup($urandom_range(0, 9) < 8 ? flow.egress : !flow.egress, flow.key
                      ));
    end
    backpressure_pct = 20;
    stream(items, 10);
    wait_idle();
    backpressure_pct = 0;
    check_flow_counts(flow_ids[0:15]);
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
    stream_abort = 1'b0;
    scrub_on = 1'b0;
    window_slowest = 0;
    first_write_cycle = 64'h7fffffffffffffff;
    last_write_cycle = 64'h7fffffffffffffff;
    model = new();
    builder = new(CFG.num_flows);
    $display("exact_%s: starting", test_name);
    reset_and_init();
    $display("[%0d] initialization done", cycle);
    case (test_name)
      "random": test_random();
      "rate": test_rate();
      "counters": test_counters();
      "update": test_update();
      "barrier": test_barrier();
      "limit": test_limit();
      "ecc": test_ecc();
      "reset": test_reset();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    wait_idle();
    check(received == sent || test_name == "reset", $sformatf(
          "%0d lookups sent, %0d answered", sent, received));
    if (errors != 0) fail($sformatf("%0d errors", errors));
    $display("PASS exact_%s", test_name);
    $finish;
  end

  // Give up on a hung run
  initial begin
    #400ms;
    fail("time limit");
  end

endmodule
