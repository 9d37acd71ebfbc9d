// Rate exchange and pacing tests of the top level

class mzp_top_xchg extends mzp_top_case;
  localparam real LINE_GBPS = 10.0;
  localparam int unsigned FABSCHED_BASE = 32'hA000;
  localparam int unsigned APPLIED_BASE = FABSCHED_BASE + 32'h800;
  localparam int unsigned ALLOCATED_BASE = FABSCHED_BASE + 32'hC00;
  // A held set is replaced after four periods, or five where its number is taken
  localparam int unsigned HELD_PERIODS_MAX = 6;
  localparam int unsigned PACE_BURST = 4;
  localparam int unsigned APPLY_LATENCY = 48;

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
      "drift": drift(1'b0, 1'b0);
      "drawn": drift(1'b1, 1'b0);
      "drift_loss": drift(1'b0, 1'b1);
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
    for (int v = 0; v < num_voq; v++) begin
      write_fabsched("RES_INDEX", v);
      write_fabsched("RES_RATE", player.block_reserved[v]);
    end
    write_fabsched("XCHG_CTRL", pacing ? 3 : 1);
  endtask

  // Reports of the other ports as inputs, undersubscribed or past the block's capacity
  function void new_reports(bit oversubscribe);
    int unsigned most;
    most = oversubscribe ? capacity / num_voq * 2 : capacity / num_voq / 2;
    for (int v = 0; v < num_voq; v++) begin
      if (v / XCHG_CLASSES == OWN_PORT) continue;
      player.report_reserved[v] = $urandom_range(most, 0);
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

  // Newest set of the block as an output, read within one period
  task check_allocated();
    logic [31:0] opening;
    logic [31:0] closing;
    int unsigned rates[int unsigned];
    int unsigned sum;
    int unsigned set;
    logic [31:0] start;

    // Start right after a boundary, so that the whole window fits in one period
    read_fabsched("PERIOD", start);
    do read_fabsched("PERIOD", opening); while (opening[7:0] == start[7:0]);
    for (int v = 0; v < num_voq; v++) begin
      logic [31:0] value;
      env.read(ALLOCATED_BASE + 4 * v, value);
      rates[v] = value[15:0];
    end
    read_fabsched("PERIOD", closing);
    if (opening[7:0] != closing[7:0]) return;
    allocated_reads++;
    set = opening[7:0];
    sum = 0;
    foreach (rates[v]) sum += rates[v];
    env.checks++;
    if (sum > capacity) begin
      env.fail($sformatf("ALLOCATED of set %0d sums to %0d past capacity %0d", set, sum, capacity));
    end
    if (sum > player.worst_sum) player.worst_sum = sum;
    // Match the held set, which was first sent in this period or in one of the last six
    if (!player.expected_valid.exists(set)) return;
    env.checks++;
    for (int age = 0; age <= HELD_PERIODS_MAX; age++) begin
      int unsigned label = (set + 256 - age) % 256;
      bit same = 1'b1;
      if (!player.expected_valid.exists(label)) continue;
      foreach (rates[v]) if (rates[v] != player.expected[label][v]) same = 1'b0;
      if (same) begin
        player.sums_checked++;
        return;
      end
    end
    foreach (rates[v]) begin
      if (rates[v] != player.expected[set][v]) begin
        env.fail($sformatf({"ALLOCATED[%0d] in period %0d reads %0d, expected %0d, and no set ",
                            "of the last %0d periods matches the window"}, v, set, rates[v],
                           player.expected[set][v], HELD_PERIODS_MAX));
        break;
      end
    end
  endtask

  function void take_player_errors();
    while (player.errors.size() > 0) env.fail(player.errors.pop_front());
  endfunction

  // Stop the exchange and let the queues drain unpaced
  task stop();
    write_fabsched("XCHG_CTRL", 0);
    player.running = 1'b0;
    env.drain();
    take_player_errors();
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
    reset_player.report_reserved[lost_port*XCHG_CLASSES] = capacity / 2;
    reset_player.report_reserved[silent_port*XCHG_CLASSES] = capacity / 2;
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
    reset_player.report_reserved[lost_port*XCHG_CLASSES] = 0;
    reset_player.report_reserved[rising_port*XCHG_CLASSES] = capacity - 1;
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

  // The block as the output of other ports whose backlogs drift by 3% a period (or are drawn
  // anew), with one VOQ that starts late. Every set must reach its input within a few periods,
  // and the rates that the inputs apply must never sum past the capacity.
  task drift(bit drawn, bit lossy);
    localparam int unsigned PERIODS = 160;
    localparam int unsigned LATE_PERIOD = 12;
    localparam int unsigned LATE_BACKLOG = 150000;
    localparam int unsigned DELAY_BOUND = 8;
    int unsigned late_port;
    bit stale_reported;
    logic [31:0] value;
    string text;
    prepare(48, LINE_GBPS);
    env.watchdog = env.cycle + (PERIODS + 40) * XCHG_PERIOD + 200000;

    // Other ports as inputs, with the block's own reservations zero
    capacity = $urandom_range(32000, 20000);
    drift_player = new(env.cfg.num_fab_ports, OWN_PORT, capacity);
    player = drift_player;
    reset_player = drift_player;
    player.tolerance = real'(capacity) / 4096.0;
    drift_player.drawn = drawn;
    drift_player.stale_bound = DELAY_BOUND;
    drift_player.late_period = LATE_PERIOD;
    drift_player.late_backlog = LATE_BACKLOG;
    late_port = (OWN_PORT + $urandom_range(env.cfg.num_fab_ports - 1, 1)) % env.cfg.num_fab_ports;
    drift_player.start_reports(late_port * XCHG_CLASSES);
    // Lose few cells, because each lost cell adds five periods to the bound, and at 10% the
    // bound grows faster than the wait of a set that is never released
    if (lossy) begin
      int unsigned loss_pct;
      if (!$value$plusargs("loss_pct=%d", loss_pct)) loss_pct = 2;
      player.loss_in_pct = loss_pct;
      player.loss_out_pct = loss_pct;
    end
    env.note($sformatf({"capacity %0d, reservations below %0d, backlogs from %0d to %0d %s; ",
                        "port %0d class 0 reports %0d bytes from period %0d; %0d%% of cells lost ",
                        "each way"}, capacity,
                       capacity / (16 * env.cfg.num_fab_ports),
                       drift_player.backlog_low, drift_player.backlog_high,
                       drawn ? "drawn anew every period" : "drifting by 0.97 to 1.03 a period",
                       late_port, LATE_BACKLOG, LATE_PERIOD, player.loss_in_pct));
    env.fabric.xchg = player;
    player.start(env.fabric.cycle);
    program_block(1'b0);

    // Periods of the exchange
    stale_reported = 1'b0;
    for (int period = 1; period <= PERIODS; period++) begin
      wait_cycles(XCHG_PERIOD);
      take_player_errors();
      env.checks++;
      if (drift_player.stale_over > 0 && !stale_reported) begin
        stale_reported = 1'b1;
        env.fail($sformatf("a set waited more than %0d periods, and 5 more per lost cell, for its input: %s",
                           DELAY_BOUND, drift_player.first_stale));
      end
      if (period % 20 == 0) begin
        env.note($sformatf({"period %0d: %0d cells in (%0d lost), %0d out (%0d lost), %0d sets ",
                            "checked, %0d taken, oldest wait %0d periods, applied sum at most %0d"},
                           period, player.cells_in, player.cells_dropped_in, player.cells_out,
                           player.cells_dropped_out, player.sets_checked, drift_player.takes,
                           drift_player.stale_max, drift_player.applied_sum_max));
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
    env.note($sformatf("block released %0d sets, %0d seen in its cells:%s", value,
                       drift_player.released_seen.size(), text));
    text = "";
    foreach (drift_player.delay_count[delay]) begin
      text = {text, $sformatf(" %0d:%0d", delay, drift_player.delay_count[delay])};
    end
    env.note($sformatf("periods from a set to the set its input took (periods:count):%s",
                       text == "" ? " none taken" : text));
    env.note($sformatf("longest wait %0d periods, %0d takes past %0d periods, %0d takes and port-boundaries past that and 5 per lost cell",
                       drift_player.stale_max, drift_player.past_target, DELAY_BOUND,
                       drift_player.stale_over));
    env.note($sformatf("applied rates toward the block average %.1f%% of capacity over %0d boundaries, at most %0d of %0d in %0d checks",
                       drift_player.applied_samples == 0 ? 0.0 :
                       100.0 * drift_player.applied_fraction_sum / real'(drift_player.applied_samples),
                       drift_player.applied_samples, drift_player.applied_sum_max, capacity,
                       drift_player.applied_checks));
    env.note($sformatf("%0d sets checked, rates within %.2f of double precision (allowed %.2f)",
                       player.sets_checked, player.worst_deviation, player.tolerance));
    env.checks += drift_player.applied_checks;

    // The late VOQ's rate at its input
    env.checks += 4;
    if (drift_player.late_first_rate == 0) begin
      env.fail($sformatf("the allocation gave port %0d class 0 no rate after its backlog arrived",
                         late_port));
    end else if (drift_player.late_applied == 0) begin
      env.fail($sformatf("port %0d class 0 applies no rate, although the allocation gives it one from cycle %0d",
                         late_port, drift_player.late_first_rate));
    end else begin
      env.note($sformatf("port %0d class 0 has a rate in the allocation from cycle %0d and applied one %0d cycles later",
                         late_port, drift_player.late_first_rate,
                         drift_player.late_applied - drift_player.late_first_rate));
      if (drift_player.late_applied - drift_player.late_first_rate > DELAY_BOUND * XCHG_PERIOD) begin
        env.fail($sformatf("port %0d class 0 applied its rate %0d periods after the allocation first gave one",
                           late_port, (drift_player.late_applied - drift_player.late_first_rate) /
                           XCHG_PERIOD));
      end
    end
    if (player.sets_checked == 0) env.fail("no rate set from the block could be checked");
    if (drift_player.takes == 0) env.fail("no input took a released set");
    if (player.cells_out == 0) env.fail("the block sent no control cell");
    stop();
  endtask
endclass
