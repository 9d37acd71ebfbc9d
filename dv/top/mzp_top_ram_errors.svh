// SECDED errors of every on-chip RAM under traffic

// One RAM identifier of the error collector, with the word range that injections may address
typedef struct {
  int unsigned id;
  string name;
  int unsigned words;
  int unsigned most;
} ram_target_t;

class mzp_top_ram_errors extends mzp_top_class;
  localparam int unsigned SCRUB_FAST = 4;
  localparam int unsigned SMALL_RAM_WORDS = 16;
  localparam int unsigned CODEWORD_BITS_MIN = 10;
  localparam int unsigned INJECT_GAP = 40;
  localparam logic [31:0] STAT_STATUS_ERR = 32'h2;

  ram_target_t rams[$];
  bit flipped[int unsigned][int unsigned];
  int unsigned corr_injected[int unsigned];
  int unsigned uncorr_injected[int unsigned];
  bit uncorr_words[int unsigned][int unsigned];

  function new(mzp_top_env env);
    super.new(env);
    make_rams();
  endfunction

  task run(string name);
    if (!env.unicast_path_built() || !env.has(
            "linesched"
        ) || !env.has(
            "exact"
        ) || !env.has(
            "gfilter"
        ) || !env.has(
            "stats"
        )) begin
      env.fail("the classifiers, the statistics engine and the unicast path are not built");
      return;
    end
    env.watchdog = env.cycle + 3000000;
    case (name)
      "corr":   correctable();
      "uncorr": uncorrectable();
      "queue":  queue_errors();
      default:  env.fail($sformatf("unknown RAM error test %s", name));
    endcase
  endtask

  // Every RAM identifier that the specification lists, with a safe word range and the most reports
  // that one flipped word may give at rest. Depths that the specification gives from the build are
  // used whole, and the others are held to their first words. The processor path of reassembly has
  // one context, so only its word 0 is sure to exist. Identifiers shared by several memories report
  // once per memory. The shaper parameters are read by the refresh at rest, once per round of
  // 2 * num_if cycles, until scrub writes the corrected word back.
  function void add_ram(int unsigned id, string name, int unsigned words = SMALL_RAM_WORDS,
                        int unsigned most = 1);
    ram_target_t ram;
    ram.id = id;
    ram.name = name;
    ram.words = words;
    ram.most = most;
    rams.push_back(ram);
  endfunction

  // Most corrected reads of one flip at rest in a reassembly identifier, by the unit's rule: its
  // other memories once each, and the time-out scan's visits of a shadow word until scrub has
  // written it back
  function automatic int unsigned reasm_most(int unsigned index, mzp_cfg_t cfg);
    int unsigned round;
    int unsigned depth;
    int unsigned others;
    int unsigned stride;
    round = cfg.num_if + 8 * cfg.num_fab_ports + 1;
    case (index)
      1: begin
        depth  = cfg.num_if;
        others = 12;
      end
      3: begin
        depth  = 8 * cfg.num_fab_ports;
        others = 13;
      end
      6: return 13;
      default: return 1;
    endcase
    stride = (round - depth) / SCRUB_FAST;
    if (stride == 0) stride = 1;
    return others + (depth + stride - 1) / stride + 1 + 1;
  endfunction

  function void make_rams();
    mzp_cfg_t cfg;
    string reasm_names[8] = '{
        "line context state",
        "line slots and staging",
        "fabric context state",
        "fabric slots and staging",
        "fabric receive FIFO",
        "processor context state",
        "processor staging",
        "commit records"
    };
    string gfilter_names[6] = '{
        "filter source address",
        "filter destination address",
        "filter source port",
        "filter destination port",
        "filter protocol and input maps",
        "filter actions and mask"
    };
    string linesched_names[6] = '{
        "flow parameters",
        "flow state",
        "bucket heads",
        "interface calendars",
        "interface parameters",
        "shaper parameters"
    };
    string oseg_names[4] = '{"parked packets", "planned packets", "parked commands", "fabric jobs"};
    cfg = env.cfg;
    foreach (reasm_names[i]) begin
      add_ram(RAMID_REASM_BASE + i, {"reassembly ", reasm_names[i]},
              (i == 5 || i == 6) ? 1 : SMALL_RAM_WORDS, reasm_most(i, cfg));
    end
    add_ram(RAMID_BUFMGR_BASE + 0, "free-list cache 0", cfg.free_cache_depth);
    add_ram(RAMID_BUFMGR_BASE + 1, "free-list cache 1", cfg.free_cache_depth);
    add_ram(RAMID_BUFMGR_BASE + 2, "chunk links 0", cfg.num_chunks / 2);
    add_ram(RAMID_BUFMGR_BASE + 3, "chunk links 1", cfg.num_chunks / 2);
    add_ram(RAMID_BUFMGR_BASE + 4, "copy counts", cfg.num_chunks);
    add_ram(RAMID_MEMPORT_BASE + 0, "reorder buffer, even slots");
    add_ram(RAMID_MEMPORT_BASE + 1, "reorder buffer, odd slots");
    add_ram(RAMID_ROUTE_BASE + 0, "IPv4 route root");
    add_ram(RAMID_ROUTE_BASE + 1, "IPv6 route root");
    for (int b = 0; b < 6; b++) begin
      add_ram(RAMID_ROUTE_BASE + 2 + b, $sformatf("route node bank %0d", b), cfg.route_node_words);
    end
    add_ram(RAMID_ROUTE_BASE + 8, "route results");
    add_ram(RAMID_EXACT_BASE + 0, "flow buckets");
    for (int b = 0; b < 4; b++) add_ram(RAMID_EXACT_BASE + 1 + b, $sformatf("flow entries %0d", b));
    add_ram(RAMID_EXACT_BASE + 5, "flow counters");
    foreach (gfilter_names[i]) add_ram(RAMID_GFILTER_BASE + i, gfilter_names[i]);
    add_ram(RAMID_RESOLVE_BASE + 0, "resolution reorder records", 128);
    add_ram(RAMID_RESOLVE_BASE + 1, "resolution answers", 128, 3);
    add_ram(RAMID_RESOLVE_BASE + 2, "multicast groups", cfg.num_mc_groups);
    add_ram(RAMID_RESOLVE_BASE + 3, "multicast copy lists", 2 * cfg.num_mc_groups);
    add_ram(RAMID_QM_BASE + 0, "descriptors", cfg.num_desc);
    add_ram(RAMID_QM_BASE + 1, "queue links", cfg.num_desc);
    add_ram(RAMID_QM_BASE + 2, "descriptor free list");
    add_ram(RAMID_QM_BASE + 3, "enqueue-side queue state", SMALL_RAM_WORDS, 3);
    add_ram(RAMID_QM_BASE + 4, "dequeue-side queue state", SMALL_RAM_WORDS, 3);
    add_ram(RAMID_QM_BASE + 5, "interface counts", SMALL_RAM_WORDS, 3);
    foreach (linesched_names[i]) begin
      add_ram(RAMID_LINESCHED_BASE + i, {"line scheduler ", linesched_names[i]}, SMALL_RAM_WORDS,
              (i == 5) ? 1 + scrub_words() * SCRUB_FAST / (2 * cfg.num_if) : 1);
    end
    add_ram(RAMID_FABSCHED_BASE, "fabric scheduler holds");
    foreach (oseg_names[i]) add_ram(RAMID_OSEG_BASE + i, {"output segmentation ", oseg_names[i]});
    for (int b = 0; b < 4; b++) begin
      add_ram(RAMID_STATS_BASE + b, $sformatf("statistics bank %0d", b), 512);
    end
  endfunction

  function string ram_name(int unsigned id);
    foreach (rams[i]) if (rams[i].id == id) return rams[i].name;
    return $sformatf("RAM %0d", id);
  endfunction

  // A word of a RAM that no injection since the last scrub pass has touched, so that flips never
  // add up, or all ones when the range has none left
  function int unsigned fresh_word(ram_target_t ram, int unsigned limit = 0);
    int unsigned words;
    int unsigned addr;
    words = (limit != 0 && limit < ram.words) ? limit : ram.words;
    for (int tries = 0; tries < 1000; tries++) begin
      addr = $urandom_range(words - 1, 0);
      if (!flipped.exists(ram.id) || !flipped[ram.id].exists(addr)) begin
        flipped[ram.id][addr] = 1'b1;
        return addr;
      end
    end
    return '1;
  endfunction

  // Flip one or two codeword bits of one word. To find which RAM causes a failure, +ram_first and
  // +ram_last keep the command from going out for the other RAMs, with the same register writes.
  task flip(int unsigned ram, int unsigned addr, bit two);
    int unsigned bit0;
    int unsigned first;
    int unsigned last;
    bit go;
    if (!$value$plusargs("ram_first=%d", first)) first = 0;
    if (!$value$plusargs("ram_last=%d", last)) last = NUM_RAM_IDS - 1;
    go   = ram >= first && ram <= last;
    bit0 = $urandom_range(CODEWORD_BITS_MIN - 2, 0);
    env.write_reg("ctrl", "INJ_ADDR", addr);
    env.write_reg("ctrl", "INJ_BIT", ((bit0 + 1) << 16) | bit0);
    env.write_reg("ctrl", "INJ_CTRL", (32'(go) << 31) | (32'(two) << 8) | ram);
    if (two) begin
      uncorr_injected[ram] = (uncorr_injected.exists(ram) ? uncorr_injected[ram] : 0) + 1;
      if (go) uncorr_words[ram][addr] = 1'b1;
      env.note($sformatf("two-bit flip in %s (RAM %0d) word %0d", ram_name(ram), ram, addr));
    end else corr_injected[ram] = (corr_injected.exists(ram) ? corr_injected[ram] : 0) + 1;
  endtask

  // One flip in every RAM, spaced so that each command finishes before the next to that RAM
  // The specification leaves an interface's calendar undefined until the next reset after an
  // uncorrectable word in the line scheduler's flow state, bucket heads or calendars. Two-bit flips
  // skip these, because no outcome can be predicted for them.
  function bit undefined_after_uncorrectable(int unsigned id);
    return id >= RAMID_LINESCHED_BASE + 1 && id <= RAMID_LINESCHED_BASE + 3;
  endfunction

  task flip_every_ram(bit two, int unsigned limit = 0);
    int unsigned addr;
    foreach (rams[i]) begin
      if (two && undefined_after_uncorrectable(rams[i].id)) continue;
      addr = fresh_word(rams[i], limit);
      if (addr == '1) continue;
      flip(rams[i].id, addr, two);
      wait_cycles(INJECT_GAP);
    end
  endtask

  task read_ecc(int unsigned ram, output int unsigned corr, output int unsigned uncorr);
    logic [31:0] value;
    env.read(env.regs.find("ctrl", $sformatf("ECC_COUNT%0d", ram)), value);
    corr   = value[15:0];
    uncorr = value[31:16];
  endtask

  task clear_ecc();
    logic [31:0] value;
    env.write_reg("ctrl", "ECC_CLEAR", 32'h1 << 9);
    env.write_reg("ctrl", "ECC_FIRST", 32'h1 << 31);
    env.read(env.regs.find("ctrl", "ECC_FIRST"), value);
    env.expect_eq(value, 0, "ctrl.ECC_FIRST after its clear");
  endtask

  function int unsigned scrub_words();
    int unsigned deepest;
    deepest = env.cfg.num_desc;
    if (env.cfg.num_chunks > deepest) deepest = env.cfg.num_chunks;
    if (env.cfg.route_node_words > deepest) deepest = env.cfg.route_node_words;
    return deepest;
  endfunction

  // A full scrub pass of the deepest RAM of the build, and the time for its last report
  task scrub_pass(string what);
    int unsigned deepest;
    deepest = scrub_words();
    env.note($sformatf("%s: waiting for a scrub pass of %0d words", what, deepest));
    if (env.watchdog < env.cycle + deepest * SCRUB_FAST * 2 + 100000) begin
      env.watchdog = env.cycle + deepest * SCRUB_FAST * 2 + 100000;
    end
    wait_cycles(deepest * SCRUB_FAST + 2000);
  endtask

  // Uncorrectable counts of every RAM are zero, and the corrected counts are listed
  task expect_no_uncorrectable(string what);
    int unsigned corr;
    int unsigned uncorr;
    int unsigned total;
    int unsigned rams_seen;
    total = 0;
    rams_seen = 0;
    for (int ram = 0; ram < NUM_RAM_IDS; ram++) begin
      read_ecc(ram, corr, uncorr);
      env.checks++;
      if (uncorr != 0) begin
        env.fail($sformatf(
                 "%s: %s counts %0d uncorrectable errors after single-bit flips",
                 what,
                 ram_name(
                     ram
                 ),
                 uncorr
                 ));
      end
      total += corr;
      if (corr != 0) rams_seen++;
    end
    env.note($sformatf(
             "%s: %0d corrected reads in %0d RAMs, no uncorrectable error", what, total, rams_seen
             ));
  endtask

  // Correctable errors in every RAM: under traffic they change nothing that leaves the block, and at
  // rest scrub finds each flipped word once in every copy that shares the identifier
  task correctable();
    int unsigned sizes[$] = '{64, 65, 129, 300, 576, 1500};
    int unsigned corr;
    int unsigned uncorr;
    int unsigned found;
    int unsigned idle_if;
    int unsigned picked_flow;
    logic [31:0] value;
    mcast_pct = 10;
    setup(256, 8);
    env.write_reg("ctrl", "SCRUB_PERIOD", 2 * SCRUB_FAST);
    clear_ecc();

    // Flips in every RAM while traffic of every kind passes
    env.note($sformatf("phase 1: single-bit flips in %0d RAMs under traffic", rams.size()));
    traffic(1500, sizes);
    for (int round = 0; round < 4; round++) begin
      wait_cycles(1500);
      flip_every_ram(1'b0);
      env.note($sformatf("round %0d: one flip in each of %0d RAMs", round + 1, rams.size()));
      traffic(300, sizes);
    end
    finish_traffic("single-bit flips under traffic");
    check_class_counters();
    check_rest();
    env.write_reg("ctrl", "SCRUB_PERIOD", SCRUB_FAST);
    scrub_pass("after the traffic");
    expect_no_uncorrectable("under traffic");

    // One flip per RAM at rest, each found by scrub alone
    env.note("phase 2: one single-bit flip per RAM at rest");
    clear_ecc();
    flipped.delete();
    corr_injected.delete();
    flip_every_ram(1'b0, SMALL_RAM_WORDS);
    scrub_pass("at rest");
    found = 0;
    for (int ram = 0; ram < NUM_RAM_IDS; ram++) begin
      int unsigned want;
      int unsigned most;
      read_ecc(ram, corr, uncorr);
      want = 0;
      most = 0;
      foreach (rams[i]) begin
        if (rams[i].id == ram && corr_injected.exists(ram)) begin
          want = 1;
          most = rams[i].most;
        end
      end
      env.checks++;
      if (corr < want || corr > most || uncorr != 0) begin
        env.fail($sformatf(
                 {
                   "at rest: %s (RAM %0d) counts %0d corrected and %0d uncorrectable, ",
                   "expected %0d to %0d and 0"
                 },
                 ram_name(
                     ram
                 ),
                 ram,
                 corr,
                 uncorr,
                 want,
                 most
                 ));
      end else if (want != 0) begin
        found++;
      end
    end
    env.note($sformatf("at rest: the flipped words of %0d RAMs were found and counted", found));
    env.read(env.regs.find("ctrl", "ECC_FIRST"), value);
    env.checks++;
    if (!value[31] || value[30]) begin
      env.fail($sformatf("ECC_FIRST 0x%08x does not hold a corrected error", value));
    end
    expect_irq(IRQ_ECC_CORR, "ECC_CORR");

    // Traffic once more over the words that scrub corrected
    traffic(400, sizes);
    finish_traffic("after scrub");
    check_class_counters();
    check_rest();

    // Uncorrectable counter words: one that traffic restarts and one that the final check reads
    idle_if = 0;
    env.note("phase 3: uncorrectable statistics words");
    env.write_reg("ctrl", "SCRUB_PERIOD", 0);
    flip(RAMID_STATS_BASE + 2, model.port_id, 1'b1);
    env.stats.corrupt('h400 + model.port_id);
    picked_flow = 0;
    foreach (pool[i]) begin
      if (!pool[i].egress) begin
        picked_flow = i;
        break;
      end
    end
    idle_if = pool[picked_flow].in_if;
    flip(RAMID_STATS_BASE + 0, idle_if, 1'b1);
    env.stats.corrupt(idle_if);
    env.note($sformatf(
             "two-bit flips in the fabric receive pair of port %0d and the line receive pair of interface %0d",
             model.port_id,
             idle_if
             ));
    wait_cycles(100);
    for (int i = 0; i < 5; i++) void'(send_flow(pool[picked_flow], 129));
    traffic(200, sizes);
    finish_traffic("after the statistics errors");
    read_ecc(RAMID_STATS_BASE, corr, uncorr);
    env.checks++;
    if (uncorr == 0) env.fail("no uncorrectable read counted for statistics bank 0");
    else env.note($sformatf("statistics bank 0: %0d uncorrectable reads", uncorr));
    check_class_counters();
    check_rest();
  endtask

  // Uncorrectable errors in every RAM under traffic, then a reset that brings every leaked resource
  // back, and clean traffic after it
  task uncorrectable();
    logic [31:0] free0;
    logic [31:0] free1;
    logic [31:0] chained;
    logic [31:0] leaked;
    logic [31:0] free_desc;
    logic [31:0] queued_desc;
    logic [31:0] leaked_desc;
    logic [31:0] value;
    int unsigned interfaces[$];
    int unsigned corr;
    int unsigned uncorr;
    int unsigned lost;
    int unsigned counted;
    int unsigned reported;
    // Every unit's drops and errors are counted by the statistics engine alone
    int unsigned count_events[$] = '{
        mzp_stats_pkg::EVT_REASM_ECC,
        mzp_stats_pkg::EVT_RESOLVE_EXCEPTION,
        mzp_stats_pkg::EVT_RESOLVE_RECORD_ERR,
        mzp_stats_pkg::EVT_RESOLVE_GROUP_ERR,
        mzp_stats_pkg::EVT_RESOLVE_LIST_ERR,
        mzp_stats_pkg::EVT_QM_DESC_ERR,
        mzp_stats_pkg::EVT_QM_LEAK_DESC,
        mzp_stats_pkg::EVT_OSEG_PARK_LOST
    };
    longint unsigned event_packets;
    longint unsigned park_lost;
    prepare();
    all_interfaces(interfaces);
    env.write_reg("resolve", "EXCEPTION_ACTION", 0);
    model.exception_to_proc = 1'b0;
    env.write_reg("ctrl", "SCRUB_PERIOD", 2 * SCRUB_FAST);
    clear_ecc();
    sb.allow_loss  = 1'b1;
    sb.allow_bad   = 1'b1;
    sb.bad_data_ok = 1'b1;
    env.fabric.allow_restart = 1'b1;
    env.fabric.restarts = 0;

    // Queues held full while two-bit flips go into every RAM, then released
    env.note($sformatf(
             "two-bit flips in %0d RAMs under traffic, with the outputs held", rams.size() - 3));
    hold(1'b1);
    background(300, interfaces, 8);
    for (int i = 0; i < 40; i++) begin
      send_proc(proc_direct_ih(), egress_packet($urandom_range(600, 64)));
    end
    wait_cycles(6000);
    for (int round = 0; round < 2; round++) begin
      flip_every_ram(1'b1);
      env.note($sformatf(
               "round %0d: one two-bit flip in each of %0d RAMs", round + 1, rams.size() - 3));
    end
    hold(1'b0);
    background(200, interfaces, 8);
    env.drain(8000);
    lost = sb.lost + sb.outstanding();
    env.note($sformatf(
             "%0d packets lost or still held, %0d marked bad (%0d with another packet's stamp, %0d of no packet)",
             lost,
             sb.bad_packets,
             sb.bad_restamped,
             sb.bad_unknown
             ));
    sb.forget_all();
    scrub_pass("after the traffic");

    // Every chunk and descriptor is accounted for. Lost packets are listed against the units'
    // counts only, because a held fabric command that is lost is counted nowhere but in the RAM's
    // report, and a line calendar with a bad word may keep its packets.
    counted   = 0;
    park_lost = 0;
    foreach (count_events[i]) begin
      read_event(mzp_stats_pkg::STAT_EVT_BASE + count_events[i], event_packets);
      if (count_events[i] == mzp_stats_pkg::EVT_OSEG_PARK_LOST) park_lost = event_packets;
      if (event_packets != 0) env.note($sformatf("statistics event %0d = %0d", count_events[i],
                                                 event_packets));
      counted += int'(event_packets);
    end
    env.note($sformatf("%0d packets lost or held, %0d counted by the units", lost, counted));

    // Only a packet whose parked state was lost may be left open by the next start
    env.checks++;
    if (env.fabric.restarts > park_lost) begin
      env.fail($sformatf(
               "%0d fabric packets were cut by the next start, but only %0d parked packets were lost",
               env.fabric.restarts,
               park_lost
               ));
    end else begin
      env.note($sformatf(
               "%0d fabric packets cut by the next start, %0d parked packets lost",
               env.fabric.restarts,
               park_lost
               ));
    end
    reported = 0;
    foreach (rams[i]) begin
      read_ecc(rams[i].id, corr, uncorr);
      if (uncorr != 0) reported++;
    end
    env.note($sformatf("%0d of %0d RAMs reported uncorrectable reads", reported, rams.size() - 3));
    env.checks++;
    if (reported == 0) env.fail("no RAM reported an uncorrectable read");
    env.read(env.regs.find("bufmgr", "FREE0"), free0);
    env.read(env.regs.find("bufmgr", "FREE1"), free1);
    env.read(env.regs.find("bufmgr", "CHAINED"), chained);
    env.read(env.regs.find("bufmgr", "LEAKED"), leaked);
    env.read(env.regs.find("qm", "FREE_DESC"), free_desc);
    env.read(env.regs.find("qm", "QUEUED_DESC"), queued_desc);
    env.read(env.regs.find("qm", "LEAKED_DESC"), leaked_desc);
    env.note($sformatf(
             "at rest: chunks free %0d + %0d, chained %0d, leaked %0d; descriptors free %0d, queued %0d, leaked %0d",
             free0,
             free1,
             chained,
             leaked,
             free_desc,
             queued_desc,
             leaked_desc
             ));
    env.checks += 3;
    if (free0 + free1 + chained + leaked != env.cfg.num_chunks) begin
      env.fail($sformatf(
               "free, chained and leaked chunks add up to %0d, not %0d",
               free0 + free1 + chained + leaked,
               env.cfg.num_chunks
               ));
    end
    if (free_desc + queued_desc + leaked_desc != env.cfg.num_desc) begin
      env.fail($sformatf(
               "free, queued and leaked descriptors add up to %0d, not %0d",
               free_desc + queued_desc + leaked_desc,
               env.cfg.num_desc
               ));
    end
    expect_irq(IRQ_ECC_UNCORR, "ECC_UNCORR");

    // A reset returns the leaked chunks and descriptors, and traffic runs clean after it
    env.note("reset, then clean traffic");
    env.reset();
    sb.abandon();
    sb.allow_loss  = 1'b0;
    sb.allow_bad   = 1'b0;
    sb.bad_data_ok = 1'b0;
    env.fabric.allow_restart = 1'b0;
    env.configure();
    env.write_reg("resolve", "EXCEPTION_ACTION", 0);
    env.leaks_expected = 0;
    background(200, interfaces, 8);
    for (int i = 0; i < 20; i++) begin
      send_proc(proc_direct_ih(), egress_packet($urandom_range(600, 64)));
    end
    settle("after the reset");
    for (int ram = 0; ram < NUM_RAM_IDS; ram++) begin
      read_ecc(ram, corr, uncorr);
      env.checks++;
      if (uncorr != 0) begin
        env.fail($sformatf(
                 "%s counts %0d uncorrectable reads after the reset", ram_name(ram), uncorr));
      end
    end
  endtask

  // Read one unit event counter of the statistics engine. The specification makes a read of an
  // uncorrectable pair end with ERR and zero counts, so a pair whose word this test flipped twice
  // may read that way unless an update restarted it first. Every other pair must read cleanly.
  task read_event(int unsigned index, output longint unsigned packets);
    logic [31:0] status;
    longint unsigned bytes;
    int unsigned bank;
    int unsigned word;
    bit broken;
    bank = RAMID_STATS_BASE + index / mzp_stats_pkg::STAT_BANK_WORDS;
    word = index % mzp_stats_pkg::STAT_BANK_WORDS;
    broken = uncorr_words.exists(bank) && uncorr_words[bank].exists(word);
    env.stats.read_pair(env, index, status, packets, bytes);
    env.checks++;
    if (broken && status == STAT_STATUS_ERR && packets == 0 && bytes == 0) begin
      env.note($sformatf("statistics 0x%03h: uncorrectable after the flip of %s word %0d", index,
                         ram_name(bank), word));
    end else if (status != 0) begin
      env.fail($sformatf("statistics read of 0x%03h ended with status 0x%0x and %0d packets%s",
                         index, status, packets, broken ? ", its word was flipped" : ""));
    end
  endtask

  // Hold the line output and every fabric destination's credits, or let them go
  task hold(bit on);
    env.line_out.ready_pct = on ? 0 : 100;
    for (int d = 0; d < env.cfg.num_fab_ports; d++) env.fabric.credit_pct[d] = on ? 0 : 100;
  endtask

  // Uncorrectable descriptor and link words of queued packets at the small build. Every lost packet
  // is counted by the queue manager, and its chunks are counted as leaked.
  task queue_errors();
    int unsigned sizes[$] = '{64, 129, 300, 576};
    logic [31:0] desc_err;
    logic [31:0] link_err;
    logic [31:0] leak_desc;
    logic [31:0] leak_chunks;
    logic [31:0] leaked_desc;
    logic [31:0] free_desc;
    int unsigned lost_chunks;
    int unsigned lost_packets;
    int unsigned corr;
    int unsigned uncorr;
    ram_target_t desc_ram;
    ram_target_t link_ram;
    prepare();
    env.write_reg("ctrl", "SCRUB_PERIOD", 0);
    clear_ecc();
    env.flow_count = 8;
    foreach (rams[i]) begin
      if (rams[i].id == RAMID_QM_BASE) desc_ram = rams[i];
      if (rams[i].id == RAMID_QM_BASE + 1) link_ram = rams[i];
    end

    // Correctable flips while the queues are held, then drained
    env.note("phase 1: single-bit flips in descriptor and link words of queued packets");
    hold(1'b1);
    env.ingress_traffic(300, sizes, 10.0, 0);
    env.egress_traffic(300, sizes);
    wait_cycles(6000);
    for (int i = 0; i < 24; i++) begin
      flip((i % 2) ? link_ram.id : desc_ram.id, fresh_word((i % 2) ? link_ram : desc_ram, 600),
           1'b0);
    end
    hold(1'b0);
    settle("correctable");
    expect_stat("descriptor errors", mzp_stats_pkg::EVT_QM_DESC_ERR, 0);
    expect_stat("link errors", mzp_stats_pkg::EVT_QM_LINK_ERR, 0);
    for (int r = 0; r < 2; r++) begin
      read_ecc(RAMID_QM_BASE + r, corr, uncorr);
      env.checks++;
      if (uncorr != 0) begin
        env.fail($sformatf("%s counts uncorrectable errors", ram_name(RAMID_QM_BASE + r)));
      end
      env.note($sformatf("%s: %0d corrected reads", ram_name(RAMID_QM_BASE + r), corr));
    end

    // Two-bit flips, which lose packets that the scoreboard then excuses
    env.note("phase 2: two-bit flips in descriptor and link words of queued packets");
    sb.allow_loss = 1'b1;
    hold(1'b1);
    env.ingress_traffic(300, sizes, 10.0, 0);
    env.egress_traffic(300, sizes);
    wait_cycles(6000);
    for (int i = 0; i < 30; i++) begin
      flip((i % 2) ? link_ram.id : desc_ram.id, fresh_word((i % 2) ? link_ram : desc_ram, 1200),
           1'b1);
    end
    hold(1'b0);
    env.drain(6000);
    lost_packets = sb.lost + sb.outstanding();
    lost_chunks  = sb.lost_chunks;
    foreach (sb.expected[id]) lost_chunks += (sb.expected[id].pkt.size() + IH_BYTES + 255) / 256;
    read_stat_count(mzp_stats_pkg::EVT_QM_DESC_ERR, desc_err);
    read_stat_count(mzp_stats_pkg::EVT_QM_LINK_ERR, link_err);
    read_stat_count(mzp_stats_pkg::EVT_QM_LEAK_DESC, leak_desc);
    read_stat_count(mzp_stats_pkg::EVT_QM_LEAK_CHUNK, leak_chunks);
    env.read(env.regs.find("qm", "LEAKED_DESC"), leaked_desc);
    env.read(env.regs.find("qm", "FREE_DESC"), free_desc);
    env.note($sformatf(
             {
               "%0d packets (%0d chunks) lost; descriptor errors %0d, link errors %0d, ",
               "leaked descriptors %0d, leaked chunks %0d"
             },
             lost_packets,
             lost_chunks,
             desc_err,
             link_err,
             leak_desc,
             leak_chunks
             ));
    env.checks += 4;
    if (desc_err + link_err == 0) env.fail("no injected two-bit flip reached a queued packet");
    if (desc_err + leak_desc != lost_packets) begin
      env.fail(
          $sformatf(
          "%0d packets lost, but the queue manager counts %0d", lost_packets, desc_err + leak_desc
          ));
    end
    if (leak_chunks != lost_chunks) begin
      env.fail($sformatf(
               "lost packets held %0d chunks, leaked chunks counted %0d", lost_chunks, leak_chunks));
    end
    if (leaked_desc != leak_desc || free_desc + leaked_desc != env.cfg.num_desc) begin
      env.fail($sformatf(
               "LEAKED_DESC %0d, FREE_DESC %0d against %0d leaked descriptors counted",
               leaked_desc,
               free_desc,
               leak_desc
               ));
    end
    sb.forget_all();
    env.check_chunks("two-bit flips", 1'b1, leak_chunks, leak_desc);
    expect_irq(IRQ_QM_ERR, "QM_ERR");
    env.check_pcap();
  endtask
endclass
