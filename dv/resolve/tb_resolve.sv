// Resolution testbench

module tb_resolve;

  import mzp_pkg::*;
  import resolve_tb_pkg::*;

  localparam mzp_cfg_t CFG = MZP_CFG_DEFAULT;
  localparam int NUM_RAMS = 2;
  localparam int DEPTH = CFG.reorder_depth;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic run;
  mzp_ram_ctl_t ram_ctl;
  mzp_ram_err_t [NUM_RAMS-1:0] ram_err;
  logic init_done;
  mzp_csr_req_t csr_req;
  mzp_csr_rsp_t csr_rsp;
  logic [NUM_IRQ-1:0] irq_evt;
  logic hdr_rec_valid;
  logic hdr_rec_ready;
  mzp_hdr_rec_t hdr_rec;
  logic route_req_valid;
  logic route_req_ready;
  mzp_route_req_t route_req;
  logic route_rsp_valid;
  logic route_rsp_ready;
  mzp_route_rsp_t route_rsp;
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

  always #5 clk = !clk;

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
      .hdr_rec_valid    (hdr_rec_valid),
      .hdr_rec_ready    (hdr_rec_ready),
      .hdr_rec          (hdr_rec),
      .route_req_valid  (route_req_valid),
      .route_req_ready  (route_req_ready),
      .route_req        (route_req),
      .route_rsp_valid  (route_rsp_valid),
      .route_rsp_ready  (route_rsp_ready),
      .route_rsp        (route_rsp),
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
      .proc_credit_count(proc_credit_count)
  );

  typedef struct {
    packet p;
    longint due;
    mzp_route_rsp_t rsp;
  } pending_t;

  string test_name;
  int seed;
  int errors;
  longint cycle;
  resolve_model model;

  // Traffic and expectations, all in dispatch order
  packet to_send[$];
  packet route_wait[$];
  packet count_expect[$];
  packet enq_expect[$];
  packet rel_expect[$];
  packet credit_expect[$];
  packet phase_packets[$];
  pending_t pending[$];
  int count_heads[int];
  bit enq_waiting;

  // Port behaviour
  int gap_pct;
  int route_ready_pct;
  int count_ready_pct;
  int enq_ready_pct;
  int rel_ready_pct;
  int credit_ready_pct;
  int latency_min;
  int latency_max;
  int err_pct;
  int hold_serial;

  // Errors reported by the RAM wrappers
  int corr_seen[NUM_RAMS];
  int uncorr_seen[NUM_RAMS];

  // Measurements
  longint accepted;
  longint enqueued;
  longint released;
  longint credited;
  longint retired_tags;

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
        "qid %0d/%0d head %0d len %0d nchunks %0d port %0d if %0d cls %0d hash %03h flags %05b",
        value.qid.kind,
        value.qid.index,
        value.desc.head,
        value.desc.len,
        value.desc.nchunks,
        value.desc.out_port,
        value.desc.out_if,
        value.desc.cls,
        value.desc.flow_hash,
        value.desc.flags
    );
  endfunction

  // Pop the next packet that owns an output on one port, checking the ones passed over
  function automatic packet next_with(ref packet queue[$], input int port, input string name);
    packet p;
    bit enq_on;
    bit drop_on;
    bit credit_on;
    mzp_enq_t expected;
    result_e result;
    while (queue.size() > 0) begin
      p = queue.pop_front();
      if ((p.kind() == KIND_INGRESS) && !p.answered) begin
        check(0, $sformatf("packet %0d retired before its route answer", p.serial));
      end
      model.predict(p, enq_on, expected, drop_on, credit_on, result);
      if ((port == 0 && enq_on) || (port == 1 && drop_on) || (port == 2 && credit_on)) return p;
    end
    check(0, $sformatf("unexpected %s output", name));
    return null;
  endfunction

  // Every packet still waiting must have no output on that port
  function automatic void flush_expect(ref packet queue[$], input int port, input string name);
    bit enq_on;
    bit drop_on;
    bit credit_on;
    mzp_enq_t expected;
    result_e result;
    foreach (queue[i]) begin
      model.predict(queue[i], enq_on, expected, drop_on, credit_on, result);
      check(!((port == 0 && enq_on) || (port == 1 && drop_on) || (port == 2 && credit_on)),
            $sformatf("missing %s output of packet %0d", name, queue[i].serial));
    end
    queue.delete();
  endfunction

  function automatic bit chance(int pct);
    return $urandom_range(99) < pct;
  endfunction

  // Port models and scoreboards, all sampled at the clock edge
  always @(posedge clk) begin
    packet p;
    bit enq_on;
    bit drop_on;
    bit credit_on;
    mzp_enq_t expected;
    result_e result;
    int pick;
    int due[$];
    for (int r = 0; r < NUM_RAMS; r++) begin
      if (rst_n && ram_err[r].valid) begin
        if (ram_err[r].uncorr) uncorr_seen[r]++;
        else corr_seen[r]++;
      end
    end
    if (rst_n && run) begin
      // Record an accepted header
      if (hdr_rec_valid && hdr_rec_ready) begin
        p = to_send.pop_front();
        accepted++;
        if (p.kind() == KIND_INGRESS) route_wait.push_back(p);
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

      // Check an enqueue against its count write
      if (enq_valid && !enq_waiting) begin
        check(count_heads.exists(int'(enq.desc.head)) && (count_heads[int'(enq.desc.head)] > 0),
              $sformatf("enqueue of head %0d presented before its count write", enq.desc.head));
      end
      enq_waiting = enq_valid && !enq_ready;
      if (enq_valid && enq_ready) begin
        p = next_with(enq_expect, 0, "enqueue");
        if (p != null) begin
          model.predict(p, enq_on, expected, drop_on, credit_on, result);
          check(
              enq == expected, $sformatf(
              "packet %0d enqueued as %s, expected %s", p.serial, show_enq(enq), show_enq(expected)
              ));
        end
        if (count_heads.exists(int'(enq.desc.head))) count_heads[int'(enq.desc.head)]--;
        enqueued++;
      end
      if (count_wr_valid && count_wr_ready) begin
        p = next_with(count_expect, 0, "count write");
        if (p != null) begin
          check((count_wr.head == CHUNK_W'(p.head)) && (count_wr.count == 5'd1), $sformatf(
                "count write %0d/%0d, expected head %0d", count_wr.head, count_wr.count, p.head));
        end
        if (!count_heads.exists(int'(count_wr.head))) count_heads[int'(count_wr.head)] = 0;
        count_heads[int'(count_wr.head)]++;
      end
      if (rel_valid && rel_ready) begin
        p = next_with(rel_expect, 1, "release");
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
        p = next_with(credit_expect, 2, "credit");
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

      // Present a due route answer, in any order
      if (!route_rsp_valid || route_rsp_ready) begin
        due.delete();
        foreach (pending[i]) begin
          if ((pending[i].due <= cycle) && (pending[i].p.serial != hold_serial)) due.push_back(i);
        end
        if (due.size() > 0) begin
          pick = due[$urandom_range(due.size()-1)];
          route_rsp_valid <= 1'b1;
          route_rsp <= pending[pick].rsp;
          pending.delete(pick);
        end else begin
          route_rsp_valid <= 1'b0;
        end
      end

      route_req_ready <= chance(route_ready_pct);
      count_wr_ready <= chance(count_ready_pct);
      enq_ready <= chance(enq_ready_pct);
      rel_ready <= chance(rel_ready_pct);
      proc_credit_ready <= chance(credit_ready_pct);
    end else begin
      hdr_rec_valid   <= 1'b0;
      route_rsp_valid <= 1'b0;
      if (rst_n) begin
        check(!hdr_rec_ready && !route_rsp_ready, "input ready before run");
      end
    end
  end

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic clear_models();
    to_send.delete();
    route_wait.delete();
    count_expect.delete();
    enq_expect.delete();
    rel_expect.delete();
    credit_expect.delete();
    phase_packets.delete();
    pending.delete();
    count_heads.delete();
    enq_waiting = 0;
    hold_serial = -1;
  endtask

  task automatic reset_and_init(bit check_first_cycle = 0);
    // Reset between clock edges, so that no model sees half of it
    @(negedge clk);
    rst_n = 1'b0;
    run = 1'b0;
    ram_ctl = '0;
    csr_req = '0;
    hdr_rec_valid = 1'b0;
    hdr_rec = '0;
    route_rsp_valid = 1'b0;
    route_rsp = '0;
    route_req_ready = 1'b0;
    count_wr_ready = 1'b0;
    enq_ready = 1'b0;
    rel_ready = 1'b0;
    proc_credit_ready = 1'b0;
    clear_models();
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
      check(!hdr_rec_ready, "header input ready during reset recovery");
    end
    @(posedge clk);
    ram_ctl.init_start <= 1'b1;
    @(posedge clk);
    ram_ctl.init_start <= 1'b0;
    for (int i = 0; !init_done; i++) begin
      if (i > 10000) fail("initialization does not finish");
      @(posedge clk);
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
    count_ready_pct = ready_pct;
    enq_ready_pct = ready_pct;
    rel_ready_pct = ready_pct;
    credit_ready_pct = ready_pct;
    gap_pct = gap;
    latency_min = lat_min;
    latency_max = lat_max;
    err_pct = route_err_pct;
  endtask

  // Wait until every packet has left and check the ones without output
  task automatic drain(string what);
    bit [31:0] status;
    for (int i = 0;; i++) begin
      if (i > 200000)
        fail($sformatf(
             "%s does not drain: %0d to send, %0d pending", what, to_send.size(), pending.size()));
      @(posedge clk);
      if ((to_send.size() == 0) && (pending.size() == 0) && (route_wait.size() == 0) &&
          !hdr_rec_valid && !route_rsp_valid && !count_wr_valid && !enq_valid && !rel_valid &&
          !proc_credit_valid && (i % 16 == 0)) begin
        wait_cycles(20);
        csr_read(12'h000, status);
        if ((status[15:8] == 0) && !count_wr_valid && !enq_valid && !rel_valid &&
            !proc_credit_valid) begin
          break;
        end
      end
    end
    flush_expect(enq_expect, 0, "enqueue");
    flush_expect(count_expect, 0, "count write");
    flush_expect(rel_expect, 1, "release");
    flush_expect(credit_expect, 2, "credit");
  endtask

  // Add up the expected outcomes and compare the counters
  task automatic check_counters();
    bit enq_on;
    bit drop_on;
    bit credit_on;
    mzp_enq_t expected;
    result_e result;
    result_e name;
    bit [31:0] value;
    foreach (phase_packets[i]) begin
      model.predict(phase_packets[i], enq_on, expected, drop_on, credit_on, result);
      model.counts[result]++;
      if (credit_on) model.counts[R_CREDIT]++;
    end
    phase_packets.delete();
    for (int n = 0; n < R_COUNT; n++) begin
      name = result_e'(n);
      csr_read(12'h100 + 12'(4 * n), value);
      check(value == 32'(model.counts[n]), $sformatf(
            "counter %s is %0d, expected %0d", name.name(), value, model.counts[n]));
    end
  endtask

  task automatic offer(int count, mix_t mix, int hit_pct);
    packet p;
    for (int i = 0; i < count; i++) begin
      p = model.make(mix);
      if (p.kind() == KIND_INGRESS) model.aim(p, hit_pct);
      to_send.push_back(p);
    end
  endtask

  task automatic phase(string what, int count, mix_t mix, int hit_pct);
    longint start_accepted;
    start_accepted = accepted;
    $display("[%0d] %s: %0d packets", cycle, what, count);
    offer(count, mix, hit_pct);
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

  // Hold one packet's route answer while a word of a held packet is damaged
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
    for (int i = 0; !(first.answered && second.answered && (pending.size() <= 1)); i++) begin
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
      // The route answer of the packet queued behind it
      inject(1, second.tag, two, $bits(mzp_resolve_pkg::mzp_resolve_route_t));
      if (two) second.route = '{hit: 0, err: 1, result: '0};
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
    hold_serial = -1;
    model = new(CFG.num_if, CFG.num_fab_ports);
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
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    if (errors > 0) fail($sformatf("%0d errors", errors));
    $display("PASS resolve_%s", test_name);
    $finish;
  end

endmodule
