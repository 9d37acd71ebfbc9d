// Tests of the default build with full tables

class mzp_top_full extends mzp_top_case;
  localparam int unsigned FULL_V4 = 16384;
  localparam int unsigned FULL_V6 = 4096;
  localparam int unsigned SPREAD_FLOWS = 512;
  localparam int unsigned WINDOW_ROUTES = 128;

  int unsigned credits_per_port;
  int unsigned ports_used[int unsigned];
  int unsigned ifs_used[int unsigned];

  function new(mzp_top_env env);
    super.new(env);
    credits_per_port = env.cfg.fab_rx_fifo_cells;
  endfunction

  task run(string name);
    if (!env.unicast_path_built() || !env.has("linesched")) begin
      env.fail("the unicast and processor paths are not built in the top");
      return;
    end
    if (name.len() > 5 && name.substr(0, 4) == "line_") line_rate(name.substr(5, name.len() - 1));
    else if (name == "contexts") contexts();
    else if (name == "qm_errors") qm_errors();
    else if (name == "credits") credits();
    else if (name == "parked") parked();
    else if (name == "live_tags") live_tags();
    else if (name == "spread_64") spread_64(1'b0);
    else if (name == "one_if_64") spread_64(1'b1);
    else env.fail($sformatf("unknown default-build test %s", name));
  endtask

  function real gbps_to_bytes(real gbps);
    return gbps * 1.0e9 / 8.0 / 80.0e6;
  endfunction

  // Full tables through the backdoor, or a short table through the window
  task full_setup(bit through_window, int unsigned host_share = 5);
    sb.pcap = new("line_tx.pcap");

    // The peers grant as many credits as the block's own receive FIFO holds
    env.fabric.init_credits = credits_per_port;
    env.watchdog = env.cycle + 3000000;
    env.spread_flows = 1'b1;
    env.flow_count = SPREAD_FLOWS;
    if (through_window) begin
      env.make_routes(WINDOW_ROUTES, 1'b0);
      for (int p = 0; p < env.cfg.num_fab_ports; p++) begin
        route_t route;
        mzp_route_result_t result;
        route.v6 = p % 2;
        route.len = route.v6 ? 64 : 24;
        route.addr = {8'd11 + 8'(p), 120'h0} & env.builder.prefix_mask(route.len);
        if (route.v6) route.addr[127:120] = 8'h30 + 8'(p);
        result = '0;
        result.out_port = PORT_W'(p);
        result.out_if = IF_W'(p);
        result.action = RT_FORWARD;
        route.result = 35'(result);
        model.routes.push_back(route);
        route.v6 = !route.v6;
        route.len = route.v6 ? 64 : 24;
        route.addr = {8'd11 + 8'(p), 120'h0} & env.builder.prefix_mask(route.len);
        if (route.v6) route.addr[127:120] = 8'h30 + 8'(p);
        model.routes.push_back(route);
      end
      env.route_backdoor = 1'b0;
    end else begin
      env.make_full_routes(FULL_V4, FULL_V6, host_share);
      env.route_backdoor = 1'b1;
    end
    env.configure();
  endtask

  // Note the interfaces that the line traffic comes in on and the ports its copies go to
  function void tally();
    foreach (env.line_in.pending[i]) begin
      if (env.line_in.pending[i].in_if < env.cfg.num_if) ifs_used[env.line_in.pending[i].in_if] = 1;
    end
    foreach (sb.entries[id]) begin
      foreach (sb.entries[id].answers[0].left[k]) begin
        if (sb.entries[id].answers[0].left[k].dest == DEST_FABRIC) begin
          ports_used[sb.entries[id].answers[0].left[k].port] = 1;
        end
      end
    end
  endfunction

  // Line rate both ways, against the model, with full tables
  task line_rate(string mode);
    int unsigned sizes[$];
    int unsigned count;
    int unsigned mean;
    real rate;
    if (mode == "64") sizes = '{64};
    else if (mode == "65") sizes = '{65};
    else if (mode == "129") sizes = '{129};
    else if (mode == "1500") sizes = '{1500};
    else if (mode == "9216") sizes = '{9216};
    else if (mode == "v6") sizes = '{100, 129, 300, 1500, 9216};
    else if (mode == "mixed" || mode == "window") sizes = '{64, 65, 129, 576, 1500, 9216};
    else begin
      env.fail($sformatf("unknown line-rate mode %s", mode));
      return;
    end
    full_setup(mode == "window");
    if (mode != "window") full_tables(sizes, mode == "v6");
    env.line_in.max_active = 16;

    // Enough packets to cover every interface and about 12,000 cycles of line rate
    mean = 0;
    foreach (sizes[i]) mean += sizes[i];
    mean /= sizes.size();
    count = 12000 * 15 / mean;
    if (count < env.cfg.num_if) count = env.cfg.num_if;
    if (mode == "window") count = 600;
    env.watchdog = env.cycle + 2000000;
    env.fabric.bytes_per_cycle = gbps_to_bytes(10.0);
    env.note($sformatf("offering %0d packets each way at 10 Gb/s, %0d prefixes loaded", count,
                       model.routes.size()));
    if (mode == "v6") begin
      int unsigned v6_sizes[$];
      v6_sizes = sizes;
      ingress_v6(count, v6_sizes);
    end else begin
      env.ingress_traffic(count, sizes, 10.0, 0);
    end
    tally();
    env.egress_traffic(count, sizes);
    env.note($sformatf("line traffic uses %0d interfaces and %0d destinations", ifs_used.num(),
                       ports_used.num()));
    env.checks += 2;
    if (mode != "window" && ports_used.num() != env.cfg.num_fab_ports) begin
      env.fail($sformatf("traffic reaches %0d destinations, not %0d", ports_used.num(),
                         env.cfg.num_fab_ports));
    end
    if (ifs_used.num() != env.cfg.num_if) begin
      env.fail($sformatf("traffic uses %0d interfaces, not %0d", ifs_used.num(), env.cfg.num_if));
    end
    quiet(count * mean / 15 + 40000);
    settle({"line rate ", mode});
    env.report_rates({"line rate ", mode});
    rate = env.rate_of(env.line_in.sent_bytes, env.line_in.first_cycle, env.line_in.last_cycle);
    env.checks++;
    if (rate < 9.8) env.fail($sformatf("line input ran at %.2f Gb/s, offered 10", rate));
    rate = env.rate_of(env.fabric.sent_bytes, env.fabric.first_send, env.fabric.last_send);
    env.checks++;
    if (rate < 9.8) env.fail($sformatf("fabric input ran at %.2f Gb/s, offered 10", rate));

    // An output keeps up when it runs at the input's rate or leaves no backlog behind the input
    keeps_up(DEST_LINE, env.fabric.last_send, "line output");
    keeps_up(DEST_FABRIC, env.line_in.last_cycle, "fabric output");
    check_counters();
    if (cls != null) check_classified();
    env.check_pcap();
  endtask

  // Every classification table full, built around the flows of the traffic to come
  mzp_top_class cls;

  task full_tables(int unsigned sizes[$], bit v6_only);
    bit sized[2];
    if (!env.has("exact") || !env.has("gfilter")) return;
    cls = new(env);
    env.proc_credits();
    sized = {1'b0, 1'b0};
    foreach (sizes[i]) sized[sizes[i] >= 100] = 1'b1;
    for (int flow = 0; flow < SPREAD_FLOWS; flow++) begin
      for (int big = 0; big < 2; big++) begin
        string name;
        mzp_ih_t ih;
        if (!sized[big]) continue;
        if (v6_only) begin
          void'(flow_line_packet(flow, 128, 6, flow % env.cfg.num_fab_ports));
          name = $sformatf("6.%0d.%0d", flow, flow % env.cfg.num_fab_ports);
          cls.add_traffic_flow(bases[name], 1'b0, bases[name].in_if, 0, 0, 0);
        end else begin
          name = env.ingress_flow(flow, big);
          cls.add_traffic_flow(env.flow_base[name], 1'b0, env.flow_base[name].in_if, 0, 0, 0);
        end
        name = env.egress_flow(flow, big);
        ih = env.flow_ih[name];
        cls.add_traffic_flow(env.flow_base[name], 1'b1, 0, ih.in_port, ih.cls, ih.out_if);
      end
    end
    cls.line_rate_tables();
  endtask

  // Counters of the classifiers and resolution, and where the copies went
  task check_classified();
    env.note($sformatf({"classified: %0d flow hits of %0d lookups, %0d exclusive and %0d monitor ",
                        "rule hits, %0d queue, %0d processor, %0d multicast and %0d drop actions, ",
                        "%0d monitor copies"}, model.exact_hits, model.exact_lookups,
                       model.gf_excl, model.gf_mon, model.counted("queue"),
                       model.counted("proc"), model.counted("mcast"), model.counted("drop"),
                       model.counted("mon")));
    env.checks++;
    if (model.exact_hits == 0 || model.gf_excl == 0 || model.gf_mon == 0 ||
        model.counted("mcast") == 0 || model.counted("mon") == 0) begin
      env.fail("the traffic missed the flows, the rules or the multicast groups");
    end
    cls.check_class_counters();
  endtask

  // A packet of one of the class's own flows, each flow routed once toward its port
  mzp_packet bases[string];

  function mzp_packet flow_line_packet(int unsigned flow, int unsigned size, int unsigned family,
                                       int unsigned port);
    string name;
    mzp_packet pkt;
    name = $sformatf("%0d.%0d.%0d", family, flow, port);
    if (!bases.exists(name)) begin
      bases[name] = env.make_packet(
          family == 6 ? ($urandom_range(1, 0) ? "udp6" : "tcp6") :
                        ($urandom_range(1, 0) ? "udp4" : "tcp4"), 128, flow % env.cfg.num_if);
      env.route_destination_to(bases[name], port);
    end
    pkt = bases[name].copy();
    pkt.kind = {bases[name].kind, " flow ", name};
    env.size_packet(pkt, size);
    return pkt;
  endfunction

  task keeps_up(dest_e dest, longint unsigned input_end, string what);
    real rate;
    longint unsigned tail;
    env.checks++;
    if (!sb.out_bytes.exists(dest)) begin
      env.fail($sformatf("nothing left on the %s", what));
      return;
    end
    rate = env.rate_of(sb.out_bytes[dest], sb.out_first[dest], sb.out_last[dest]);
    tail = (sb.out_last[dest] > input_end) ? sb.out_last[dest] - input_end : 0;
    env.note($sformatf("%s: %.2f Gb/s, last packet %0d cycles after the last input", what, rate,
                       tail));
    if (rate < 9.8 && tail > 1000) begin
      env.fail($sformatf("%s ran at %.2f Gb/s against 10 offered and ended %0d cycles late", what,
                         rate, tail));
    end
  endtask

  // IPv6 only on the line input, every packet at least 100 bytes
  task ingress_v6(int unsigned count, int unsigned sizes[$]);
    env.line_in.bytes_per_cycle = gbps_to_bytes(10.0);
    for (int i = 0; i < count; i++) begin
      int unsigned flow;
      flow = i % SPREAD_FLOWS;
      send_line(flow_line_packet(flow, sizes[i % sizes.size()], 6, flow % env.cfg.num_fab_ports));
    end
  endtask

  // All line contexts open at once, one packet cut short among them
  task contexts();
    mzp_packet pkt;
    int unsigned cut_if;
    int unsigned peak;
    int unsigned open_now;
    longint unsigned start;
    full_setup(1'b1);
    env.write_reg("reasm", "TIMEOUT", 8000);
    model.count_drop("timeout");
    cut_if = $urandom_range(env.cfg.num_if - 1, 0);
    env.line_in.max_active = env.cfg.num_if;
    env.line_in.interleave_pct = 100;
    env.line_in.bytes_per_cycle = 0.0;
    env.watchdog = env.cycle + 600000;
    env.note($sformatf("one 1,500-byte packet on each of %0d interfaces, interface %0d cut",
                       env.cfg.num_if, cut_if));
    for (int i = 0; i < env.cfg.num_if; i++) begin
      pkt = line_packet(1500, i);
      if (i == cut_if) begin
        pkt.cut = 1'b1;
        pkt.cut_beat = $urandom_range(30, 10);
        env.line_in.send(pkt);
      end else begin
        send_line(pkt);
      end
    end

    // Count the packets that are open, between their first and last beat
    peak = 0;
    start = env.cycle;
    while (!env.line_in.idle() && env.cycle < start + 100000) begin
      @(posedge env.ctl.clk);
      open_now = 0;
      foreach (env.line_in.beat_index[key]) if (env.line_in.beat_index[key] > 0) open_now++;
      if (open_now > peak) peak = open_now;
    end
    env.note($sformatf("at most %0d line packets were open at once", peak));
    env.checks++;
    if (peak < env.cfg.num_if) begin
      env.fail($sformatf("only %0d line contexts were open at once", peak));
    end

    // Wait out the time-out, then use the cut interface again
    wait_cycles(20000);
    expect_stat("time-out drops", mzp_stats_pkg::EVT_REASM_TIMEOUT, 1);
    for (int j = 0; j < 4; j++) send_line(line_packet(300 + 200 * j, cut_if));
    settle("contexts");
    check_counters();
    env.check_pcap();
  endtask

  // Correctable, then uncorrectable errors in descriptor and link words of queued packets
  task qm_errors();
    int unsigned sizes[$] = '{64, 129, 300, 576};
    logic [31:0] value;
    logic [31:0] desc_err;
    logic [31:0] link_err;
    logic [31:0] leak_desc;
    logic [31:0] leak_chunks;
    logic [31:0] leaked_desc;
    logic [31:0] free_desc;
    int unsigned lost_chunks;
    int unsigned lost_packets;
    int unsigned lost_before;
    int unsigned chunks_before;
    logic [31:0] desc_before;
    logic [31:0] leak_chunks_before;
    full_setup(1'b1);
    env.flow_count = 8;
    env.watchdog = env.cycle + 1500000;

    // Correctable errors while queues are held and then drained
    env.note("phase 1: correctable errors in descriptor and link words under traffic");
    hold_outputs(1'b1);
    env.ingress_traffic(400, sizes, 10.0, 0);
    env.egress_traffic(400, sizes);
    wait_cycles(6000);
    pick_words(24, 800);
    foreach (picked[i]) inject_qm(i % 2, picked[i], 1'b0);
    hold_outputs(1'b0);
    settle("correctable");
    expect_stat("descriptor errors", mzp_stats_pkg::EVT_QM_DESC_ERR, 0);
    expect_stat("link errors", mzp_stats_pkg::EVT_QM_LINK_ERR, 0);
    for (int r = 0; r < 2; r++) begin
      env.read(env.regs.find("ctrl", $sformatf("ECC_COUNT%0d", RAMID_QM_BASE + r)), value);
      env.checks++;
      if (value[31:16] != 0) env.fail($sformatf("ECC_COUNT%0d shows uncorrectable errors", r));
      env.note($sformatf("ECC_COUNT%0d: %0d corrected", RAMID_QM_BASE + r, value[15:0]));
    end

    // Uncorrectable errors, which lose packets that the scoreboard then excuses
    env.note("phase 2: uncorrectable errors in descriptor and link words under traffic");
    sb.allow_loss = 1'b1;
    lost_before = sb.lost;
    chunks_before = sb.lost_chunks;
    read_stat_count(mzp_stats_pkg::EVT_QM_DESC_ERR, desc_before);
    read_stat_count(mzp_stats_pkg::EVT_QM_LEAK_CHUNK, leak_chunks_before);
    hold_outputs(1'b1);
    env.ingress_traffic(400, sizes, 10.0, 0);
    env.egress_traffic(400, sizes);
    wait_cycles(6000);
    pick_words(40, 1600);
    foreach (picked[i]) inject_qm(i % 2, picked[i], 1'b1);
    hold_outputs(1'b0);
    env.drain(6000);
    lost_packets = sb.lost - lost_before + sb.outstanding();
    lost_chunks = 0;
    foreach (sb.expected[id]) lost_chunks += (sb.expected[id].pkt.size() + IH_BYTES + 255) / 256;
    lost_chunks += sb.lost_chunks - chunks_before;
    read_stat_count(mzp_stats_pkg::EVT_QM_DESC_ERR, desc_err);
    read_stat_count(mzp_stats_pkg::EVT_QM_LINK_ERR, link_err);
    read_stat_count(mzp_stats_pkg::EVT_QM_LEAK_DESC, leak_desc);
    read_stat_count(mzp_stats_pkg::EVT_QM_LEAK_CHUNK, leak_chunks);
    env.read(env.regs.find("qm", "LEAKED_DESC"), leaked_desc);
    desc_err -= desc_before;
    env.read(env.regs.find("qm", "FREE_DESC"), free_desc);
    env.note($sformatf({"%0d packets (%0d chunks) lost; descriptor errors %0d, link errors %0d, ",
                        "leaked descriptors %0d, leaked chunks %0d"}, lost_packets, lost_chunks,
                       desc_err, link_err, leak_desc, leak_chunks));
    env.checks += 4;
    if (desc_err + link_err == 0) env.fail("no injected uncorrectable error reached a packet");
    if (desc_err + leak_desc != lost_packets) begin
      env.fail($sformatf("%0d packets lost, but the queue manager counts %0d", lost_packets,
                         desc_err + leak_desc));
    end
    if (leak_chunks - leak_chunks_before != lost_chunks) begin
      env.fail($sformatf("lost packets held %0d chunks, leaked chunks rose by %0d", lost_chunks,
                         leak_chunks - leak_chunks_before));
    end
    if (leaked_desc != leak_desc || free_desc + leaked_desc != env.cfg.num_desc) begin
      env.fail($sformatf("LEAKED_DESC %0d, FREE_DESC %0d against %0d leaked descriptors counted",
                         leaked_desc, free_desc, leak_desc));
    end
    sb.forget_all();

    // Chunks of the lost packets stay chained, and every other chunk returns
    env.check_chunks("uncorrectable", 1'b1, leak_chunks, leak_desc);
    expect_irq(IRQ_QM_ERR, "QM_ERR");
    env.check_pcap();
  endtask

  // Distinct word addresses below a limit, so that no word is hit twice
  int unsigned picked[$];
  bit used[int unsigned];

  function void pick_words(int unsigned count, int unsigned limit);
    int unsigned addr;
    picked.delete();
    while (picked.size() < count) begin
      addr = $urandom_range(limit - 1, 0);
      if (used.exists(addr)) continue;
      used[addr] = 1'b1;
      picked.push_back(addr);
    end
  endfunction

  // Hold the line output and every fabric destination's credits, or let them go
  task hold_outputs(bit hold);
    env.line_out.ready_pct = hold ? 0 : 100;
    for (int d = 0; d < env.cfg.num_fab_ports; d++) env.fabric.credit_pct[d] = hold ? 0 : 100;
  endtask

  // One or two flipped bits in a descriptor (0) or link (1) word
  task inject_qm(int unsigned which, int unsigned addr, bit two);
    env.write_reg("ctrl", "INJ_ADDR", addr);
    env.write_reg("ctrl", "INJ_BIT", (32'd30 << 16) | 32'(1 + $urandom_range(20, 0)));
    env.write_reg("ctrl", "INJ_CTRL", (32'h1 << 31) | (32'(two) << 8) | (RAMID_QM_BASE + which));
  endtask

  // 65-byte packets at 10 Gb/s to one destination with a given number of credits
  task credits();
    int unsigned sizes[$] = '{65};
    int unsigned count;
    int unsigned credits;
    int unsigned delay;
    int unsigned port;
    real rate;
    if (!$value$plusargs("credits=%d", credits)) credits = 48;
    if (!$value$plusargs("credit_delay=%d", delay)) delay = 25;
    port = 5;
    credits_per_port = credits;
    env.fabric.credit_delay = delay;
    full_setup(1'b1);
    count = 3000;
    env.watchdog = env.cycle + 1000000;
    env.line_in.bytes_per_cycle = gbps_to_bytes(10.0);
    env.note($sformatf("%0d credits per destination returned after %0d cycles, all to port %0d",
                       credits, delay, port));
    for (int i = 0; i < count; i++) send_line(flow_line_packet(i % 64, 65, 4, port));
    settle("credits");
    env.report_rates("credits");
    env.note($sformatf("fabric output with %0d credits returned after %0d cycles", credits, delay));
    keeps_up(DEST_FABRIC, env.line_in.last_cycle, "fabric output");
    rate = env.rate_of(sb.out_bytes[DEST_FABRIC], sb.out_first[DEST_FABRIC],
                       sb.out_last[DEST_FABRIC]);
    env.checks += 2;
    if (rate < 9.75) env.fail($sformatf("fabric output %.2f Gb/s with %0d credits", rate, credits));
    rate = env.rate_of(env.line_in.sent_bytes, env.line_in.first_cycle, env.line_in.last_cycle);
    if (rate < 9.8) env.fail($sformatf("line input held to %.2f Gb/s", rate));
  endtask

  // Most destinations short of credit at once while the line output runs at 10 Gb/s, after a
  // phase with plenty of credit for the baseline of the read count
  task parked();
    credits_per_port = 48;
    full_setup(1'b1);
    env.fabric.credit_delay = 25;
    env.fabric.bytes_per_cycle = gbps_to_bytes(10.0);
    env.watchdog = env.cycle + 3000000;
    parked_phase("plenty of credit", 0);
    parked_phase("12 of 16 destinations without credit for 10,000 cycles", 10000);
    env.check_chunks("parked");
  endtask

  task parked_phase(string what, int unsigned starve_cycles);
    int unsigned sizes[$] = '{65, 129, 576, 1500};
    longint unsigned reads_before;
    longint unsigned needed;
    longint unsigned reads;
    logic [31:0] fills;
    logic [31:0] fills_before;
    real rate;
    sb.out_bytes.delete();
    sb.out_first.delete();
    sb.out_last.delete();
    sb.latency_count = 0;
    sb.latency_sum = 0;
    sb.latency_max = 0;
    env.line_in.first_cycle = 0;
    env.line_in.sent_bytes = 0;
    env.line_in.sent_packets = 0;
    env.fabric.first_send = 0;
    env.fabric.sent_bytes = 0;
    env.fabric.cells_sent = 0;
    reads_before = env.mem[0].rd_beats + env.mem[1].rd_beats;
    env.read(env.regs.find("bufmgr", "FILLS"), fills_before);
    env.note($sformatf("%s: 48 credits per destination returned after 25 cycles", what));
    if (starve_cycles > 0) begin
      fork
        begin
          for (int d = 0; d < 12; d++) env.fabric.credit_pct[d] = 0;
          wait_cycles(starve_cycles);
          for (int d = 0; d < 12; d++) env.fabric.credit_pct[d] = 100;
        end
      join_none
    end
    env.ingress_traffic(600, sizes, 10.0, 0);
    env.egress_traffic(900, sizes);
    needed = 0;
    foreach (sb.expected[id]) needed += (sb.expected[id].pkt.size() + IH_BYTES + 63) / 64;
    quiet(400000);
    sb.final_check();
    env.report_rates(what);
    reads = env.mem[0].rd_beats + env.mem[1].rd_beats - reads_before;
    env.read(env.regs.find("bufmgr", "FILLS"), fills);
    reads -= fills - fills_before;
    env.note($sformatf("%s: %0d DRAM read beats for packets, %0d needed, %0d read again (%.1f%%)",
                       what, reads, needed, reads > needed ? reads - needed : 0,
                       100.0 * (real'(reads) - real'(needed)) / real'(needed)));
    env.checks++;
    if (reads < needed) env.fail($sformatf("only %0d read beats for %0d needed", reads, needed));
    keeps_up(DEST_LINE, env.fabric.last_send, {"line output, ", what});
    rate = env.rate_of(env.line_in.sent_bytes, env.line_in.first_cycle, env.line_in.last_cycle);
    env.checks++;
    if (rate < 9.8) env.fail($sformatf("%s: line input held to %.2f Gb/s", what, rate));
  endtask

  // Peak of the resolution unit's live tags under IPv6 host routes at line rate
  task live_tags();
    int unsigned sizes[$] = '{100};
    int unsigned peak;
    int unsigned samples;
    real rate;
    logic [31:0] status;
    full_setup(1'b0, 90);
    env.watchdog = env.cycle + 1000000;

    // Packets from the fabric share the header path and retire in order behind the lookups
    env.fabric.bytes_per_cycle = gbps_to_bytes(10.0);
    ingress_v6(2500, sizes);
    env.egress_traffic(3900, '{64});
    peak = 0;
    samples = 0;
    while (!env.line_in.idle()) begin
      env.read(env.regs.find("resolve", "STATUS"), status);
      samples++;
      if (status[15:8] > peak) peak = status[15:8];
    end
    env.note($sformatf("resolution live tags peaked at %0d of 128 over %0d reads, IPv6 /128-heavy tables, 100-byte packets on the line and 64-byte packets from the fabric",
                       peak, samples));
    settle("live tags");
    env.report_rates("live tags");
    rate = env.rate_of(env.line_in.sent_bytes, env.line_in.first_cycle, env.line_in.last_cycle);
    env.checks += 2;
    if (rate < 9.8) env.fail($sformatf("line input ran at %.2f Gb/s with IPv6 host routes", rate));
    if (peak >= 128) env.fail("every resolution tag was live");
    check_counters();
  endtask

  // Track a 10 Gb/s server fed by the fabric input's cells, by the datagram bytes that start in
  // each cell, until told to stop
  bit serving;
  real server_end;

  task follow_server();
    longint unsigned seen;
    real per_cycle;
    per_cycle = gbps_to_bytes(10.0);
    seen = env.fabric.sent_bytes;
    server_end = 0.0;
    serving = 1'b1;
    fork
      while (serving) begin
        @(posedge env.ctl.clk);
        if (env.fabric.sent_bytes != seen) begin
          if (server_end < real'(env.fabric.cycle)) server_end = real'(env.fabric.cycle);
          server_end += real'(env.fabric.sent_bytes - seen) / per_cycle;
          seen = env.fabric.sent_bytes;
        end
      end
    join_none
  endtask

  // 64-byte packets from the fabric to random interfaces (or all to one) and classes at 10 Gb/s,
  // beside 64-byte line packets to the fabric, with one route to each other port
  task spread_64(bit one_if);
    localparam int unsigned COUNT = 1500;
    int unsigned sizes[$] = '{64};
    int unsigned target_if;
    int unsigned per_if[int unsigned];
    longint unsigned line_end;
    real rate;
    real line_gbps;

    // Routes, credits and rates
    sb.pcap = new("line_tx.pcap");
    env.fabric.init_credits = credits_per_port;
    env.watchdog = env.cycle + 2000000;
    env.make_routes(0, 1'b0);
    for (int p = 0; p < env.cfg.num_fab_ports; p++) begin
      route_t route;
      mzp_route_result_t result;
      if (p == OWN_PORT) continue;
      route.v6 = 1'b0;
      route.len = 16;
      route.addr = {8'd10, 8'(p), 112'h0};
      result = '0;
      result.out_port = PORT_W'(p);
      result.out_if = IF_W'(p % env.cfg.num_if);
      result.action = RT_FORWARD;
      route.result = 35'(result);
      model.routes.push_back(route);
    end
    env.route_backdoor = 1'b0;
    env.configure();
    env.line_in.max_active = 16;
    env.fabric.bytes_per_cycle = gbps_to_bytes(10.0);
    target_if = any_if();
    env.note($sformatf("%0d routes, one to each other port; %0d packets of 64 bytes each way at 10 Gb/s, from the fabric to %s",
                       model.routes.size(), COUNT, one_if ? $sformatf("interface %0d", target_if) :
                       "random interfaces"));

    // Both directions at once
    follow_server();
    env.ingress_traffic(COUNT, sizes, 10.0, 0);
    for (int i = 0; i < COUNT; i++) begin
      int unsigned out_if;
      out_if = one_if ? target_if : any_if();
      per_if[out_if] = per_if.exists(out_if) ? per_if[out_if] + 1 : 1;
      send_fabric(other_port(), $urandom_range(7, 0), egress_packet(64), out_if);
    end
    env.note($sformatf("fabric packets spread over %0d interfaces", per_if.num()));
    quiet(200000);
    serving = 1'b0;
    settle(one_if ? "one interface 64" : "spread 64");
    env.report_rates(one_if ? "one interface 64" : "spread 64");

    // Inputs at the offered rate
    rate = env.rate_of(env.line_in.sent_bytes, env.line_in.first_cycle, env.line_in.last_cycle);
    env.checks++;
    if (rate < 9.8) env.fail($sformatf("line input ran at %.2f Gb/s, offered 10", rate));
    rate = env.rate_of(env.fabric.sent_bytes, env.fabric.first_send, env.fabric.last_send);
    env.checks++;
    if (rate < 9.8) env.fail($sformatf("fabric input ran at %.2f Gb/s, offered 10", rate));

    // Line output against the input and the ideal server
    env.checks++;
    if (!sb.out_bytes.exists(DEST_LINE)) begin
      env.fail("nothing left on the line output");
      return;
    end
    line_end = sb.out_last[DEST_LINE];
    line_gbps = env.rate_of(sb.out_bytes[DEST_LINE], sb.out_first[DEST_LINE], line_end);
    env.note($sformatf("line output %.2f Gb/s over cycles %0d to %0d, %0d bytes; a 10 Gb/s server of the fabric input ends at %.0f, the line output %.0f cycles later",
                       line_gbps, sb.out_first[DEST_LINE], line_end, sb.out_bytes[DEST_LINE],
                       server_end, real'(line_end) - server_end));
    keeps_up(DEST_LINE, env.fabric.last_send, "line output");
    env.check_pcap();
  endtask
endclass
