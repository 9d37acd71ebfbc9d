// Route lookup testbench

module tb_route;

  import mzp_pkg::*;
  import route_tb_pkg::*;

  localparam mzp_cfg_t CFG = MZP_CFG_DEFAULT;
  localparam int NUM_RAMS = 9;
  localparam int TAGS = 1 << TAG_W;
  localparam int LOAD_LIMIT = 400000;
  localparam int RATE_WARMUP = 48;
  localparam int LATENCY_LIMIT = 220;
  localparam int WINDOW_RSP_LIMIT = 9;
  localparam int DRAIN_TO_ANSWER = 8;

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
  logic drain_req;
  logic drain_done;
  logic req_valid;
  logic req_ready;
  mzp_route_req_t req;
  logic rsp_valid;
  logic rsp_ready;
  mzp_route_rsp_t rsp;

  always #5 clk = !clk;

  mzp_route #(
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
      .tbl_barrier_req (drain_req),
      .tbl_barrier_done(drain_done),
      .req_valid       (req_valid),
      .req_ready       (req_ready),
      .req             (req),
      .rsp_valid       (rsp_valid),
      .rsp_ready       (rsp_ready),
      .rsp             (rsp)
  );

  typedef struct {
    bit v6;
    bit [127:0] addr;
    bit hit;
    result_bits_t result;
    bit either;
    bit new_hit;
    result_bits_t new_result;
    bit expect_err;
  } lookup_t;

  string test_name;
  int errors;
  longint cycle;
  route_table_builder builder;
  route_ref_model model;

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
  int seen_errors;
  longint fastest[2];
  longint slowest[2];
  int backpressure_pct;
  longint first_write_cycle;
  longint swap_done_cycle;
  int seen_old;
  int seen_new;
  bit stream_abort;
  longint accepted_at[$];
  longint latency_limit;
  bit window_stop;

  // Table port state
  int tbl_sent;
  int tbl_done;
  int tbl_errors;
  bit [63:0] image[bit [63:0]];
  mzp_tbl_rsp_t tbl_last;
  longint tbl_rsp_cycle;

  always @(posedge clk) cycle <= cycle + 1;

  // Barrier answers seen at the port
  int barrier_answers = 0;

  task automatic fail(string reason);
    $display("FAIL route_%s: %s", test_name, reason);
    $fatal(1, "route_%s failed", test_name);
  endtask

  task automatic check(bit condition, string what);
    if (!condition) begin
      errors++;
      $display("[%0d] error: %s", cycle, what);
      if (errors > 10) fail(what);
    end
  endtask

  // Check every response against the reference answers, sampled between clock edges
  always @(negedge clk) begin
    if (rst_n && rsp_valid && rsp_ready) begin
      lookup_t item;
      bit ok_old;
      bit ok_new;
      if (!tag_busy[rsp.tag]) begin
        check(1'b0, $sformatf("response with idle tag %0d", rsp.tag));
      end else begin
        item = pending[rsp.tag];
        cover_answer(item);
        if (item.expect_err) begin
          check(rsp.err && !rsp.hit, $sformatf(
                "tag %0d: exception expected, got err %0b hit %0b", rsp.tag, rsp.err, rsp.hit));
        end else begin
          ok_old = !rsp.err && rsp.hit == item.hit && (!item.hit || rsp.result == item.result);
          ok_new = !rsp.err && rsp.hit == item.new_hit &&
              (!item.new_hit || rsp.result == item.new_result);
          if (!item.either) begin
            check(ok_old, $sformatf(
                  "%s %h: got err %0b hit %0b %h, expected hit %0b %h",
                  item.v6 ? "IPv6" : "IPv4",
                  item.addr,
                  rsp.err,
                  rsp.hit,
                  rsp.result,
                  item.hit,
                  item.result
                  ));
          end else begin
            check(ok_old || ok_new, $sformatf("%h: answer is neither old nor new", item.addr));
            if (accept_cycle[rsp.tag] > swap_done_cycle) begin
              check(ok_new, $sformatf("%h: old answer after the swap", item.addr));
            end
            if (cycle < first_write_cycle)
              check(ok_old, $sformatf("%h: new answer early", item.addr));
            if (ok_old && !ok_new) seen_old++;
            if (ok_new && !ok_old) seen_new++;
          end
        end
        if (latency_limit > 0) begin
          check(cycle - accept_cycle[rsp.tag] <= latency_limit, $sformatf(
                "tag %0d answered %0d cycles after acceptance, limit %0d",
                rsp.tag,
                cycle - accept_cycle[rsp.tag],
                latency_limit
                ));
        end
        if (cycle - accept_cycle[rsp.tag] < fastest[item.v6])
          fastest[item.v6] = cycle - accept_cycle[rsp.tag];
        if (cycle - accept_cycle[rsp.tag] > slowest[item.v6])
          slowest[item.v6] = cycle - accept_cycle[rsp.tag];
        if (rsp.err) begin
          seen_errors++;
        end else if (rsp.hit) begin
          seen_hits++;
        end else begin
          seen_misses++;
        end
        tag_busy[rsp.tag] = 1'b0;
        outstanding--;
        received++;
      end
    end
  end

  // Cover points of the test plan

  covergroup cg_route_answer with function sample (bit v6, int kind, int depth4, int depth6,
                                                  bit overtaken);
    cp_family: coverpoint v6 {bins ipv4 = {1'b0}; bins ipv6 = {1'b1};}
    cp_kind: coverpoint kind {bins miss = {0}; bins hit = {1}; bins error = {2};}
    x_family_kind: cross cp_family, cp_kind;
    cp_depth4: coverpoint depth4 {bins root = {0}; bins middle = {[1:4]}; bins last = {5};}
    cp_depth6: coverpoint depth6 {
      bins root = {0};
      bins upper = {[1:14]};
      bins lower = {[15:28]};
      bins last = {29};
    }
    cp_order: coverpoint overtaken {bins in_order = {1'b0}; bins overtaken = {1'b1};}
  endgroup

  covergroup cg_route_load with function sample (int in_flight);
    cp_in_flight: coverpoint in_flight {
      bins alone = {1};
      bins some = {[2:15]};
      bins more = {[16:23]};
      bins full = {24};
    }
  endgroup

  covergroup cg_route_barrier with function sample (bit busy);
    cp_busy: coverpoint busy {bins idle = {1'b0}; bins busy = {1'b1};}
  endgroup

  covergroup cg_route_window with function sample (bit write, int table_id);
    cp_write: coverpoint write {bins read = {1'b0}; bins write = {1'b1};}
    cp_table: coverpoint table_id {
      bins root4 = {TBL_ROUTE_ROOT4};
      bins root6 = {TBL_ROUTE_ROOT6};
      bins bank = {[TBL_ROUTE_BANK0 : TBL_ROUTE_BANK0 + 5]};
      bins result = {TBL_ROUTE_RESULT};
    }
    x_write_table: cross cp_write, cp_table;
  endgroup

  cg_route_answer cover_answers = new;
  cg_route_load cover_load = new;
  cg_route_barrier cover_barrier = new;
  cg_route_window cover_window = new;

  // Lookups in flight as the port sees them
  int in_flight = 0;
  always @(posedge clk) begin
    if (!rst_n) begin
      in_flight <= 0;
    end else begin
      if (req_valid && req_ready) cover_load.sample(in_flight + 1 - int'(rsp_valid && rsp_ready));
      in_flight <= in_flight + int'(req_valid && req_ready) - int'(rsp_valid && rsp_ready);
      if (drain_req) cover_barrier.sample(in_flight != 0);
      if (tbl_req_valid && tbl_req_ready) cover_window.sample(tbl_req.we, int'(tbl_req.table_id));
    end
  end

  // Kind, depth in the model's trie and order of one answer
  function automatic void cover_answer(lookup_t item);
    int kind;
    int depth;
    bit overtaken;
    kind = rsp.err ? 2 : (rsp.hit ? 1 : 0);
    depth = (builder != null && !rsp.err) ? nodes_read(item.v6, item.addr) : -1;
    overtaken = 1'b0;
    foreach (tag_busy[t]) begin
      if (tag_busy[t] && t != int'(rsp.tag) && accept_cycle[t] < accept_cycle[rsp.tag])
        overtaken = 1'b1;
    end
    cover_answers.sample(item.v6, kind, item.v6 ? -1 : depth, item.v6 ? depth : -1, overtaken);
  endfunction

  c_route_response_held :
  cover property (@(posedge clk) disable iff (!rst_n) rsp_valid && !rsp_ready);
  c_route_request_held :
  cover property (@(posedge clk) disable iff (!rst_n) run && req_valid && !req_ready);

  // Count table port responses
  always @(negedge clk) begin
    if (rst_n && tbl_rsp_valid) begin
      tbl_done++;
      tbl_last = tbl_rsp;
      tbl_rsp_cycle = cycle;
      if (tbl_rsp.err) tbl_errors++;
    end
  end

  // Catch a lookup that is never answered as soon as it overruns the limit
  always @(negedge clk) begin
    if (rst_n && latency_limit > 0) begin
      foreach (tag_busy[t]) begin
        if (tag_busy[t] && cycle - accept_cycle[t] > latency_limit) begin
          fail($sformatf(
               "tag %0d (%s %h) unanswered %0d cycles after acceptance, limit %0d",
               t,
               pending[t].v6 ? "IPv6" : "IPv4",
               pending[t].addr,
               cycle - accept_cycle[t],
               latency_limit
               ));
        end
      end
    end
  end

  // Apply response backpressure
  always @(posedge clk) begin
    rsp_ready <= ($urandom_range(0, 99) >= backpressure_pct);
  end

  // Handshakes are judged between clock edges, where every input is settled
  task automatic wait_table_ready();
    forever begin
      @(negedge clk);
      if (tbl_req_ready) break;
      @(posedge clk);
    end
    @(posedge clk);
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic reset_and_init();
    rst_n = 1'b0;
    run = 1'b0;
    ram_ctl = '0;
    csr_req = '0;
    tbl_req_valid = 1'b0;
    tbl_req = '0;
    drain_req = 1'b0;
    req_valid = 1'b0;
    req = '0;
    foreach (tag_busy[t]) tag_busy[t] = 1'b0;
    outstanding = 0;
    wait_cycles(3);
    rst_n <= 1'b1;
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

  // Write table words through the window, one per cycle
  task automatic load(input table_write_t writes[$], input int first = 0);
    int target;
    @(posedge clk);
    target = tbl_sent + writes.size() - first;
    for (int i = first; i < writes.size(); i++) begin
      tbl_req_valid <= 1'b1;
      tbl_req.we <= 1'b1;
      tbl_req.table_id <= writes[i].table_id;
      tbl_req.addr <= TBL_ADDR_W'(writes[i].addr);
      tbl_req.wdata <= TBL_DATA_W'(writes[i].data);
      image[{32'(writes[i].table_id), 32'(writes[i].addr)}] = writes[i].data;
      wait_table_ready();
      tbl_sent++;
    end
    tbl_req_valid <= 1'b0;
    for (int i = 0; tbl_done < target; i++) begin
      if (i > 100) fail("table writes not answered");
      @(posedge clk);
    end
  endtask

  task automatic table_read(bit [TBL_ID_W-1:0] table_id, int addr, output bit [63:0] data,
                            output bit err);
    int target;
    @(posedge clk);
    target = tbl_done + 1;
    tbl_req_valid <= 1'b1;
    tbl_req.we <= 1'b0;
    tbl_req.table_id <= table_id;
    tbl_req.addr <= TBL_ADDR_W'(addr);
    wait_table_ready();
    tbl_sent++;
    tbl_req_valid <= 1'b0;
    for (int i = 0; tbl_done < target; i++) begin
      if (i > 20) fail("table read not answered");
      @(posedge clk);
    end
    data = tbl_last.rdata[63:0];
    err  = tbl_last.err;
  endtask

  task automatic csr_read(bit [11:0] offset, output bit [31:0] data);
    @(posedge clk);
    csr_req.valid <= 1'b1;
    csr_req.we <= 1'b0;
    csr_req.addr <= {CSR_BLK_ROUTE, offset};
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
      req.v6 <= items[i].v6;
      req.addr <= items[i].addr;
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
      if (i > 20000) fail($sformatf("%0d lookups never answered", outstanding));
      @(posedge clk);
    end
  endtask

  function automatic lookup_t expect_lookup(bit v6, bit [127:0] addr);
    lookup_t item;
    item = '{default: '0};
    item.v6 = v6;
    item.addr = v6 ? addr : {addr[127:96], 96'd0};
    item.hit = model.lookup(v6, item.addr, item.result);
    return item;
  endfunction

  // Pick an address under a random prefix, or anywhere
  function automatic bit [127:0] address_near(bit v6);
    bit [127:0] addr;
    addr = {$urandom, $urandom, $urandom, $urandom};
    if (model.prefixes[v6].size() > 0 && $urandom_range(0, 9) < 8) begin
      route_prefix_t prefix;
      prefix = model.prefixes[v6][$urandom_range(0, model.prefixes[v6].size()-1)];
      addr   = (prefix.addr & prefix_mask(prefix.len)) | (addr & ~prefix_mask(prefix.len));
    end
    if (!v6) addr[95:0] = '0;
    return addr;
  endfunction

  function automatic void add_prefix(bit v6, bit [127:0] addr, int len);
    route_prefix_t prefix;
    prefix.v6 = v6;
    prefix.len = len;
    prefix.addr = addr & prefix_mask(len);
    prefix.result = random_result();
    model.add(prefix);
    builder.add(prefix);
  endfunction

  function automatic void insert_prefix(bit v6, bit [127:0] addr, int len);
    route_prefix_t prefix;
    prefix.v6 = v6;
    prefix.len = len;
    prefix.addr = addr & prefix_mask(len);
    prefix.result = random_result();
    model.add(prefix);
    builder.insert_live(prefix);
  endfunction

  // Random prefixes, partly clustered so that nodes are shared
  task automatic random_table(int count4, int count6);
    bit [127:0] seeds[2][8];
    bit seen[string];
    foreach (seeds[v, i]) seeds[v][i] = {$urandom, $urandom, $urandom, $urandom};
    for (int i = 0; i < count4 + count6; i++) begin
      bit v6;
      bit [127:0] addr;
      int len;
      string key;
      v6   = (i >= count4);
      len  = $urandom_range(0, 9) < 3 ? full_len(v6) : $urandom_range(v6 ? 16 : 8, full_len(v6));
      addr = {$urandom, $urandom, $urandom, $urandom};
      if ($urandom_range(0, 1)) begin
        int shared;
        shared = $urandom_range(8, len);
        addr = (seeds[v6][$urandom_range(0, 7)] & prefix_mask(shared)) |
            (addr & ~prefix_mask(shared));
      end
      key = $sformatf("%0d/%h/%0d", v6, addr & prefix_mask(len), len);
      if (seen.exists(key)) continue;
      seen[key] = 1'b1;
      add_prefix(v6, addr, len);
    end
    builder.build();
  endtask

  task automatic load_table();
    longint start;
    start = cycle;
    $display("[%0d] loading %0d words (node banks %0d %0d %0d %0d %0d %0d, results %0d)", cycle,
             builder.writes.size(), builder.bank_next[0], builder.bank_next[1],
             builder.bank_next[2], builder.bank_next[3], builder.bank_next[4],
             builder.bank_next[5], builder.result_next);
    load(builder.writes);
    builder.writes.delete();
    check(tbl_errors == 0, "table write answered with an error");
    $display("[%0d] table loaded in %0d cycles", cycle, cycle - start);
  endtask

  task automatic random_lookups(int count, int gap_pct, int v6_pct);
    lookup_t items[$];
    for (int i = 0; i < count; i++) begin
      bit v6;
      v6 = ($urandom_range(0, 99) < v6_pct);
      items.push_back(expect_lookup(v6, address_near(v6)));
    end
    stream(items, gap_pct);
  endtask

  task automatic check_counters();
    bit [31:0] value;
    wait_idle();
    csr_read(12'h000, value);
    check(value == received, $sformatf("LOOKUPS %0d, expected %0d", value, received));
    csr_read(12'h004, value);
    check(value == seen_hits, $sformatf("HITS %0d, expected %0d", value, seen_hits));
    csr_read(12'h008, value);
    check(value == seen_misses, $sformatf("MISSES %0d, expected %0d", value, seen_misses));
    csr_read(12'h00C, value);
    check(value == seen_errors, $sformatf("EXCEPTIONS %0d, expected %0d", value, seen_errors));
    $display("[%0d] counters agree: %0d lookups, %0d hits, %0d misses, %0d exceptions", cycle,
             received, seen_hits, seen_misses, seen_errors);
    foreach (fastest[v]) begin
      if (slowest[v] > 0) begin
        $display("[%0d] %s latency from acceptance to response: %0d to %0d cycles", cycle,
                 v ? "IPv6" : "IPv4", fastest[v], slowest[v]);
      end
    end
  endtask

  // Nodes that a lookup of this address reads, from the bench's own table
  function automatic int nodes_read(bit v6, bit [127:0] addr);
    word_ref_t words[$];
    int result_addr;
    builder.path(v6, addr, words, result_addr);
    return words.size() - 1;
  endfunction

  // Cycles per accepted lookup once the walk slots and queues are full
  function automatic real steady_rate(int first, int count);
    return real'(accepted_at[first+count-1] - accepted_at[first+RATE_WARMUP]) /
        real'(count - 1 - RATE_WARMUP);
  endfunction

  // Offer lookups at full rate and measure cycles per accepted lookup
  task automatic measure(input lookup_t items[$], input string what, input real limit,
                         input bit window_busy);
    longint start;
    int first;
    real rate;
    bit stop;
    int writes_before;
    table_write_t rewrites[$];
    stop = 1'b0;
    if (window_busy) begin
      // Rewrite node words with their own contents so the window competes for the banks
      for (int b = 0; b < NUM_BANKS; b++) begin
        for (int i = 0; i < 64; i++) begin
          bit [63:0] data;
          bit err;
          table_read(TBL_ID_W'(TBL_ROUTE_BANK0 + b), i, data, err);
          rewrites.push_back('{TBL_ID_W'(TBL_ROUTE_BANK0 + b), i, data});
        end
      end
    end
    start = cycle;
    first = accepted_at.size();
    writes_before = tbl_sent;
    fork
      stream(items, 0);
      if (window_busy) begin
        for (int i = 0; !stop; i = (i + 1) % rewrites.size()) begin
          tbl_req_valid <= 1'b1;
          tbl_req.we <= 1'b1;
          tbl_req.table_id <= rewrites[i].table_id;
          tbl_req.addr <= TBL_ADDR_W'(rewrites[i].addr);
          tbl_req.wdata <= TBL_DATA_W'(rewrites[i].data);
          wait_table_ready();
          tbl_sent++;
          if (accepted_at.size() - first >= items.size()) stop = 1'b1;
        end
      end
    join_any
    stop = 1'b1;
    wait fork;
    tbl_req_valid <= 1'b0;
    rate = steady_rate(first, items.size());
    $display("[%0d] %s: %0d lookups in %0d cycles, %0d window writes", cycle, what, items.size(),
             cycle - start, tbl_sent - writes_before);
    $display("[%0d] %s: %0.2f cycles per lookup after the first %0d (limit %0.1f)", cycle, what,
             rate, RATE_WARMUP, limit);
    if (window_busy) begin
      check(tbl_sent - writes_before >= (cycle - start) / 6 - 2,
            "the window got less than one access in six cycles");
    end
    check(rate <= limit, $sformatf("%s: %0.2f cycles per lookup, over %0.1f", what, rate, limit));
    wait_idle();
  endtask

  // Directed and random tests
  task automatic test_random();
    bit [63:0] data;
    bit err;
    random_table(3000, 800);
    load_table();
    backpressure_pct = 30;
    $display("[%0d] random lookups with gaps and backpressure", cycle);
    random_lookups(3000, 30, 40);
    wait_idle();
    backpressure_pct = 0;
    $display("[%0d] random lookups back to back", cycle);
    random_lookups(3000, 0, 50);
    wait_idle();
    // Read back written words through the window
    begin
      bit [63:0] key;
      int count;
      count = 0;
      void'(image.first(key));
      do begin
        if ($urandom_range(0, 99) == 0) begin
          table_read(TBL_ID_W'(key[63:32]), int'(key[31:0]), data, err);
          check(!err && data == image[key], $sformatf(
                "table %0d word %0d reads %h, wrote %h", key[63:32], key[31:0], data, image[key]));
          count++;
        end
      end while (image.next(
          key
      ));
      $display("[%0d] %0d table words read back through the window", cycle, count);
    end
    table_read(TBL_ID_W'(TBL_ROUTE_BANK0), CFG.route_node_words, data, err);
    check(err, "window read past the bank end not refused");
    table_read(TBL_ID_W'(TBL_ROUTE_RESULT + 1), 0, data, err);
    check(err, "unknown table not refused");
    check_counters();
  endtask

  task automatic test_disjoint();
    // Every prefix on a path of its own below the root
    for (int i = 0; i < 4096; i++) begin
      bit [127:0] addr;
      addr = {$urandom, $urandom, $urandom, $urandom};
      addr[127:116] = 12'(i);
      add_prefix(1'b1, addr, 128);
    end
    for (int i = 0; i < 16384; i++) begin
      bit [127:0] addr;
      addr = {$urandom, $urandom, $urandom, $urandom};
      addr[127:114] = 14'(i);
      addr[95:0] = '0;
      add_prefix(1'b0, addr, 32);
    end
    builder.build();
    load_table();
    random_lookups(400, 0, 50);
    check_counters();
  endtask

  task automatic test_clustered();
    bit [127:0] base6;
    base6 = {$urandom, $urandom, 64'd0};
    for (int i = 0; i < 16384; i++) begin
      bit [127:0] addr;
      addr = {8'd10, 24'($urandom), 96'd0};
      add_prefix(1'b0, addr, 32);
    end
    for (int i = 0; i < 4096; i++) begin
      add_prefix(1'b1, {base6[127:64], $urandom, $urandom}, 128);
    end
    builder.build();
    load_table();
    random_lookups(400, 0, 50);
    check_counters();
  endtask

  task automatic test_rate();
    lookup_t items[$];
    test_disjoint();
    for (int i = 0; i < model.prefixes[1].size(); i++) begin
      if (items.size() < 3000) items.push_back(expect_lookup(1'b1, model.prefixes[1][i].addr));
    end
    // Every walk must read all 29 levels and end on its /128
    foreach (items[i]) begin
      check(items[i].hit && items[i].result == model.prefixes[1][i].result && nodes_read(
            1'b1, items[i].addr) == last_level(1'b1) + 1, $sformatf(
            "bench: %h does not walk to its /128", items[i].addr));
    end
    measure(items, "IPv6 /128", 6.4, 1'b0);
    measure(items, "IPv6 /128", 6.4, 1'b1);
    items.delete();
    for (int i = 0; i < 1200; i++) begin
      items.push_back(expect_lookup(1'b0, model.prefixes[0][$urandom_range(0, 16383)].addr));
      check(items[$].hit && nodes_read(1'b0, items[$].addr) == last_level(1'b0) + 1, $sformatf(
            "bench: %h does not walk to its /32", items[$].addr));
    end
    measure(items, "IPv4 /32", 4.0, 1'b0);
    measure(items, "IPv4 /32", 4.0, 1'b1);
    check_counters();
  endtask

  task automatic test_deep();
    lookup_t items[$];
    bit [127:0] base;
    bit [127:0] inner;
    random_table(200, 400);
    base = {$urandom, $urandom, $urandom, $urandom};
    inner = base;
    inner[3:0] = 4'b0110;
    insert_prefix(1'b1, base, 122);
    insert_prefix(1'b1, inner, 127);
    load_table();
    for (int i = 0; i < 600; i++) begin
      bit [127:0] addr;
      addr = inner;
      // Share 124 bits with the /127 but not 127
      addr[3:0] = 4'($urandom_range(0, 15));
      if (addr[3:1] == inner[3:1]) addr[3] = !addr[3];
      items.push_back(expect_lookup(1'b1, addr));
      check(items[$].hit && items[$].result == model.prefixes[1][model.prefixes[1].size()-2].result,
            "bench: the /122 is not the best match");
      check(nodes_read(1'b1, addr) == last_level(1'b1) + 1,
            "bench: the walk stops above the last node");
    end
    measure(items, "IPv6 best match above the last node", 6.4, 1'b1);
    items.delete();
    for (int i = 0; i < 200; i++) items.push_back(expect_lookup(1'b1, inner ^ 128'(i % 2)));
    stream(items, 0);
    check_counters();
  endtask

  // Present one window write every period cycles, moving by bank_step banks each time
  task automatic window_stream(input table_write_t words[NUM_BANKS][$], input int period,
                               input int first_bank, input int bank_step, output int count,
                               output longint slowest_rsp);
    longint due;
    longint presented;
    int target;
    count = 0;
    slowest_rsp = 0;
    due = cycle;
    for (int k = 0; !window_stop; k++) begin
      int bank;
      table_write_t word;
      while (cycle < due) @(posedge clk);
      bank = (first_bank + k * bank_step) % NUM_BANKS;
      word = words[bank][k%words[bank].size()];
      tbl_req_valid <= 1'b1;
      tbl_req.we <= 1'b1;
      tbl_req.table_id <= word.table_id;
      tbl_req.addr <= TBL_ADDR_W'(word.addr);
      tbl_req.wdata <= TBL_DATA_W'(word.data);
      target = tbl_done + 1;
      @(negedge clk);
      presented = cycle;
      while (!tbl_req_ready) begin
        @(posedge clk);
        @(negedge clk);
      end
      @(posedge clk);
      tbl_sent++;
      tbl_req_valid <= 1'b0;
      while (tbl_done < target) begin
        if (cycle - presented > WINDOW_RSP_LIMIT + 1) break;
        @(posedge clk);
      end
      check(tbl_done >= target && tbl_rsp_cycle - presented <= WINDOW_RSP_LIMIT, $sformatf(
            "window write to bank %0d answered %0d cycles after it was presented, limit %0d",
            bank,
            tbl_done >= target ? tbl_rsp_cycle - presented : cycle - presented,
            WINDOW_RSP_LIMIT
            ));
      if (tbl_rsp_cycle - presented > slowest_rsp) slowest_rsp = tbl_rsp_cycle - presented;
      count++;
      due += period;
    end
  endtask

  // Keep the rotation full of /128 walks under window writes at the periods that meet one walk slot
  task automatic test_window();
    table_write_t words[NUM_BANKS][$];
    lookup_t items[$];
    int periods[3] = '{18, 21, 19};
    int first_banks[3] = '{2, 0, 2};
    int bank_steps[3] = '{0, 1, 0};
    for (int i = 0; i < 1024; i++) begin
      bit [127:0] addr;
      addr = {$urandom, $urandom, $urandom, $urandom};
      addr[127:116] = 12'(i);
      add_prefix(1'b1, addr, 128);
    end
    builder.build();
    load_table();

    // Read back words of every bank to rewrite with their own contents
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int i = 0; i < 32; i++) begin
        bit [63:0] data;
        bit err;
        table_read(TBL_ID_W'(TBL_ROUTE_BANK0 + b), i, data, err);
        check(!err, "bench: window read failed");
        words[b].push_back('{TBL_ID_W'(TBL_ROUTE_BANK0 + b), i, data});
      end
    end

    latency_limit = LATENCY_LIMIT;
    foreach (periods[p]) begin
      int first;
      int writes;
      longint slowest_rsp;
      longint start;
      longint drain_cycle;
      longint drain_wait;
      real rate;
      items.delete();
      for (int i = 0; i < 900; i++) begin
        int pick;
        pick = $urandom_range(0, model.prefixes[1].size() - 1);
        items.push_back(expect_lookup(1'b1, model.prefixes[1][pick].addr));
        check(items[$].hit && items[$].result == model.prefixes[1][pick].result && nodes_read(
              1'b1, items[$].addr) == last_level(1'b1) + 1, $sformatf(
              "bench: %h does not walk to its /128", items[$].addr));
      end
      $display("[%0d] %0d IPv6 /128 lookups back to back, a window write every %0d cycles to %s",
               cycle, items.size(), periods[p], bank_steps[p] == 0 ? $sformatf
               ("bank %0d", first_banks[p]) : "the next bank each time");
      first = accepted_at.size();
      start = cycle;
      window_stop = 1'b0;
      drain_wait = -1;
      fork
        window_stream(words, periods[p], first_banks[p], bank_steps[p], writes, slowest_rsp);
        begin
          fork
            stream(items, 0);
            begin
              // Drain in mid-stream, with the rotation full and the window writing
              while (accepted_at.size() - first < items.size() / 2) @(posedge clk);
              drain_req <= 1'b1;
              @(negedge clk);
              drain_cycle = cycle;
              @(posedge clk);
              drain_req <= 1'b0;
              for (int i = 0;; i++) begin
                if (i > LATENCY_LIMIT)
                  fail($sformatf("drain not done %0d cycles after its request", i));
                @(negedge clk);
                if (drain_done) break;
                @(posedge clk);
              end
              drain_wait = cycle - drain_cycle;
              // Answers may still be in the result read and the output
              repeat (DRAIN_TO_ANSWER) @(posedge clk);
              @(negedge clk);
              foreach (tag_busy[t]) begin
                check(!tag_busy[t] || accept_cycle[t] > drain_cycle, $sformatf(
                      "tag %0d accepted before the drain is unanswered %0d cycles after drain_done",
                      t,
                      DRAIN_TO_ANSWER
                      ));
              end
            end
          join
          window_stop = 1'b1;
        end
      join
      check(writes >= (cycle - start) / periods[p] - 2, "the window writes fell behind");
      wait_idle();
      rate = steady_rate(first, items.size());
      $display("[%0d] %0d window writes, each answered within %0d cycles of its presentation",
               cycle, writes, slowest_rsp);
      $display(
          "[%0d] drain done %0d cycles after its request, longest latency so far %0d (limit %0d)",
          cycle, drain_wait, slowest[1], LATENCY_LIMIT);
      $display("[%0d] %0.2f cycles per lookup after the first %0d (limit 6.4)", cycle, rate,
               RATE_WARMUP);
      check(rate <= 6.4, $sformatf("%0.2f cycles per lookup with the window writing, over 6.4", rate
            ));
    end
    latency_limit = 0;
    check_counters();
  endtask

  // Inject errors through the RAM control and check corrections and exceptions
  task automatic inject(int ram, int addr, int bit0, int bit1, bit two);
    ram_ctl.inj_valid <= 1'b1;
    ram_ctl.inj_ram   <= 8'(RAMID_ROUTE_BASE + ram);
    ram_ctl.inj_addr  <= 24'(addr);
    ram_ctl.inj_bit0  <= 10'(bit0);
    ram_ctl.inj_bit1  <= 10'(bit1);
    ram_ctl.inj_two   <= two;
    @(posedge clk);
    ram_ctl.inj_valid <= 1'b0;
    wait_cycles(20);
  endtask

  task automatic test_ecc();
    word_ref_t words[$];
    lookup_t items[$];
    bit [31:0] corrected_before;
    bit [31:0] corrected_after;
    int result_addr;
    int code_bits[int];
    random_table(1500, 600);
    load_table();
    code_bits[0] = 41;
    code_bits[1] = 41;
    for (int r = 2; r < 8; r++) code_bits[r] = 72;
    code_bits[8] = RESULT_W + 7;
    for (int trial = 0; trial < 12; trial++) begin
      bit v6;
      bit [127:0] addr;
      lookup_t item;
      v6 = trial % 2;
      // Find an address with a long path
      do begin
        addr = address_near(v6);
        builder.path(v6, addr, words, result_addr);
      end while (words.size() < (v6 ? 5 : 3) || result_addr < 0);
      item = expect_lookup(v6, addr);
      words.push_back('{8, result_addr});
      foreach (words[w]) begin
        int bit0;
        int bit1;
        bit0 = $urandom_range(0, code_bits[words[w].ram] - 1);
        bit1 = (bit0 + $urandom_range(1, code_bits[words[w].ram] - 1)) % code_bits[words[w].ram];
        // Correctable, under background traffic
        csr_read(12'h010, corrected_before);
        inject(words[w].ram, words[w].addr, bit0, 0, 1'b0);
        items.delete();
        for (int i = 0; i < 40; i++) begin
          items.push_back(item);
          items.push_back(expect_lookup(v6, address_near(v6)));
        end
        stream(items, 0);
        wait_idle();
        csr_read(12'h010, corrected_after);
        // Every lookup of the item reads the word once, and the others at most once
        check(corrected_after >= corrected_before + 40 && corrected_after <= corrected_before + 80,
              $sformatf(
              "RAM %0d word %0d: %0d corrections for 40 lookups of it among 80",
              words[w].ram,
              words[w].addr,
              corrected_after - corrected_before
              ));
        inject(words[w].ram, words[w].addr, bit0, 0, 1'b0);
        // Uncorrectable, alone
        inject(words[w].ram, words[w].addr, bit0, bit1, 1'b1);
        items.delete();
        item.expect_err = 1'b1;
        repeat (4) items.push_back(item);
        item.expect_err = 1'b0;
        stream(items, 0);
        wait_idle();
        inject(words[w].ram, words[w].addr, bit0, bit1, 1'b1);
        items.delete();
        items.push_back(item);
        stream(items, 0);
        wait_idle();
      end
      $display("[%0d] trial %0d: %s path of %0d words checked", cycle, trial, v6 ? "IPv6" : "IPv4",
               words.size());
    end
    check_counters();
  endtask

  // Change one prefix while lookups stream through its node
  task automatic live_update(route_prefix_t prefix, bit insert, int count);
    lookup_t items[$];
    route_ref_model old_model;
    int first;
    old_model = new();
    old_model.prefixes = model.prefixes;
    if (insert) begin
      model.add(prefix);
      builder.insert_live(prefix);
    end else begin
      model.remove(prefix.v6, prefix.addr, prefix.len);
      builder.delete_live(prefix);
    end
    for (int i = 0; i < count; i++) begin
      bit [127:0] addr;
      lookup_t item;
      int keep;
      keep = prefix.len - ($urandom_range(0, 1) ? 0 : $urandom_range(1, 6));
      addr = {$urandom, $urandom, $urandom, $urandom};
      addr = (prefix.addr & prefix_mask(keep)) | (addr & ~prefix_mask(keep));
      if (!prefix.v6) addr[95:0] = '0;
      item = '{default: '0};
      item.v6 = prefix.v6;
      item.addr = addr;
      item.either = 1'b1;
      item.hit = old_model.lookup(prefix.v6, addr, item.result);
      item.new_hit = model.lookup(prefix.v6, addr, item.new_result);
      items.push_back(item);
    end
    first_write_cycle = 64'h7fffffffffffffff;
    swap_done_cycle   = 64'h7fffffffffffffff;
    fork
      stream(items, 0);
      begin
        wait_cycles(30);
        first_write_cycle = cycle;
        load(builder.writes);
        swap_done_cycle = cycle;
        check(outstanding >= 8, $sformatf("only %0d lookups in flight at the swap", outstanding));
        builder.writes.delete();
      end
    join
    // Every walk that started old_model the drain must be done at its pulse
    drain_req <= 1'b1;
    @(posedge clk);
    drain_req <= 1'b0;
    first = outstanding;
    for (int i = 0;; i++) begin
      if (i > 200) fail("drain never done");
      @(negedge clk);
      if (drain_done) break;
      @(posedge clk);
    end
    @(posedge clk);
    @(negedge clk);
    check(outstanding == 0, $sformatf(
          "drain done with %0d of %0d walks unanswered", outstanding, first));
    wait_idle();
  endtask

  task automatic test_update();
    route_prefix_t prefix;
    bit [127:0] addr;
    random_table(2000, 600);
    load_table();
    for (int trial = 0; trial < 8; trial++) begin
      bit v6;
      route_prefix_t near;
      v6 = trial % 2;
      // Land in the node of an existing prefix, or below it
      forever begin
        bit present;
        near = model.prefixes[v6][$urandom_range(0, model.prefixes[v6].size()-1)];
        if (near.len < ROOT_BITS || near.len > full_len(v6) - 9) continue;
        addr = {$urandom, $urandom, $urandom, $urandom};
        prefix.v6 = v6;
        prefix.len = near.len + ((trial < 4) ? 1 : 9);
        prefix.addr = ((near.addr & prefix_mask(near.len)) | (addr & ~prefix_mask(near.len))) &
            prefix_mask(prefix.len);
        if (!v6) prefix.addr[95:0] = '0;
        prefix.result = random_result();
        present = 1'b0;
        for (int i = 0; i < model.prefixes[v6].size(); i++) begin
          if (model.prefixes[v6][i].len == prefix.len && model.prefixes[v6][i].addr == prefix.addr)
            present = 1'b1;
        end
        if (!present) break;
      end
      $display("[%0d] insert %s %h/%0d while lookups cross its node", cycle, v6 ? "IPv6" : "IPv4",
               prefix.addr, prefix.len);
      live_update(prefix, 1'b1, 300);
      $display("[%0d] delete it again (%0d old and %0d new answers so far)", cycle, seen_old,
               seen_new);
      live_update(prefix, 1'b0, 300);
    end
    check(seen_old > 0 && seen_new > 0, "no lookup saw both answers");
    check_counters();
  endtask

  // Reset in mid-traffic, then look up in the first cycle after initialization
  task automatic test_reset();
    lookup_t items[$];
    random_table(500, 200);
    load_table();
    stream_abort = 1'b0;
    fork
      random_lookups(200, 0, 50);
      begin
        wait_cycles(60);
        stream_abort = 1'b1;
      end
    join
    stream_abort = 1'b0;
    check(outstanding > 0, "no walk in flight at the reset");
    $display("[%0d] reset in mid-traffic with %0d lookups in flight", cycle, outstanding);
    reset_and_init();
    check(dut.busy_q == 0, "walks survive the reset");
    received = 0;
    seen_hits = 0;
    seen_misses = 0;
    seen_errors = 0;
    // Every word reads as zero again, so every lookup misses
    model = new();
    items.push_back(expect_lookup(1'b0, address_near(1'b0)));
    items.push_back(expect_lookup(1'b1, address_near(1'b1)));
    stream(items, 0);
    wait_idle();
    builder = new(CFG.route_node_words);
    random_table(500, 200);
    load_table();
    random_lookups(500, 10, 50);
    check_counters();
  endtask

  // Barriers on an idle unit, then at random points of a lookup stream with gaps
  task automatic test_barrier();
    int requests;
    longint request_cycle;
    longint wait_cycles_max;
    bit stream_done;
    random_table(1500, 400);
    load_table();
    wait_idle();
    requests = barrier_answers;
    for (int n = 0; n < 4; n++) begin
      @(posedge clk);
      drain_req <= 1'b1;
      @(posedge clk);
      drain_req <= 1'b0;
      @(negedge clk);
      check(drain_done, "a barrier on an idle unit is answered in the next cycle");
    end
    @(posedge clk);
    @(negedge clk);
    check(barrier_answers == requests + 4, "one answer per idle barrier");
    $display("[%0d] four barriers on the idle unit answered in the next cycle", cycle);

    requests = 0;
    wait_cycles_max = 0;
    stream_done = 1'b0;
    fork
      begin
        random_lookups(2500, 20, 50);
        stream_done = 1'b1;
      end
      while (!stream_done) begin
        int answers_before;
        repeat ($urandom_range(5, 120)) @(posedge clk);
        answers_before = barrier_answers;
        drain_req <= 1'b1;
        @(negedge clk);
        request_cycle = cycle;
        @(posedge clk);
        drain_req <= 1'b0;
        requests++;
        for (int i = 0;; i++) begin
          if (i > LATENCY_LIMIT) fail($sformatf("barrier not answered %0d cycles after it", i));
          @(negedge clk);
          if (drain_done) break;
          @(posedge clk);
        end
        if (cycle - request_cycle > wait_cycles_max) wait_cycles_max = cycle - request_cycle;
        @(posedge clk);
        // The answer may still wait in the result read and the output buffer
        repeat (DRAIN_TO_ANSWER) @(posedge clk);
        @(negedge clk);
        foreach (tag_busy[t]) begin
          check(!tag_busy[t] || accept_cycle[t] > request_cycle, $sformatf(
                "tag %0d accepted before barrier %0d is unanswered after its answer", t, requests));
        end
        check(barrier_answers == answers_before + 1, "one answer per barrier");
      end
    join
    check(requests > 10, $sformatf("only %0d barriers under traffic", requests));
    $display("[%0d] %0d barriers under traffic, longest wait %0d cycles (limit %0d)", cycle,
             requests, wait_cycles_max, LATENCY_LIMIT);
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
    latency_limit = 0;
    window_stop = 1'b0;
    fastest = '{default: 64'h7fffffffffffffff};
    slowest = '{default: 0};
    builder = new(CFG.route_node_words);
    model = new();
    first_write_cycle = 64'h7fffffffffffffff;
    swap_done_cycle = 64'h7fffffffffffffff;
    $display("route_%s: starting", test_name);
    reset_and_init();
    $display("[%0d] initialization done", cycle);
    case (test_name)
      "random": test_random();
      "disjoint": test_disjoint();
      "clustered": test_clustered();
      "rate": test_rate();
      "deep": test_deep();
      "ecc": test_ecc();
      "update": test_update();
      "reset": test_reset();
      "window": test_window();
      "barrier": test_barrier();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    wait_idle();
    check(received == sent || test_name == "reset", $sformatf(
          "%0d lookups sent, %0d answered", sent, received));
    if (errors != 0) fail($sformatf("%0d errors", errors));
    $display("PASS route_%s", test_name);
    $finish;
  end

  // Give up on a hung run
  initial begin
    #400ms;
    fail("time limit");
  end

  // Count the barrier answers. The block comes after the other processes, so that their random
  // streams stay as they were.
  always @(posedge clk) if (drain_done) barrier_answers <= barrier_answers + 1;

endmodule
