// Design-review cases at the top level

class mzp_top_review extends mzp_top_case;
  localparam real LINE_GBPS = 10.0;
  localparam int unsigned CONGESTED_PORT = 1;

  function new(mzp_top_env env);
    super.new(env);
  endfunction

  task run(string name);
    if (!env.unicast_path_built() || !env.has("linesched")) begin
      env.fail("the unicast and processor paths are not built in the top");
      return;
    end
    case (name)
      "header_rate": header_rate();
      "channel_balance": channel_balance();
      "proc_ih": proc_ih();
      default: env.fail($sformatf("unknown review test %s", name));
    endcase
  endtask

  // 64-byte packets at line rate into the line and from the fabric at once
  task header_rate();
    int unsigned count;
    longint unsigned first_in;
    longint unsigned last_in;
    longint unsigned last_out;
    real offered;
    real carried;
    real line_rate;
    real fabric_rate;
    longint unsigned window_start;
    longint unsigned window_end;
    int unsigned left_start;
    int unsigned left_end;
    int unsigned line_start;
    int unsigned line_end;
    // The peers grant 32 credits per destination, one receive FIFO of the block's own size
    env.fabric.init_credits = env.cfg.fab_rx_fifo_cells;
    prepare(48, LINE_GBPS);
    count = 2000;
    env.note($sformatf("offering %0d packets of 64 bytes each way at %.1f Gb/s", count, LINE_GBPS));
    for (int i = 0; i < count; i++) begin
      send_line(line_packet(64, any_if()));
      send_fabric(other_port(), $urandom_range(7, 0), egress_packet(64), any_if());
    end

    // Count departures over the steady part, from a quarter of the run (a 64-byte packet every
    // 4.096 cycles) to the last input
    wait_cycles(count * 4096 / 1000 / 4);
    window_start = env.cycle;
    left_start   = departures();
    line_start   = seen_on(DEST_LINE);
    while (!(env.line_in.idle() && env.fabric.idle())) @(posedge env.ctl.clk);
    window_end = env.cycle;
    left_end   = departures();
    line_end   = seen_on(DEST_LINE);
    quiet(60000);
    first_in = (env.line_in.first_cycle < env.fabric.first_send) ? env.line_in.first_cycle :
        env.fabric.first_send;
    last_in = (env.line_in.last_cycle > env.fabric.last_send) ? env.line_in.last_cycle :
        env.fabric.last_send;
    last_out = sb.last_progress;

    // Both inputs at line rate, and the header path carrying both into the outputs
    line_rate =
        env.rate_of(env.line_in.sent_bytes, env.line_in.first_cycle, env.line_in.last_cycle);
    fabric_rate = env.rate_of(env.fabric.sent_bytes, env.fabric.first_send, env.fabric.last_send);
    offered = real'(2 * count) / real'(last_in - first_in);
    carried = real'(left_end - left_start) / real'(window_end - window_start);
    env.note($sformatf(
             "line input %.2f Gb/s, fabric input %.2f Gb/s, %.3f packets per cycle offered, %.3f left over cycles %0d to %0d, last one %0d cycles after the last input",
             line_rate,
             fabric_rate,
             offered,
             carried,
             window_start,
             window_end,
             last_out - last_in
             ));
    env.note($sformatf(
             "over the same cycles %.3f packets per cycle left on the line and %.3f on the fabric",
             real'(line_end - line_start) / real'(window_end - window_start),
             real'(left_end - left_start - line_end + line_start) / real'(window_end - window_start)
             ));
    env.checks += 3;
    if (line_rate < LINE_GBPS * 0.98) env.fail($sformatf("line input ran at %.2f Gb/s", line_rate));
    if (fabric_rate < LINE_GBPS * 0.98) begin
      env.fail($sformatf("fabric input ran at %.2f Gb/s", fabric_rate));
    end
    if (carried < offered * 0.98 || last_out > last_in + 2000) begin
      env.fail($sformatf(
               "the header path carried %.3f of %.3f packets per cycle offered, the last one %0d cycles after the last input",
               carried,
               offered,
               last_out - last_in
               ));
    end
    settle("header rate");
    check_counters();
    env.check_pcap();
  endtask

  function int unsigned departures();
    int unsigned total;
    total = 0;
    foreach (sb.seen[dest]) total += sb.seen[dest];
    return total;
  endfunction

  // Two interleaved interfaces of one-chunk packets to an output that gets no credit
  task channel_balance();
    int unsigned interfaces[2];
    int unsigned ids[2][$];
    int unsigned offered;
    int unsigned admitted;
    int unsigned stalls;
    int unsigned reserve;
    int unsigned chunks_per_channel;
    int unsigned beats[2];
    logic [31:0] free[2];
    logic [31:0] value;
    bit watching;

    // Every route leads to the congested port, which has no credit until the end
    env.fabric.init_credits = env.cfg.fab_rx_fifo_cells;
    env.fabric.credit_pct[CONGESTED_PORT] = 0;
    sb.pcap = new("line_tx.pcap");
    env.make_routes(24, 1'b0);
    foreach (model.routes[i]) model.routes[i].result[4:0] = CONGESTED_PORT;
    env.configure();
    env.line_in.bytes_per_cycle = 0.0;
    env.line_in.interleave_pct  = 100;
    env.read(env.regs.find("bufmgr", "RESERVE0"), value);
    reserve = value;
    chunks_per_channel = env.cfg.num_chunks / 2;

    // Past the buffer by a tenth, so that the last packets meet the reserve
    offered = env.cfg.num_chunks * 11 / 10;
    interfaces[0] = 3;
    interfaces[1] = 9;
    sb.allow_loss = 1'b1;
    for (int i = 0; i < offered; i++) begin
      mzp_packet pkt;
      pkt = line_packet($urandom_range(CHUNK_BYTES - IH_BYTES, 64), interfaces[i%2]);
      ids[i%2].push_back(pkt.id);
      send_line(pkt);
    end
    env.note($sformatf(
             "offering %0d packets of one chunk on interfaces %0d and %0d to port %0d, a beat in every cycle",
             offered,
             interfaces[0],
             interfaces[1],
             CONGESTED_PORT
             ));

    // Count the cycles in which the line input holds a beat back
    stalls   = 0;
    watching = 1'b1;
    fork
      while (watching) begin
        @(negedge env.ctl.clk);
        if (env.line_in.vif.tvalid === 1'b1 && env.line_in.vif.tready !== 1'b1) stalls++;
      end
    join_none
    env.watchdog = env.cycle + 100000;
    while (!env.line_in.idle()) @(posedge env.ctl.clk);
    wait_cycles(2000);
    watching = 1'b0;
    beats[0] = env.mem[0].wr_beats;
    beats[1] = env.mem[1].wr_beats;
    env.read(env.regs.find("bufmgr", "FREE0"), free[0]);
    env.read(env.regs.find("bufmgr", "FREE1"), free[1]);
    env.note($sformatf(
             "line input stalled %0d cycles, free chunks %0d and %0d, write beats %0d and %0d",
             stalls,
             free[0],
             free[1],
             beats[0],
             beats[1]
             ));
    env.checks += 2;
    if (stalls != 0) env.fail($sformatf("the line input stalled for %0d cycles", stalls));
    if (beats[0] + beats[1] == 0 ||
        (beats[0] > beats[1] ? beats[0] - beats[1] : beats[1] - beats[0]) * 50 >
        beats[0] + beats[1]) begin
      env.fail($sformatf("write beats %0d and %0d differ by more than 2%%", beats[0], beats[1]));
    end
    env.expect_eq(free[0], reserve, "bufmgr.FREE0 with the buffer full");
    env.expect_eq(free[1], reserve, "bufmgr.FREE1 with the buffer full");

    // Each pool of first chunks holds its chunks, the line's eight are all taken by packets
    admitted = 2 * (chunks_per_channel - reserve) - 12;
    for (int i = 0; i < offered - admitted; i++) model.count_drop("nobuf");
    expect_stat("no-buffer drops", mzp_stats_pkg::EVT_REASM_NOBUF, offered - admitted);
    expect_reg("bufmgr", "CHAINED", 2 * (chunks_per_channel - reserve));

    // Credits again, then every admitted packet leaves
    env.fabric.credit_pct[CONGESTED_PORT] = 100;
    env.note("credits toward the congested port again");
    quiet(200000, offered - admitted);
    foreach (ids[f]) check_refused_last(ids[f], interfaces[f]);
    sb.allowed_losses = offered - admitted;
    foreach (ids[f]) begin
      foreach (ids[f][i]) sb.forget(ids[f][i]);
    end
    sb.forget_order();
    settle("channel balance");

    // Undo the predictions of the refused packets before the counters are compared
    model.outcomes["voq"] -= offered - admitted;
    model.lookups -= offered - admitted;
    model.hits -= offered - admitted;
    check_counters();
    env.check_pcap();
  endtask

  // The refused packets of an interface are the last ones it sent
  function void check_refused_last(int unsigned ids[$], int unsigned in_if);
    bit missing;
    int unsigned gaps;
    missing = 1'b0;
    gaps = 0;
    foreach (ids[i]) begin
      if (sb.expected.exists(ids[i])) missing = 1'b1;
      else if (missing) gaps++;
    end
    env.checks++;
    if (gaps != 0) begin
      env.fail($sformatf(
               "interface %0d: %0d packets left after an earlier one was refused", in_if, gaps));
    end
  endfunction

  // Packets to processor queues by every path, each with its IH checked field by field
  task proc_ih();
    int unsigned interfaces[$];
    bit returning;
    int unsigned credits;
    // A third of the routes send to the processor, a sixth drop, and misses go to the processor
    sb.pcap = new("line_tx.pcap");
    env.make_routes(48, 1'b0);
    foreach (model.routes[i]) begin
      if (i % 6 < 2) model.routes[i].result[18:17] = RT_PROC;
      else if (i % 6 == 2) model.routes[i].result[18:17] = RT_DROP;
    end
    model.noroute_to_proc = 1'b1;
    env.configure();
    env.line_in.bytes_per_cycle = LINE_GBPS * 1.0e9 / 8.0 / 80.0e6;
    env.fabric.bytes_per_cycle  = LINE_GBPS * 1.0e9 / 8.0 / 80.0e6;
    all_interfaces(interfaces);

    // Return one window credit to the queue named in every IH the processor receives
    returning = 1'b1;
    credits   = 0;
    fork
      while (returning) begin
        @(posedge env.ctl.clk);
        while (env.proc_adapter.credits_due.size() > 0) begin
          mzp_ih_t ih;
          ih = '0;
          ih.cmd = CMD_CREDIT;
          ih.credit_queue = PQ_W'(env.proc_adapter.credits_due.pop_front());
          ih.credit_count = 1;
          send_proc(ih, egress_packet(64));
          credits++;
        end
      end
    join_none

    env.note("line packets to routes that forward, send to the processor, drop and miss");
    for (int i = 0; i < 160; i++) begin
      mzp_packet pkt;
      // Send one packet in sixteen past 1,500 bytes, so that long packets reach the processor
      pkt = line_packet((i % 16 == 7) ? $urandom_range(9216, 1501) : $urandom_range(600, 64),
                        any_if());
      if (i % 5 == 0) env.set_destination(pkt, {8'd192, 8'd0, 112'($urandom)});
      send_line(pkt);
    end
    env.note("processor packets of every command, with every IH field set");
    for (int i = 0; i < 160; i++) begin
      mzp_ih_t   ih;
      mzp_packet pkt;
      ih = {$urandom, $urandom, $urandom, $urandom};
      ih.timestamp = '0;
      ih.in_port = '0;
      case (i % 4)
        0: begin
          ih.cmd = CMD_INGRESS;
          pkt = line_packet($urandom_range(600, 64), 0);
          if (i % 8 == 0) env.set_destination(pkt, {8'd192, 8'd0, 112'($urandom)});
        end
        1: begin
          ih.cmd = CMD_DIRECT;
          ih.qkind = QK_PROC;
          ih.qindex = QIDX_W'($urandom_range(env.cfg.num_proc_queues - 1, 0));
          pkt = egress_packet($urandom_range(600, 64));
        end
        2: begin
          ih.cmd = CMD_DIRECT;
          ih.qkind = QK_VOQ;
          ih.qindex = QIDX_W'($urandom_range(env.cfg.num_fab_ports * 8 - 1, 8));
          pkt = egress_packet($urandom_range(600, 64));
        end
        default: begin
          ih.cmd = CMD_EGRESS;
          pkt = egress_packet($urandom_range(600, 64));
        end
      endcase
      ih.in_if = IF_W'(ih.in_if % env.cfg.num_if);
      ih.out_if = IF_W'(ih.out_if % env.cfg.num_if);
      ih.out_port = PORT_W'(ih.out_port % env.cfg.num_fab_ports);
      ih.credit_queue = PQ_W'(ih.credit_queue % env.cfg.num_proc_queues);
      send_proc(ih, pkt);
    end
    background(40, interfaces, 8, 576);
    quiet(60000);
    returning = 1'b0;
    wait_cycles(200);
    env.note($sformatf("returned %0d window credits", credits));
    settle("processor IH");
    check_counters();
    expect_reg("linesched", "CREDIT_EVENTS", model.enqueued("credit-event"));
    env.check_pcap();
  endtask
endclass
