// Reassembly length claims and buffer recovery at the top level

class mzp_top_reasm extends mzp_top_case;
  // Drop reasons as offsets from the first reassembly counter
  localparam int unsigned REASON_OVERLENGTH = 1;
  localparam int unsigned REASON_TRUNCATED = 2;
  localparam int unsigned REASON_LENGTH = 3;
  localparam int unsigned REASON_NOBUF = 6;
  localparam int unsigned SHAPED_FIRST = 1;
  localparam int unsigned SHAPED_LAST = 4;
  localparam int unsigned FILL_CHUNKS = 4700;

  // A /16 of its own, so that a short IPv6 packet still finds a route with its stamp in the address
  localparam logic [127:0] SHORT_PREFIX = {16'h3FFE, 112'h0};

  function new(mzp_top_env env);
    super.new(env);
  endfunction

  task run(string name);
    if (!env.unicast_path_built() || !env.has("linesched") || !env.has("stats")) begin
      env.fail("the unicast and processor paths and the statistics are not built in the top");
      return;
    end
    case (name)
      "claim6": claim6();
      "claim4": claim4();
      "refused_pool": refused_pool();
      default: env.fail($sformatf("unknown reassembly test %s", name));
    endcase
  endtask

  function int unsigned drop_index(int unsigned reason);
    return mzp_stats_pkg::STAT_EVT_BASE + mzp_stats_pkg::EVT_REASM_ABORT + reason;
  endfunction

  // Routes without defaults plus the short prefix, with the drop pairs in the statistics table
  task prepare_claims();
    route_t route;
    mzp_route_result_t result;
    sb.pcap = new("line_tx.pcap");
    env.make_routes(48, 1'b0);
    result = '0;
    result.out_port = PORT_W'(1);
    result.out_if = IF_W'(3);
    result.action = RT_FORWARD;
    route.v6 = 1'b1;
    route.len = 16;
    route.addr = SHORT_PREFIX;
    route.result = 35'(result);
    model.routes.push_back(route);
    model.routes_changed();
    env.configure();
    env.line_in.bytes_per_cycle = 0.0;
    env.fabric.bytes_per_cycle = 10.0e9 / 8.0 / 80.0e6;
    env.stats.add(drop_index(REASON_OVERLENGTH), "over-length drops");
    env.stats.add(drop_index(REASON_TRUNCATED), "truncated drops");
    env.stats.add(drop_index(REASON_LENGTH), "length mismatch drops");
    env.stats.add(drop_index(REASON_NOBUF), "no-buffer drops");
  endtask

  // Clear the drop interrupt and enable it alone on the pin
  task arm_irq();
    logic [31:0] value;
    env.write_reg("ctrl", "IRQ_STATUS", 32'h1 << IRQ_REASM_DROP);
    env.write_reg("ctrl", "IRQ_ENABLE", 32'h1 << IRQ_REASM_DROP);
    env.read(env.regs.find("ctrl", "IRQ_STATUS"), value);
    env.checks += 2;
    if (value[IRQ_REASM_DROP]) env.fail("IRQ_STATUS.REASM_DROP still set after its clear");
    repeat (2) @(posedge env.ctl.clk);
    if (env.ctl.irq !== 1'b0) env.fail("irq high with only REASM_DROP enabled and clear");
  endtask

  // Check the drop interrupt in IRQ_STATUS and on the pin
  task expect_drop_irq(bit want, string what);
    logic [31:0] value;
    env.read(env.regs.find("ctrl", "IRQ_STATUS"), value);
    env.checks += 2;
    if (value[IRQ_REASM_DROP] != want) begin
      env.fail($sformatf("%s: IRQ_STATUS.REASM_DROP is %0d, expected %0d", what,
                         value[IRQ_REASM_DROP], want));
    end
    if (env.ctl.irq !== want) begin
      env.fail($sformatf("%s: irq is %b with REASM_DROP enabled, expected %0d", what, env.ctl.irq,
                         want));
    end
  endtask

  // Send a line packet and count a predicted drop with the bytes the specification gives it
  function void send_counted(mzp_packet pkt);
    string reason;
    ip_info_t ip;
    int unsigned bytes;
    reason = model.check(pkt);
    send_line(pkt);
    ip = pkt.info();
    if (reason == "truncated") begin
      env.stats.count(drop_index(REASON_TRUNCATED), pkt.size(), 1'b1);
    end else if (reason == "over-length") begin
      // Dropped by the beat that takes it past 9,216 bytes
      bytes = (MAX_PKT_BYTES / LINE_KEEP_W + 1) * LINE_KEEP_W;
      if (bytes > pkt.size()) bytes = pkt.size();
      env.stats.count(drop_index(REASON_OVERLENGTH), bytes, 1'b1);
    end else if (reason == "length") begin
      // Dropped by the beat that takes it past its claim
      bytes = (ip.ip_len / LINE_KEEP_W + 1) * LINE_KEEP_W;
      if (bytes > pkt.size()) bytes = pkt.size();
      env.stats.count(drop_index(REASON_LENGTH), bytes, 1'b1);
    end else if (reason != "") begin
      env.fail($sformatf("%s is dropped as %s, which the test does not count", pkt.describe(),
                         reason));
    end
  endfunction

  // An IPv6 packet of any size that claims a payload, under the short prefix
  function mzp_packet long_claim6(int unsigned size, int unsigned payload, int unsigned in_if);
    mzp_packet pkt;
    pkt = env.make_packet("udp6", 100, in_if);
    env.set_destination(pkt, SHORT_PREFIX | 128'($urandom));
    pkt.resize(size, $urandom);
    pkt.put16(4, payload);
    pkt.stamp(pkt.id);
    pkt.kind = $sformatf("udp6 of %0d bytes claiming %0d", size, 40 + payload);
    return pkt;
  endfunction

  // An IPv4 packet with IHL 5, a claimed total length and a correct header checksum
  function mzp_packet long_claim4(int unsigned size, int unsigned total, int unsigned in_if);
    mzp_packet pkt;
    pkt = line_packet(size, in_if, 4);
    pkt.data[0] = 8'h45;
    pkt.put16(2, total);
    pkt.put16(10, pkt.ipv4_checksum());
    pkt.kind = $sformatf("%s of %0d bytes claiming %0d", pkt.kind, size, total);
    return pkt;
  endfunction

  // Wait for the line input to take every beat offered, failing once the limit has passed
  task wait_line_taken(int unsigned limit, string what);
    longint unsigned start;
    start = env.cycle;
    while (!env.line_in.idle() && env.cycle < start + limit) @(posedge env.ctl.clk);
    env.checks++;
    if (!env.line_in.idle()) begin
      env.fail($sformatf("%s: line_rx_tready low for %0d cycles, %0d beats taken in all", what,
                         limit, env.line_in.beats));
    end
  endtask

  // Check the packets and bytes of one counter pair
  task expect_stat_bytes(string name, int unsigned index, longint unsigned packets,
                         longint unsigned bytes);
    longint unsigned seen_packets;
    longint unsigned seen_bytes;
    env.read_stat(index, seen_packets, seen_bytes);
    env.checks++;
    if (seen_packets != packets || seen_bytes != bytes) begin
      env.fail($sformatf("statistics 0x%03h (%s) counted %0d packets of %0d bytes, expected %0d of %0d",
                         index, name, seen_packets, seen_bytes, packets, bytes));
    end else begin
      env.note($sformatf("statistics 0x%03h (%s) = %0d packets of %0d bytes as predicted", index,
                         name, packets, bytes));
    end
  endtask

  // Good line packets on interfaces other than the one given, and fabric packets
  function void good_between(int unsigned count, int unsigned busy_if);
    int unsigned sizes[$] = '{64, 65, 129, 300, 576, 1500};
    int unsigned in_if;
    for (int i = 0; i < count; i++) begin
      in_if = (busy_if + 1 + $urandom_range(env.cfg.num_if - 2, 0)) % env.cfg.num_if;
      send_counted(line_packet(sizes[$urandom_range(sizes.size()-1, 0)], in_if));
      send_fabric(other_port(), $urandom_range(7, 0),
                  egress_packet(sizes[$urandom_range(sizes.size()-1, 0)]), any_if());
    end
  endfunction

  // IPv6 packets whose payload length claims more than 65,535 bytes
  task claim6();
    mzp_packet pkt;
    int unsigned interfaces[$];
    int unsigned in_if;
    prepare_claims();
    arm_irq();

    // One packet of 33 bytes in two beats on interface 5, alone in the block
    pkt = long_claim6(33, 16'hFFF9, 5);
    env.note($sformatf("line interface 5: %s in two beats", pkt.kind));
    send_counted(pkt);
    wait_line_taken(2000, "the 33-byte IPv6 packet");
    quiet(20000);
    expect_stat_bytes("truncated drops", drop_index(REASON_TRUNCATED), 1, 33);
    expect_stat_bytes("length mismatch drops", drop_index(REASON_LENGTH), 0, 0);
    expect_drop_irq(1'b1, "after the 33-byte IPv6 packet");

    // Packets of 41 to 300 bytes claiming 65,537 to 65,575, each beside good traffic
    env.note("IPv6 packets of 41 to 300 bytes with payload lengths of 65,497 to 65,535");
    for (int i = 0; i < 20; i++) begin
      int unsigned size;
      int unsigned payload;
      size = (i == 0) ? 41 : (i == 1) ? 300 : $urandom_range(300, 41);
      payload = (i == 0) ? 65535 : (i == 1) ? 65497 : $urandom_range(65535, 65497);
      in_if = (3 * i + 1) % env.cfg.num_if;
      send_counted(long_claim6(size, payload, in_if));
      good_between(2, in_if);
    end

    // Claims past 9,216 bytes in packets of 9,216 bytes and of more
    env.note("IPv6 packets of 9,216 and 9,250 bytes claiming 65,575 and 65,540 bytes");
    send_counted(long_claim6(MAX_PKT_BYTES, 65535, 7));
    send_counted(long_claim6(MAX_PKT_BYTES + 34, 65500, 8));
    all_interfaces(interfaces);
    background(30, interfaces, 8);
    settle("IPv6 claims");
    check_counters();
    expect_drop_irq(1'b1, "at the end");
    env.check_pcap();
  endtask

  // IPv4 packets whose total length claims far more than they hold
  task claim4();
    mzp_packet pkt;
    int unsigned interfaces[$];
    int unsigned in_if;
    prepare_claims();
    arm_irq();

    // 600 bytes in 19 beats on interface 1, then a good packet on interface 2
    pkt = long_claim4(600, 65530, 1);
    env.note($sformatf("line interface 1: %s in 19 beats", pkt.kind));
    send_counted(pkt);
    wait_line_taken(2000, "the 600-byte IPv4 packet claiming 65,530 bytes");
    send_counted(line_packet(100, 2, 4));
    wait_line_taken(2000, "the good 100-byte packet after it");
    quiet(20000);
    expect_stat_bytes("truncated drops", drop_index(REASON_TRUNCATED), 1, 600);
    expect_stat_bytes("length mismatch drops", drop_index(REASON_LENGTH), 0, 0);
    expect_drop_irq(1'b1, "after the 600-byte IPv4 packet");

    // Every total length from 65,520 to 65,535 in packets of more than one chunk
    if (env.failures == 0) begin
      env.note("IPv4 packets of 241 to 1,500 bytes with total lengths of 65,520 to 65,535");
      for (int unsigned total = 65520; total <= 65535; total++) begin
        in_if = (total * 5) % env.cfg.num_if;
        send_counted(long_claim4($urandom_range(1500, CHUNK_BYTES - IH_BYTES + 1), total, in_if));
        good_between(2, in_if);
      end

      // Claims past 9,216 bytes in packets of 9,216 bytes and of more
      env.note("IPv4 packets of 9,216 and 9,300 bytes claiming 65,535 and 65,530 bytes");
      send_counted(long_claim4(MAX_PKT_BYTES, 65535, 7));
      send_counted(long_claim4(MAX_PKT_BYTES + 84, 65530, 8));
      wait_line_taken(40000, "the IPv4 claims");
    end
    all_interfaces(interfaces);
    background(30, interfaces, 8);
    settle("IPv4 claims");
    check_counters();
    expect_drop_irq(1'b1, "at the end");
    env.check_pcap();
  endtask

  // Turn an interface's shaper on at rate 0, or off
  task write_shaper(int unsigned line_if, bit on);
    env.table_write(TBL_SCHED_BASE + 2, line_if, mzp_sched_words::shaper(on, 32'h0, MAX_PKT_BYTES));
  endtask

  // Chunks of a buffered packet, its IH included
  function int unsigned chunks_of(int unsigned size);
    return (size + IH_BYTES + CHUNK_BYTES - 1) / CHUNK_BYTES;
  endfunction

  // Wait until the inputs are idle and nothing has left for a while
  task wait_still(int unsigned limit, int unsigned still);
    longint unsigned start;
    longint unsigned last;
    start = env.cycle;
    if (env.watchdog < env.cycle + limit + 10000) env.watchdog = env.cycle + limit + 10000;
    forever begin
      @(posedge env.ctl.clk);
      last = (sb.last_progress > start) ? sb.last_progress : start;
      if (env.line_in.idle() && env.fabric.idle() && env.cycle > last + still) break;
      if (env.cycle > start + limit) begin
        env.fail($sformatf("departures still going after %0d cycles", limit));
        return;
      end
    end
  endtask

  // Fill the buffer behind closed shapers until first chunks are refused, drain it, then traffic
  task refused_pool();
    int unsigned reserve;
    int unsigned offered_chunks;
    int unsigned held_chunks;
    int unsigned dropped;
    int unsigned ids[$];
    int unsigned sizes[$];
    logic [31:0] free[2];
    mzp_packet pkt;
    int unsigned interfaces[$];

    prepare(48, 10.0);
    env.stats.add(drop_index(REASON_TRUNCATED), "truncated drops");
    env.stats.add(drop_index(REASON_LENGTH), "length mismatch drops");
    all_interfaces(interfaces);

    // Shapers of interfaces 1 to 4 on at rate 0, and one packet through each
    for (int i = SHAPED_FIRST; i <= SHAPED_LAST; i++) write_shaper(i, 1'b1);
    env.note($sformatf("shapers of interfaces %0d to %0d on at rate 0", SHAPED_FIRST, SHAPED_LAST));
    for (int i = SHAPED_FIRST; i <= SHAPED_LAST; i++) begin
      send_fabric(other_port(), $urandom_range(7, 0), egress_packet(300), i);
    end
    quiet(20000);

    // Fabric packets for the closed interfaces, past the whole buffer
    reserve = $urandom_range(8, 0);
    env.write_reg("bufmgr", "RESERVE0", reserve);
    env.write_reg("bufmgr", "RESERVE1", reserve);
    offered_chunks = 0;
    while (offered_chunks < FILL_CHUNKS) begin
      pkt = egress_packet($urandom_range(2000, 200));
      send_fabric(other_port(), $urandom_range(7, 0), pkt,
                  $urandom_range(SHAPED_LAST, SHAPED_FIRST));
      ids.push_back(pkt.id);
      sizes.push_back(pkt.size());
      offered_chunks += chunks_of(pkt.size());
    end
    env.note($sformatf("reserves %0d, offering %0d fabric packets of %0d chunks to interfaces %0d to %0d",
                       reserve, ids.size(), offered_chunks, SHAPED_FIRST, SHAPED_LAST));
    env.watchdog = env.cycle + 600000;
    while (!env.fabric.idle()) @(posedge env.ctl.clk);
    wait_cycles(3000);
    env.read(env.regs.find("bufmgr", "FREE0"), free[0]);
    env.read(env.regs.find("bufmgr", "FREE1"), free[1]);
    env.note($sformatf("every cell taken, free chunks %0d and %0d", free[0], free[1]));

    // Reserves high again, shapers off, and every held packet leaves
    env.write_reg("bufmgr", "RESERVE0", 32'h100);
    env.write_reg("bufmgr", "RESERVE1", 32'h100);
    for (int i = SHAPED_FIRST; i <= SHAPED_LAST; i++) write_shaper(i, 1'b0);
    env.note("shapers off, reserves 0x100");
    wait_still(300000, 20000);

    // The packets that never left were refused, and those held at once fit in the buffer
    dropped = 0;
    held_chunks = 0;
    foreach (ids[i]) begin
      if (sb.expected.exists(ids[i])) begin
        dropped++;
        sb.forget(ids[i]);
      end else begin
        held_chunks += chunks_of(sizes[i]);
      end
    end
    sb.forget_order();
    env.checks++;
    if (sb.outstanding() != 0) begin
      env.fail($sformatf("%0d copies still due after the packets of the filling were settled",
                         sb.outstanding()));
    end
    for (int i = 0; i < dropped; i++) model.count_drop("nobuf");
    model.outcomes["be"] -= dropped;
    env.note($sformatf("%0d of %0d packets dropped, %0d chunks held behind the shapers", dropped,
                       ids.size(), held_chunks));
    env.checks += 2;
    if (dropped == 0) env.fail("no packet was refused with the buffer offered past its size");
    if (held_chunks > env.cfg.num_chunks) begin
      env.fail($sformatf("%0d chunks held at once in a buffer of %0d", held_chunks,
                         env.cfg.num_chunks));
    end
    expect_stat("no-buffer drops after the filling", mzp_stats_pkg::EVT_REASM_NOBUF,
                model.dropped("nobuf"));

    // A quiet buffer, then packets that every chunk pool must serve
    wait_cycles(20000);
    env.read(env.regs.find("bufmgr", "FREE0"), free[0]);
    env.read(env.regs.find("bufmgr", "FREE1"), free[1]);
    env.note($sformatf("at rest, free chunks %0d + %0d = %0d of %0d", free[0], free[1],
                       free[0] + free[1], env.cfg.num_chunks));
    arm_irq();
    env.note("12 fabric and 12 line packets with routes");
    for (int i = 0; i < 12; i++) begin
      send_fabric(other_port(), $urandom_range(7, 0), egress_packet($urandom_range(1500, 64)),
                  any_if());
      send_line(line_packet($urandom_range(1500, 64), any_if()));
    end
    wait_still(60000, 5000);
    expect_stat("no-buffer drops at the end", mzp_stats_pkg::EVT_REASM_NOBUF, dropped);
    settle("after the refusals");
    check_counters();
    expect_drop_irq(1'b0, "after the last packets");
    env.check_pcap();
  endtask
endclass
