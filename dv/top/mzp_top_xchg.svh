// Rate exchange and pacing tests of the top level

class mzp_top_xchg extends mzp_top_case;
  localparam real LINE_GBPS = 10.0;
  localparam int unsigned FABSCHED_BASE = 32'hA000;
  localparam int unsigned APPLIED_BASE = FABSCHED_BASE + 32'h800;
  localparam int unsigned ALLOCATED_BASE = FABSCHED_BASE + 32'hC00;
  localparam int unsigned PACE_BURST = 4;
  localparam int unsigned APPLY_LATENCY = 48;
  // ALLOCATED registers read within one period, at about four cycles a read
  localparam int unsigned ALLOCATED_CHUNK = 40;

  mzp_xchg_player player;
  mzp_xchg_reset_player reset_player;
  mzp_xchg_drift_player drift_player;
  bit input_rules;
  int unsigned capacity;
  int unsigned num_voq;
  int unsigned applied_reads;
  int unsigned allocated_reads;
  int unsigned applied_nonzero;
  int unsigned applied_max;

  function new(mzp_top_env env);
    super.new(env);
    num_voq = env.cfg.num_fab_ports * XCHG_CLASSES;
    applied_reads = 0;
    allocated_reads = 0;
    applied_nonzero = 0;
    applied_max = 0;
    input_rules = 1'b0;
  endfunction

  task run(string name);
    if (!env.unicast_path_built() || !env.has("fabsched")) begin
      env.fail("the unicast path and the fabric scheduler are not built in the top");
      return;
    end
    case (name)
      "rates": rates();
      "pace": pace();
      "output_reset": output_reset();
      "drift": drift(1'b0, 1'b0, 1'b0);
      "drawn": drift(1'b1, 1'b0, 1'b0);
      "drift_loss": drift(1'b0, 1'b1, 1'b0);
      "slow": drift(1'b0, 1'b0, 1'b1);
      "swap": swap();
      "lost_raise": lost_raise();
      default: env.fail($sformatf("unknown exchange test %s", name));
    endcase
  endtask

  // Registers of the fabric scheduler
  task write_fabsched(string reg_name, logic [31:0] value);
    env.write_reg("fabsched", reg_name, value);
  endtask

  task read_fabsched(string reg_name, output logic [31:0] value);
    env.read(env.regs.find("fabsched", reg_name), value);
  endtask

  // Program the port, the capacity and the block's own reservations, and start the other ports
  task setup(int unsigned reserve_max, bit pacing);
    capacity = $urandom_range(32000, 20000);
    if (input_rules) begin
      reset_player = new(env.cfg.num_fab_ports, OWN_PORT, capacity);
      player = reset_player;
    end else player = new(env.cfg.num_fab_ports, OWN_PORT, capacity);
    player.crossing_from_plusargs();
    for (int v = 0; v < num_voq; v++) player.block_reserved[v] = $urandom_range(reserve_max, 0);
    env.note($sformatf("capacity %0d, reservations up to %0d on %0d VOQs", capacity, reserve_max,
                       num_voq));
    env.fabric.xchg = player;
    player.start(env.fabric.cycle);
    program_block(pacing);
  endtask

  // Write the port, the capacity and the block's reservations, then start the exchange
  task program_block(bit pacing);
    write_fabsched("PORT_ID", OWN_PORT);
    write_fabsched("CAPACITY", capacity);
    for (int v = 0; v < num_voq; v++) write_reservation(v, player.block_reserved[v]);
    write_fabsched("XCHG_CTRL", pacing ? 3 : 1);
  endtask

  // One reservation of the block, noted in the model before it is written
  task write_reservation(int unsigned v, int unsigned rate);
    write_fabsched("RES_INDEX", v);
    player.block_write(v, rate);
    write_fabsched("RES_RATE", rate);
  endtask

  // Reports of the other ports as inputs, undersubscribed or past the block's capacity
  function void new_reports(bit oversubscribe);
    int unsigned most;
    most = oversubscribe ? capacity / num_voq * 2 : capacity / num_voq / 2;
    for (int v = 0; v < num_voq; v++) begin
      if (v / XCHG_CLASSES == OWN_PORT) continue;
      player.reserve(v, $urandom_range(most, 0));
      player.report_backlog[v] = ($urandom_range(3, 0) == 0) ? 0 : $urandom_range(200000, 0);
    end
  endfunction

  // Applied rates toward every other port, against the rules and the outputs' bounds
  task check_applied();
    for (int v = 0; v < num_voq; v++) begin
      logic [31:0] value;
      longint unsigned from;
      int unsigned limit;
      int unsigned bound;
      if (v / XCHG_CLASSES == OWN_PORT) continue;
      from = env.fabric.cycle;
      env.read(APPLIED_BASE + 4 * v, value);
      applied_reads++;
      if (value[15:0] != 0) applied_nonzero++;
      if (value[15:0] > applied_max) applied_max = value[15:0];
      from = (from > APPLY_LATENCY) ? from - APPLY_LATENCY : 0;
      limit = player.ceiling(v, from);
      bound = player.output_bound(v, from);
      env.checks++;
      if (value[15:0] > limit) begin
        env.fail($sformatf("APPLIED[%0d] reads %0d, the rules allow at most %0d", v, value[15:0],
                           limit));
      end
      if (value[15:0] > bound) begin
        env.fail($sformatf("APPLIED[%0d] reads %0d, port %0d still counts it at most %0d", v,
                           value[15:0], v / XCHG_CLASSES, bound));
      end
    end
  endtask

  // ALLOCATED of every VOQ, in chunks that each fit in one period of the block. The reads are
  // whole when every chunk fits, and held gives for each VOQ the set that the cells of its
  // chunk's period carry, where the model has seen them.
  task read_allocated(output int unsigned rates[int unsigned], output int unsigned period,
                      output bit whole, output int unsigned held[int unsigned]);
    whole = 1'b1;
    for (int first = 0; first < num_voq; first += ALLOCATED_CHUNK) begin
      logic [31:0] opening;
      logic [31:0] closing;
      logic [31:0] start;
      longint unsigned limit;

      // Start right after a boundary
      read_fabsched("PERIOD", start);
      do read_fabsched("PERIOD", opening); while (opening[7:0] == start[7:0]);
      for (int v = first; v < first + ALLOCATED_CHUNK && v < num_voq; v++) begin
        logic [31:0] value;
        env.read(ALLOCATED_BASE + 4 * v, value);
        rates[v] = value[15:0];
      end
      read_fabsched("PERIOD", closing);
      if (opening[7:0] != closing[7:0]) whole = 1'b0;
      period = opening[7:0];

      // Wait for the first cell of the period, which names the held set
      limit = env.fabric.cycle + XCHG_PERIOD;
      while (!(player.block_period_known && player.block_period == period) &&
             env.fabric.cycle < limit) begin
        wait_cycles(8);
      end
      if (player.block_period_known && player.block_period == period) begin
        for (int v = first; v < first + ALLOCATED_CHUNK && v < num_voq; v++) begin
          held[v] = player.period_set[period];
        end
      end
    end
  endtask

  // Held set of the block as an output, against its capacity where one set was read, and
  // against the model's set of the number that the period's control cells carry
  task check_allocated();
    int unsigned rates[int unsigned];
    int unsigned held[int unsigned];
    int unsigned sum;
    int unsigned period;
    bit whole;
    bit one_set;
    bit matched;
    read_allocated(rates, period, whole, held);
    if (!whole) return;
    one_set = held.num() == num_voq;
    if (one_set) foreach (held[v]) if (held[v] != held[0]) one_set = 1'b0;
    if (num_voq <= ALLOCATED_CHUNK || one_set) begin
      allocated_reads++;
      sum = 0;
      foreach (rates[v]) sum += rates[v];
      env.checks++;
      if (sum > capacity) begin
        env.fail($sformatf("ALLOCATED in period %0d sums to %0d past capacity %0d", period, sum,
                           capacity));
      end
      if (sum > player.worst_sum) player.worst_sum = sum;
    end
    matched = 1'b0;
    foreach (rates[v]) begin
      real deviation;
      if (!held.exists(v) || !player.expected_valid.exists(held[v])) continue;
      deviation = real'(rates[v]) - player.expected_real[held[v]][v];
      if (deviation < 0.0) deviation = -deviation;
      if (!matched) env.checks++;
      matched = 1'b1;
      if (player.tolerance >= 0.0 ? deviation > player.tolerance :
          rates[v] != player.expected[held[v]][v]) begin
        env.fail($sformatf("ALLOCATED[%0d] in period %0d reads %0d, the model gives %0d in set %0d, which the period's cells carry",
                           v, period, rates[v], player.expected[held[v]][v], held[v]));
        return;
      end
    end
    if (matched) player.sums_checked++;
  endtask

  function void take_player_errors();
    while (player.errors.size() > 0) env.fail(player.errors.pop_front());
  endfunction

  // Stop the exchange and let the queues drain unpaced
  task stop();
    write_fabsched("XCHG_CTRL", 0);
    player.running = 1'b0;
    env.drain();
    player.finish();
    take_player_errors();
    env.note($sformatf("%0d cells with valid rates checked for their report numbers, %0d released sets summed from the cells, largest %0d of %0d",
                       player.reports_checked, player.released_sums_checked,
                       player.worst_released_sum, capacity));
    env.checks += player.reports_checked + player.released_sums_checked;
    sb.final_check();
    env.checks += sb.seen.num();
  endtask

  // Exchange under traffic with cells lost and late both ways
  task rates();
    int unsigned count;
    int unsigned sizes[$] = '{64, 65, 129, 576, 1500};
    int unsigned steps;
    logic [31:0] value;
    prepare(48, LINE_GBPS);
    setup(200, 1'b1);
    player.loss_in_pct = 25;
    player.loss_out_pct = 25;
    player.delay_max = 200;
    new_reports(1'b0);
    count = 3000;
    env.note($sformatf("offering %0d packets each way at %.1f Gb/s, 25%% of control cells lost",
                       count, LINE_GBPS));
    env.ingress_traffic(count, sizes, LINE_GBPS, 0);
    env.egress_traffic(count, sizes);
    env.watchdog = env.cycle + 600000;

    // Check while reports change, and oversubscribe the block in the middle third
    steps = 60;
    for (int step = 0; step < steps; step++) begin
      if (step % 4 == 0) new_reports(step >= steps / 3 && step < 2 * steps / 3);
      check_applied();
      check_allocated();
      take_player_errors();
      if (step % 10 == 0) begin
        env.note($sformatf(
                 "step %0d: %0d cells in (%0d lost), %0d out (%0d lost), %0d sets and %0d windows matched",
                 step, player.cells_in, player.cells_dropped_in, player.cells_out,
                 player.cells_dropped_out, player.sets_checked, player.sums_checked));
      end
    end
    read_fabsched("RELEASES", value);
    env.note($sformatf("block released %0d sets, the other ports %0d", value, player.releases));
    env.checks += 4;
    if (player.cells_out == 0) env.fail("the block sent no control cell");
    if (player.sets_checked == 0) env.fail("no rate set from the block could be checked");
    if (player.sums_checked == 0) env.fail("no ALLOCATED window could be checked");
    if (player.echoes_checked == 0) env.fail("the block echoed no set");
    env.note($sformatf("%0d APPLIED reads, %0d of them nonzero, highest %0d",
                       applied_reads, applied_nonzero, applied_max));
    env.note($sformatf("%0d ALLOCATED reads, largest set sum %0d of %0d",
                       allocated_reads * num_voq, player.worst_sum, capacity));
    env.checks++;
    if (applied_nonzero == 0) env.fail("the block applied no rate");
    stop();
  endtask

  // VOQs paced at fixed released rates while both inputs run at line rate
  task pace();
    int unsigned count;
    int unsigned sizes[$] = '{129, 576, 1500};
    int unsigned rate;
    longint unsigned window_start;
    longint unsigned window_end;
    real expected_cells;
    real carried_cells;
    real total_expected;
    real total_carried;
    real worst;
    env.flow_count = 6;
    prepare(48, LINE_GBPS);

    // Six flows share the line, each near 2.6 bytes per cycle, and every VOQ is paced below that
    // at 1.2 bytes per cycle, so each VOQ that carries a flow backs up
    rate = 1200;
    setup(rate / 2, 1'b1);
    for (int v = 0; v < num_voq; v++) player.fixed_rate[v] = rate;
    player.fixed_rates = 1'b1;
    env.note($sformatf("every VOQ paced at %0d, %.4f cells per cycle", rate, real'(rate) / 65536.0));

    count = 6000;
    env.ingress_traffic(count, sizes, LINE_GBPS, 0);
    env.egress_traffic(count, sizes);
    env.watchdog = env.cycle + 1500000;

    // Measure once the first sets apply
    wait_cycles(8 * XCHG_PERIOD);
    check_applied();
    env.fabric.pace_bytes.delete();
    env.fabric.pace_from = env.fabric.cycle;
    window_start = env.fabric.cycle;
    wait_cycles(40000);
    window_end = env.fabric.cycle;
    check_applied();
    take_player_errors();

    total_expected = 0.0;
    total_carried = 0.0;
    worst = 0.0;
    foreach (env.fabric.pace_bytes[key]) begin
      carried_cells = real'(env.fabric.pace_bytes[key]) / 64.0;
      expected_cells = real'(rate) * real'(window_end - window_start) / 65536.0;
      total_expected += expected_cells;
      total_carried += carried_cells;
      if (carried_cells / expected_cells > worst) worst = carried_cells / expected_cells;
      env.checks++;
      if (carried_cells > expected_cells + PACE_BURST + 2.0 * (1500.0 + 16.0) / 64.0) begin
        env.fail($sformatf("VOQ %0d.%0d carried %.1f cells, paced at %.1f", key / 8, key % 8,
                           carried_cells, expected_cells));
      end
    end
    env.note($sformatf(
             "%0d VOQs carried %.1f cells against %.1f at their rates over %0d cycles, highest ratio %.3f",
             env.fabric.pace_bytes.num(), total_carried, total_expected, window_end - window_start,
             worst));
    env.note($sformatf("%0d APPLIED reads, %0d of them nonzero, highest %0d", applied_reads,
                       applied_nonzero, applied_max));
    env.checks += 3;
    if (applied_nonzero == 0) env.fail("the block applied no rate");
    if (env.fabric.pace_bytes.num() == 0) env.fail("no packet left on the fabric while paced");
    else if (total_carried < 0.9 * total_expected) begin
      env.fail($sformatf("VOQs carried %.1f cells, paced at %.1f", total_carried, total_expected));
    end
    stop();
  endtask

  task show_cells(string when);
    logic [31:0] value;
    read_fabsched("RELEASES", value);
    env.note($sformatf("%s: block released %0d sets, %0d cells in (%0d lost), %0d out (%0d lost)",
                       when, value, player.cells_in, player.cells_dropped_in, player.cells_out,
                       player.cells_dropped_out));
    for (int p = 0; p < env.cfg.num_fab_ports; p++) begin
      if (p != OWN_PORT) env.note({"  newest cell to ", reset_player.describe_sent(p)});
    end
  endtask

  // Reset of the block while one other port is silent and the others still apply its sets from
  // before it, with the block's first cell to one input lost after the reset. Port lost_port and
  // the silent port hold half the capacity each before the reset, and rising_port asks for nearly
  // all of it after, so that any old rate applied beside a new one passes the capacity.
  task output_reset();
    localparam int unsigned SETTLE_PERIODS = 16;
    localparam int unsigned RELEASE_PERIODS = 16;
    localparam int unsigned RELEASE_SLACK = 4;
    localparam int unsigned PACKETS = 300;
    int unsigned lost_port;
    int unsigned rising_port;
    int unsigned silent_port;
    int unsigned sizes[$] = '{64, 129, 576, 1500};
    longint unsigned reset_cycle;
    longint unsigned restart;
    longint unsigned limit;
    int unsigned sent;
    if (env.cfg.num_fab_ports < 4) begin
      env.fail($sformatf("the output reset case needs 4 fabric ports, the build has %0d",
                         env.cfg.num_fab_ports));
      return;
    end
    lost_port = (OWN_PORT + 1) % env.cfg.num_fab_ports;
    rising_port = (OWN_PORT + 2) % env.cfg.num_fab_ports;
    silent_port = (OWN_PORT + 3) % env.cfg.num_fab_ports;
    env.watchdog = env.cycle + 2000000;
    prepare(48, LINE_GBPS);
    input_rules = 1'b1;
    setup(0, 1'b1);

    // Let the block release sets that give the two ports half the capacity each
    reset_player.reserve(lost_port * XCHG_CLASSES, capacity / 2);
    reset_player.reserve(silent_port * XCHG_CLASSES, capacity / 2);
    wait_cycles(SETTLE_PERIODS * XCHG_PERIOD);
    take_player_errors();
    show_cells("before the reset");
    env.checks += 2;
    if (reset_player.applied_in[lost_port*XCHG_CLASSES] != capacity / 2 ||
        reset_player.applied_in[silent_port*XCHG_CLASSES] != capacity / 2) begin
      env.fail($sformatf("before the reset ports %0d and %0d apply %0d and %0d toward the block, expected %0d each",
                         lost_port, silent_port,
                         reset_player.applied_in[lost_port*XCHG_CLASSES],
                         reset_player.applied_in[silent_port*XCHG_CLASSES], capacity / 2));
    end
    env.note($sformatf("ports %0d and %0d apply %0d each of capacity %0d; port %0d falls silent",
                       lost_port, silent_port, capacity / 2, capacity, silent_port));

    // Silence one port, then reset the block with the others still holding its old sets
    reset_player.silent_port = silent_port;
    wait_cycles(2 * XCHG_PERIOD);
    reset_player.reserve(lost_port * XCHG_CLASSES, 0);
    reset_player.reserve(rising_port * XCHG_CLASSES, capacity - 1);
    sb.abandon();
    reset_cycle = env.fabric.cycle;
    env.reset();
    reset_player.block_reset();
    reset_player.drop_next[lost_port] = 1;
    env.wait_init();
    program_block(1'b1);
    restart = env.fabric.cycle;
    env.note($sformatf("block reset at cycle %0d, exchange running again %0d cycles (%0d periods) later",
                       reset_cycle, restart - reset_cycle, (restart - reset_cycle) / XCHG_PERIOD));

    // The block as an input applies nothing until it has valid sets again
    check_applied();
    env.configure();

    // The first release, within the periods that the rule gives after the restart
    limit = restart + (RELEASE_PERIODS + RELEASE_SLACK) * XCHG_PERIOD;
    while (!reset_player.release_seen && env.fabric.cycle < limit) wait_cycles(XCHG_PERIOD / 4);
    take_player_errors();
    show_cells("after the reset");
    env.checks++;
    if (!reset_player.release_seen || reset_player.first_release_cycle > limit) begin
      env.fail($sformatf("the block released no set in the %0d periods after the exchange restarted",
                         RELEASE_PERIODS + RELEASE_SLACK));
      stop();
      return;
    end
    env.note($sformatf("first cell %0d cycles after the restart, first release %0d cycles after it, %0d cells naming none before",
                       reset_player.first_cell_cycle - restart,
                       reset_player.first_release_cycle - reset_player.first_cell_cycle,
                       reset_player.zero_cells));
    env.note($sformatf("%0d first cells after the reset checked to name no released set",
                       reset_player.first_cells_checked));

    // With one port silent throughout, the first release waits for the 16th boundary
    env.checks++;
    if (reset_player.first_released_set != RELEASE_PERIODS) begin
      env.fail($sformatf("the first release after the reset names set %0d, with port %0d silent the rule releases set %0d",
                         reset_player.first_released_set, silent_port, RELEASE_PERIODS));
    end
    env.checks++;
    if (reset_player.first_cells_checked == 0) env.fail("the block sent no cell after the reset");

    // The rising port takes its new share, and traffic toward the block resumes from the live ports
    limit = env.fabric.cycle + 8 * XCHG_PERIOD;
    while (reset_player.applied_in[rising_port*XCHG_CLASSES] == 0 && env.fabric.cycle < limit) begin
      wait_cycles(XCHG_PERIOD / 4);
    end
    env.checks++;
    if (reset_player.applied_in[rising_port*XCHG_CLASSES] == 0) begin
      env.fail($sformatf("port %0d applies no rate toward the block 8 periods after the release",
                         rising_port));
    end
    check_applied();
    sent = 0;
    for (int i = 0; i < PACKETS; i++) begin
      mzp_packet pkt;
      mzp_ih_t ih;
      int unsigned size;
      size = sizes[i%sizes.size()];
      pkt = env.flow_packet($sformatf("reset%0d.%0d", i % 8, size < 100), size >= 100, 0);
      env.size_packet(pkt, size);
      ih = '0;
      ih.src = SRC_LINE;
      ih.cmd = CMD_EGRESS;
      ih.in_port = PORT_W'((i % 2 == 0) ? rising_port : lost_port);
      ih.in_if = IF_W'(i % 256);
      ih.out_port = PORT_W'(model.port_id);
      ih.out_if = IF_W'((i % 8) % env.cfg.num_if);
      ih.cls = '0;
      ih.flow_hash = HASH_W'(i % 8);
      ih.timestamp = TS_W'($urandom);
      sb.add(model.predict_egress(pkt, ih.out_if, 1'b0, model.fabric_origin(ih.in_port, ih.cls)));
      env.fabric.send(ih.in_port, ih.cls, ih, pkt);
      sent++;
    end
    env.note($sformatf("%0d packets offered toward the block from ports %0d and %0d", sent,
                       rising_port, lost_port));
    wait_cycles(8 * XCHG_PERIOD);
    check_applied();
    take_player_errors();
    env.note($sformatf("%0d sums of applied rates checked, highest %0d of %0d", reset_player.applied_checks,
                       reset_player.applied_sum_max, capacity));
    env.checks += reset_player.applied_checks;
    stop();
  endtask

  // CAPACITY at reset, which the specification gives for the build's number of fabric ports
  task reset_capacity(output int unsigned value);
    logic [31:0] word;
    value = 32000 - 256 * (env.cfg.num_fab_ports - 1);
    read_fabsched("CAPACITY", word);
    env.checks++;
    if (word[15:0] != value) begin
      env.fail($sformatf("CAPACITY reads %0d at reset, the specification gives %0d at %0d ports",
                         word[15:0], value, env.cfg.num_fab_ports));
    end
  endtask

  // The block as the output of other ports whose backlogs drift by 3% a period (or are drawn
  // anew), with one VOQ that starts late, and, where slow, control cells from the block that take
  // 800 to 1,200 cycles to reach their inputs. Sets must keep being released, each must reach
  // its input within the specification's bounds for the crossing, and the rates that the inputs
  // apply must never sum past the capacity.
  task drift(bit drawn, bit lossy, bit slow);
    localparam int unsigned PERIODS = 160;
    localparam int unsigned LATE_PERIOD = 12;
    localparam int unsigned LATE_BACKLOG = 150000;
    int unsigned late_port;
    int unsigned crossing;
    int unsigned stale_bound;
    int unsigned late_bound;
    int unsigned release_gap;
    int unsigned released;
    int unsigned longest_gap;
    int unsigned late_rate;
    longint unsigned released_at;
    longint unsigned lost_at;
    longint unsigned late_allocated;
    longint unsigned block_periods;
    int unsigned last_period;
    bit stale_reported;
    bit gap_reported;
    bit any_release;
    logic [31:0] value;
    string text;
    prepare(48, LINE_GBPS);
    env.watchdog = env.cycle + (PERIODS + 40) * XCHG_PERIOD + 200000;

    // Other ports as inputs, with the block's own reservations zero
    if (slow) reset_capacity(capacity);
    else capacity = $urandom_range(32000, 20000);
    drift_player = new(env.cfg.num_fab_ports, OWN_PORT, capacity);
    player = drift_player;
    reset_player = drift_player;
    player.tolerance = real'(capacity) / 4096.0;
    drift_player.drawn = drawn;
    drift_player.late_period = LATE_PERIOD;
    drift_player.late_backlog = LATE_BACKLOG;
    late_port = (OWN_PORT + $urandom_range(env.cfg.num_fab_ports - 1, 1)) % env.cfg.num_fab_ports;
    drift_player.start_reports(late_port * XCHG_CLASSES);
    // Lose few cells, because each lost cell can hold a take until the next release
    if (lossy) begin
      int unsigned loss_pct;
      if (!$value$plusargs("loss_pct=%d", loss_pct)) loss_pct = 2;
      player.loss_in_pct = loss_pct;
      player.loss_out_pct = loss_pct;
    end
    if (slow) begin
      player.out_delay_min = 800;
      player.out_delay_max = 1200;
      player.delay_max = 8;
    end
    player.crossing_from_plusargs();

    // Bounds for a crossing of D periods each way: a held set is released within 2D + 3 periods
    // of its first send, so the next one follows within 2D + 4, and a backlog in a snapshot
    // reaches its input within 5D + 8 periods of the snapshot, one period before its set's first
    // send. A lost cell can hold a take until the next release.
    crossing = player.crossing_periods();
    if (crossing == 0) crossing = 1;
    release_gap = 2 * crossing + 4;
    late_bound = 5 * crossing + 8;
    stale_bound = late_bound - 1;
    drift_player.stale_bound = stale_bound;
    drift_player.loss_periods = release_gap;
    env.note($sformatf({"capacity %0d, reservations below %0d, backlogs from %0d to %0d %s; ",
                        "port %0d class 0 reports %0d bytes from period %0d; %0d%% of cells lost ",
                        "each way"}, capacity,
                       capacity / (16 * env.cfg.num_fab_ports),
                       drift_player.backlog_low, drift_player.backlog_high,
                       drawn ? "drawn anew every period" : "drifting by 0.97 to 1.03 a period",
                       late_port, LATE_BACKLOG, LATE_PERIOD, player.loss_in_pct));
    env.note($sformatf({"cells from the block cross in %0d to %0d cycles, cells to it in %0d to %0d; ",
                        "D = %0d periods: releases within %0d periods of each other, a backlog at ",
                        "its input within %0d periods"}, player.out_delay_min,
                       player.out_delay_max, player.delay_min, player.delay_max, crossing,
                       release_gap, late_bound));
    env.fabric.xchg = player;
    player.start(env.fabric.cycle);
    program_block(1'b0);

    // Periods of the exchange, with the newest release that PERIOD names and the late VOQ's rate
    // in the held set
    stale_reported = 1'b0;
    gap_reported = 1'b0;
    any_release = 1'b0;
    released = 0;
    released_at = 0;
    lost_at = 0;
    longest_gap = 0;
    late_allocated = 0;
    late_rate = 0;
    block_periods = 0;
    last_period = 0;
    for (int period = 1; period <= PERIODS; period++) begin
      wait_cycles(XCHG_PERIOD);
      take_player_errors();
      env.checks++;
      if (drift_player.stale_over > 0 && !stale_reported) begin
        stale_reported = 1'b1;
        env.fail($sformatf("a set waited more than %0d periods, and %0d more per lost cell, for its input: %s",
                           stale_bound, drift_player.loss_periods, drift_player.first_stale));
      end

      // Releases named by PERIOD, in the block's own periods
      read_fabsched("PERIOD", value);
      block_periods += (value[7:0] - last_period) & 8'hFF;
      last_period = value[7:0];
      if (value[16] && (!any_release || value[15:8] != released)) begin
        any_release = 1'b1;
        released = value[15:8];
        released_at = block_periods;
        lost_at = player.cells_dropped_in + player.cells_dropped_out;
      end else if (any_release) begin
        longint unsigned gap;
        longint unsigned allowed;
        gap = block_periods - released_at;
        allowed = release_gap + 1 +
            release_gap * (player.cells_dropped_in + player.cells_dropped_out - lost_at);
        if (gap > longest_gap) longest_gap = gap;
        env.checks++;
        if (gap > allowed && !gap_reported) begin
          gap_reported = 1'b1;
          env.fail($sformatf("PERIOD has named released set %0d for %0d periods, the last release at most %0d periods before",
                             released, gap, allowed));
        end
      end

      // The late VOQ's rate in the held set, against the model's set of the period's cells
      if (drift_player.late_boundary != 0 && late_allocated == 0) begin
        logic [31:0] closing;
        env.read(ALLOCATED_BASE + 4 * drift_player.late_voq, value);
        read_fabsched("PERIOD", closing);
        if (value[15:0] > 0) begin
          int unsigned held;
          late_allocated = env.fabric.cycle;
          late_rate = value[15:0];
          held = player.period_set[player.block_period];
          if (closing[7:0] == last_period && player.block_period == last_period &&
              player.expected_valid.exists(held)) begin
            real deviation;
            deviation = real'(late_rate) - player.expected_real[held][drift_player.late_voq];
            env.checks++;
            if (deviation > player.tolerance || -deviation > player.tolerance) begin
              env.fail($sformatf("ALLOCATED[%0d] reads %0d, the model gives %.2f in held set %0d",
                                 drift_player.late_voq, late_rate,
                                 player.expected_real[held][drift_player.late_voq], held));
            end
          end
        end
      end
      if (period % 20 == 0) begin
        env.note($sformatf({"period %0d: %0d cells in (%0d lost), %0d out (%0d lost), %0d sets ",
                            "checked, %0d taken, oldest wait %0d periods, applied sum at most %0d, ",
                            "PERIOD names set %0d"},
                           period, player.cells_in, player.cells_dropped_in, player.cells_out,
                           player.cells_dropped_out, player.sets_checked, drift_player.takes,
                           drift_player.stale_max, drift_player.applied_sum_max, released));
      end
    end

    // Releases and delays
    read_fabsched("RELEASES", value);
    text = "";
    foreach (drift_player.released_seen[i]) begin
      if (i < 6 || i + 3 >= drift_player.released_seen.size()) begin
        text = {text, $sformatf(" %0d", drift_player.released_seen[i])};
      end else if (i == 6) text = {text, " ..."};
    end
    env.note($sformatf("block released %0d sets, %0d seen in its cells:%s; longest wait for the next %0d periods",
                       value, drift_player.released_seen.size(), text, longest_gap));
    text = "";
    foreach (drift_player.delay_count[delay]) begin
      text = {text, $sformatf(" %0d:%0d", delay, drift_player.delay_count[delay])};
    end
    env.note($sformatf("periods from a set to the set its input took (periods:count):%s",
                       text == "" ? " none taken" : text));
    env.note($sformatf("longest wait %0d periods, %0d takes past %0d periods, %0d takes and port-boundaries past that and %0d per lost cell",
                       drift_player.stale_max, drift_player.past_target, stale_bound,
                       drift_player.stale_over, drift_player.loss_periods));
    env.note($sformatf("applied rates toward the block average %.1f%% of capacity over %0d boundaries, at most %0d of %0d in %0d checks",
                       drift_player.applied_samples == 0 ? 0.0 :
                       100.0 * drift_player.applied_fraction_sum / real'(drift_player.applied_samples),
                       drift_player.applied_samples, drift_player.applied_sum_max, capacity,
                       drift_player.applied_checks));
    env.note($sformatf("%0d sets checked, rates within %.2f of double precision (allowed %.2f)",
                       player.sets_checked, player.worst_deviation, player.tolerance));
    env.checks += drift_player.applied_checks;
    env.checks++;
    if (!any_release) env.fail("PERIOD named no released set");

    // The late VOQ's rate in the held set and at its input, from the boundary whose snapshot first
    // held its backlog
    env.checks += 5;
    if (drift_player.late_boundary == 0) begin
      env.fail($sformatf("no snapshot of the block held the backlog of port %0d class 0", late_port));
    end else if (drift_player.late_first_rate == 0) begin
      env.fail($sformatf("the allocation gave port %0d class 0 no rate after its backlog arrived",
                         late_port));
    end else if (late_allocated == 0) begin
      env.fail($sformatf("ALLOCATED[%0d] read zero to the end, although the allocation gives it a rate from cycle %0d",
                         drift_player.late_voq, drift_player.late_first_rate));
    end else if (drift_player.late_applied == 0) begin
      env.fail($sformatf("port %0d class 0 applies no rate, although the allocation gives it one from cycle %0d",
                         late_port, drift_player.late_first_rate));
    end else begin
      env.note($sformatf({"port %0d class 0: backlog in the snapshot of cycle %0d, a rate in a set ",
                          "sent from cycle %0d, ALLOCATED %0d from cycle %0d, applied from cycle %0d ",
                          "(%0d periods after the snapshot)"},
                         late_port, drift_player.late_boundary, drift_player.late_first_rate,
                         late_rate, late_allocated, drift_player.late_applied,
                         (drift_player.late_applied - drift_player.late_boundary) / XCHG_PERIOD));
      if (late_allocated > drift_player.late_boundary + late_bound * XCHG_PERIOD) begin
        env.fail($sformatf("ALLOCATED gave port %0d class 0 its rate %0d periods after the snapshot that held its backlog",
                           late_port, (late_allocated - drift_player.late_boundary) / XCHG_PERIOD));
      end
      if (drift_player.late_applied > drift_player.late_boundary + late_bound * XCHG_PERIOD) begin
        env.fail($sformatf("port %0d class 0 applied its rate %0d periods after the snapshot that held its backlog",
                           late_port, (drift_player.late_applied - drift_player.late_boundary) /
                           XCHG_PERIOD));
      end
    end
    if (player.sets_checked == 0) env.fail("no rate set from the block could be checked");
    if (drift_player.takes == 0) env.fail("no input took a released set");
    if (player.cells_out == 0) env.fail("the block sent no control cell");
    stop();
  endtask

  // Other ports as inputs of the block, with the block's own reservations zero
  task start_inputs();
    reset_player = new(env.cfg.num_fab_ports, OWN_PORT, capacity);
    player = reset_player;
    player.crossing_from_plusargs();
    env.fabric.xchg = player;
  endtask

  // Rates that the block and the other inputs of a port apply toward it, where the others are
  // taken to apply at once what the port's newest release leaves them
  task check_toward(int unsigned port);
    int unsigned applied;
    int unsigned released;
    int unsigned others;
    applied = 0;
    released = 0;
    for (int k = 0; k < XCHG_CLASSES; k++) begin
      logic [31:0] value;
      env.read(APPLIED_BASE + 4 * (port * XCHG_CLASSES + k), value);
      applied += value[15:0];
      released += player.released_rate[port][k];
    end
    others = released < capacity ? capacity - released : 0;
    env.checks++;
    if (applied + others > capacity) begin
      env.fail($sformatf("rates applied toward port %0d sum to %0d: %0d from the block, whose released rates there are %0d, and %0d from the others, past capacity %0d",
                         port, applied + others, applied, released, others, capacity));
    end
  endtask

  // Checks of every period until the other ports' period count, or the block's, reaches a value
  task watch(longint unsigned limit, bit block_periods, int toward);
    longint unsigned noted;
    noted = player.period_count;
    while ((block_periods ? (player.block_period_known ? player.block_now() : 0) :
            player.period_count) < limit) begin
      check_allocated();
      check_applied();
      if (toward >= 0) check_toward(toward);
      take_player_errors();
      if (player.period_count / 16 != noted / 16) begin
        noted = player.period_count;
        env.note($sformatf({"period %0d: %0d cells in (%0d lost), %0d out (%0d lost), applied ",
                            "sum at most %0d of %0d, largest ALLOCATED sum %0d"},
                           player.period_count, player.cells_in, player.cells_dropped_in,
                           player.cells_out, player.cells_dropped_out,
                           reset_player.applied_sum_max, capacity, player.worst_sum));
      end
    end
  endtask

  // Held set at the end of a test against the model's set, read again until the reads fit in
  // one period
  task check_final_set(int unsigned want[int unsigned], string what);
    int unsigned rates[int unsigned];
    int unsigned period;
    int unsigned held[int unsigned];
    bit whole;
    int unsigned tries;
    tries = 0;
    do begin
      read_allocated(rates, period, whole, held);
      tries++;
    end while (!whole && tries < 8);
    env.checks++;
    if (!whole) begin
      env.fail($sformatf("ALLOCATED could not be read within its periods in %0d tries", tries));
      return;
    end
    foreach (want[v]) begin
      if (rates[v] != want[v]) begin
        env.fail($sformatf("ALLOCATED[%0d] reads %0d in period %0d, the set that %s gives %0d",
                           v, rates[v], period, what, want[v]));
        return;
      end
    end
    env.note($sformatf("ALLOCATED in period %0d is the set that %s", period, what));
  endtask

  // Allocation that counts some VOQs at fixed bases and gives the rest of the capacity to the
  // others by the formulas of the specification
  function void counted_set(int unsigned reserved[int unsigned], int unsigned backlog[int unsigned],
                            int unsigned bases[int unsigned], ref int unsigned rates[int unsigned]);
    int unsigned taken;
    int unsigned rest[int unsigned];
    int unsigned rest_backlog[int unsigned];
    taken = 0;
    foreach (bases[v]) taken += bases[v];
    for (int v = 0; v < num_voq; v++) begin
      rest[v] = bases.exists(v) ? 0 : reserved[v];
      rest_backlog[v] = bases.exists(v) ? 0 : backlog[v];
    end
    mzp_xchg_player::allocate(capacity - taken, rest, rest_backlog, num_voq, rates);
    foreach (bases[v]) rates[v] = bases[v];
  endfunction

  // Reservations and backlogs of the other ports' reports, with the block's own at zero
  function void reports(ref int unsigned reserved[int unsigned], ref int unsigned backlog[int unsigned]);
    for (int v = 0; v < num_voq; v++) begin
      reserved[v] = (v / XCHG_CLASSES == OWN_PORT) ? 0 : player.report_reserved[v];
      backlog[v] = (v / XCHG_CLASSES == OWN_PORT) ? 0 : player.report_backlog[v];
    end
  endfunction

  // Two ports reserve 0.9 and 0.6 of the capacity in class 0 and every other port reports a
  // backlog. In period 14 the two swap their reservations, and from period 15 they send nothing
  // while the others keep reporting. The block holds the swapped set, which they never echo,
  // counts both at the bases of the last set released to them, and releases that set.
  task swap();
    localparam int unsigned SWAP_PERIOD = 14;
    localparam int unsigned PERIODS = 72;
    int unsigned port_a;
    int unsigned port_b;
    int unsigned high;
    int unsigned low;
    int unsigned reserved[int unsigned];
    int unsigned backlog[int unsigned];
    int unsigned settled[int unsigned];
    int unsigned bases[int unsigned];
    int unsigned counted[int unsigned];
    prepare(48, LINE_GBPS);
    env.watchdog = env.cycle + (PERIODS + 40) * XCHG_PERIOD + 200000;
    reset_capacity(capacity);
    start_inputs();
    port_a = (OWN_PORT + 1) % env.cfg.num_fab_ports;
    port_b = (OWN_PORT + 2) % env.cfg.num_fab_ports;
    high = capacity * 9 / 10;
    low = capacity * 6 / 10;
    for (int v = 0; v < num_voq; v++) begin
      if (v / XCHG_CLASSES != OWN_PORT && v % XCHG_CLASSES == 0) begin
        player.report_backlog[v] = $urandom_range(100000, 20000);
      end
    end
    player.reserve(port_a * XCHG_CLASSES, high);
    player.reserve(port_b * XCHG_CLASSES, low);

    // Sets before the swap, and the set that counts both ports at their bases in those
    reports(reserved, backlog);
    mzp_xchg_player::allocate(capacity, reserved, backlog, num_voq, settled);
    for (int k = 0; k < XCHG_CLASSES; k++) begin
      int unsigned a;
      int unsigned b;
      a = port_a * XCHG_CLASSES + k;
      b = port_b * XCHG_CLASSES + k;
      bases[a] = settled[a] < reserved[a] ? settled[a] : reserved[a];
      bases[b] = settled[b] < reserved[b] ? settled[b] : reserved[b];
    end
    counted_set(reserved, backlog, bases, counted);
    env.note($sformatf({"capacity %0d: port %0d reserves %0d and port %0d %0d in class 0, the sets ",
                        "give them %0d and %0d; they swap in period %0d and fall silent after it"},
                       capacity, port_a, high, port_b, low, settled[port_a*XCHG_CLASSES],
                       settled[port_b*XCHG_CLASSES], SWAP_PERIOD));
    player.reserve_at(SWAP_PERIOD, port_a * XCHG_CLASSES, low);
    player.reserve_at(SWAP_PERIOD, port_b * XCHG_CLASSES, high);
    player.mute_at(SWAP_PERIOD + 1, port_a);
    player.mute_at(SWAP_PERIOD + 1, port_b);
    player.start(env.fabric.cycle);
    program_block(1'b0);
    watch(PERIODS, 1'b0, -1);

    // Both silent ports counted at the bases of the sets released before the swap
    check_final_set(counted, $sformatf("counts ports %0d and %0d at bases %0d and %0d", port_a,
                                       port_b, bases[port_a*XCHG_CLASSES],
                                       bases[port_b*XCHG_CLASSES]));
    env.note($sformatf("ports %0d and %0d apply %0d and %0d; applied sums at most %0d of %0d in %0d checks",
                       port_a, port_b, reset_player.applied_in[port_a*XCHG_CLASSES],
                       reset_player.applied_in[port_b*XCHG_CLASSES], reset_player.applied_sum_max,
                       capacity, reset_player.applied_checks));
    env.note($sformatf("%0d ALLOCATED windows read, largest sum %0d; %0d matched the model's set",
                       allocated_reads, player.worst_sum, player.sums_checked));
    env.checks += reset_player.applied_checks + 2;
    if (player.sums_checked == 0) env.fail("no ALLOCATED window could be checked against the model");
    if (player.released_sums_checked == 0) env.fail("no released set could be summed from the cells");
    stop();
  endtask

  // Port A reserves 0.2 of the capacity in class 0 and port B nothing, both with backlogs. In
  // period 14 A raises its reservation to 0.5, and every later report of A is lost while A still
  // receives the block's cells. A's base stays at the reservation that the block acknowledged,
  // and the block counts A at the base of its last report. The block then plays A toward a third
  // port X, which gives it 0.6 of its capacity: after the block's 124th boundary, from which it
  // takes acknowledgments, it raises its reservation toward X from 0.2 to 0.5, and its cells to X
  // are lost from then on, so X counts it at the base of its last report.
  task lost_raise();
    localparam int unsigned RAISE_PERIOD = 14;
    localparam int unsigned BLOCK_RAISE_PERIOD = 134;
    localparam int unsigned END_PERIOD = BLOCK_RAISE_PERIOD + 48;
    int unsigned port_a;
    int unsigned port_b;
    int unsigned port_x;
    int unsigned low;
    int unsigned high;
    int unsigned share;
    int unsigned reserved[int unsigned];
    int unsigned backlog[int unsigned];
    int unsigned settled[int unsigned];
    int unsigned bases[int unsigned];
    int unsigned counted[int unsigned];
    logic [31:0] value;
    if (env.cfg.num_fab_ports < 4) begin
      env.fail($sformatf("the lost raise case needs 4 fabric ports, the build has %0d",
                         env.cfg.num_fab_ports));
      return;
    end
    prepare(48, LINE_GBPS);
    env.watchdog = env.cycle + (END_PERIOD + 40) * XCHG_PERIOD + 200000;
    reset_capacity(capacity);
    start_inputs();
    port_a = (OWN_PORT + 1) % env.cfg.num_fab_ports;
    port_b = (OWN_PORT + 2) % env.cfg.num_fab_ports;
    port_x = (OWN_PORT + 3) % env.cfg.num_fab_ports;
    low = capacity / 5;
    high = capacity / 2;
    share = capacity * 3 / 5;
    player.reserve(port_a * XCHG_CLASSES, low);
    player.report_backlog[port_a*XCHG_CLASSES] = 100000;
    player.report_backlog[port_b*XCHG_CLASSES] = 100000;
    player.fixed_rates = 1'b1;
    for (int v = 0; v < num_voq; v++) player.fixed_rate[v] = 0;
    player.fixed_rate[port_x*XCHG_CLASSES] = share;
    player.block_reserved[port_x*XCHG_CLASSES] = low;

    // Sets before A falls silent, and the set that counts A at its base in those
    reports(reserved, backlog);
    mzp_xchg_player::allocate(capacity, reserved, backlog, num_voq, settled);
    for (int k = 0; k < XCHG_CLASSES; k++) begin
      int unsigned a;
      a = port_a * XCHG_CLASSES + k;
      bases[a] = settled[a] < reserved[a] ? settled[a] : reserved[a];
    end
    counted_set(reserved, backlog, bases, counted);
    env.note($sformatf({"capacity %0d: port %0d reserves %0d in class 0, the sets give it %0d and ",
                        "port %0d %0d; it raises to %0d in period %0d and its reports are lost ",
                        "from then on"}, capacity, port_a, low, settled[port_a*XCHG_CLASSES],
                       port_b, settled[port_b*XCHG_CLASSES], high, RAISE_PERIOD));
    env.note($sformatf("the block reserves %0d toward port %0d, which gives it %0d",
                       low, port_x, share));
    player.reserve_at(RAISE_PERIOD, port_a * XCHG_CLASSES, high);
    player.mute_at(RAISE_PERIOD, port_a);
    player.start(env.fabric.cycle);
    program_block(1'b0);

    // The block's raise, in the middle of one of its periods so that the model knows its period
    watch(BLOCK_RAISE_PERIOD, 1'b1, port_x);
    while (player.offset() < 64 || player.offset() > 160) wait_cycles(8);
    reset_player.mute_out[port_x] = 1'b1;
    write_reservation(port_x * XCHG_CLASSES, high);
    env.note($sformatf("block period %0d: the block reserves %0d toward port %0d, and its cells there are lost from now on",
                       player.block_now(), high, port_x));
    watch(END_PERIOD, 1'b1, port_x);

    // A counted at the base of the sets released before its raise, and the block counted at its
    // base by port X
    check_final_set(counted, $sformatf("counts port %0d at base %0d", port_a,
                                       bases[port_a*XCHG_CLASSES]));
    env.read(APPLIED_BASE + 4 * port_x * XCHG_CLASSES, value);
    env.note($sformatf({"port %0d applies %0d and port %0d %0d, applied sums at most %0d of %0d ",
                        "in %0d checks, %0d acknowledgments taken by the inputs"},
                       port_a, reset_player.applied_in[port_a*XCHG_CLASSES], port_b,
                       reset_player.applied_in[port_b*XCHG_CLASSES], reset_player.applied_sum_max,
                       capacity, reset_player.applied_checks, reset_player.acks));
    env.note($sformatf({"the block applies %0d toward port %0d, which counts it at %0d and has ",
                        "released %0d sets counting it at base; %0d acknowledgments for the block"},
                       value[15:0], port_x, player.highest_base[port_x][0], player.counted_sets,
                       player.block_acks));
    env.checks += reset_player.applied_checks + 4;
    if (value[15:0] != (share < low ? share : low)) begin
      env.fail($sformatf("the block applies %0d toward port %0d in fallback, its base from the acknowledged reservation is %0d",
                         value[15:0], port_x, share < low ? share : low));
    end
    if (player.counted_sets == 0) env.fail($sformatf("port %0d never counted the block at base", port_x));
    if (player.block_acks == 0) env.fail("no cell to the block acknowledged its reservations");
    if (player.sums_checked == 0) env.fail("no ALLOCATED window could be checked against the model");
    stop();
  endtask
endclass
