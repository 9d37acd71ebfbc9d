// Classification and replication tests of the top level

// One flow of the traffic, with the packet that its later packets copy
typedef struct {
  int unsigned id;
  bit egress;
  bit in_table;
  mzp_packet base;
  int unsigned in_if;
  int unsigned in_port;
  int unsigned cls;
  int unsigned out_if;
} class_traffic_flow_t;

class mzp_top_class extends mzp_top_case;
  localparam real LINE_GBPS = 10.0;

  mzp_class_tables tables;
  mzp_top_sb csb;
  class_traffic_flow_t pool[$];
  int unsigned table_flows;
  int unsigned next_block;
  int unsigned mcast_pct;
  int unsigned max_copies;
  int unsigned blocked_voq;
  int unsigned held_copies;
  bit narrow_monitors;
  bit same_side;
  int unsigned small_groups;

  function new(mzp_top_env env);
    super.new(env);
    tables = new(env, model);
    csb = env.sb;
    next_block = 0;
    mcast_pct = 0;
    max_copies = 16;
    blocked_voq = '1;
    held_copies = 0;
    narrow_monitors = 1'b1;
    same_side = 1'b0;
    small_groups = 0;
  endfunction

  task run(string name);
    if (!env.unicast_path_built() || !env.has("linesched") || !env.has("exact") ||
        !env.has("gfilter")) begin
      env.fail("the classifiers and the unicast path are not built in the top");
      return;
    end
    env.watchdog = env.cycle + 3000000;
    case (name)
      "mixed": mixed(env.cfg.num_flows, 3000);
      "mcast": mcast();
      "discard16": discard16();
      "counters": counters();
      "updates": updates();
      "ecc": ecc();
      "header_rate": header_rate();
      "build": mixed(table_size(), 600);
      default: env.fail($sformatf("unknown classification test %s", name));
    endcase
  endtask

  // Flows loaded at the other builds: the whole table up to 2,048 flows, and a part of it above
  function int unsigned table_size();
    return (env.cfg.num_flows > 2048) ? 1024 : env.cfg.num_flows;
  endfunction

  // Random actions of flows and rules
  function mzp_action_t random_action(bit egress, bit monitor);
    mzp_action_t action;
    int unsigned pick;
    if (same_side) return same_side_action(egress, monitor);
    action = '0;
    action.prio = PRIO_W'($urandom_range(15, 0));
    action.cls_valid = ($urandom_range(3, 0) == 0);
    action.cls = CLASS_W'($urandom_range(7, 0));
    pick = $urandom_range(99, 0);
    if (monitor) begin
      if (pick < 70) begin
        action.kind = ACT_QUEUE;
        action.arg = {2'(QK_VOQ), 14'(other_port() * 8 + $urandom_range(7, 0))};
      end else if (pick < 85) begin
        action.kind = ACT_PROC;
        action.arg = 16'($urandom_range(env.cfg.num_proc_queues - 1, 0));
      end else begin
        action.kind = ACT_FORWARD;
      end
      return action;
    end
    if (pick < mcast_pct && model.lists.num() > 0) begin
      action.kind = ACT_MCAST;
      action.arg = 16'(random_group());
    end else if (pick < 40) begin
      action.kind = ACT_FORWARD;
    end else if (pick < 65) begin
      action.kind = ACT_QUEUE;
      action.arg = {2'(QK_VOQ), 14'(other_port() * 8 + $urandom_range(7, 0))};
    end else if (pick < 73) begin
      action.kind = ACT_QUEUE;
      action.arg = {2'(QK_BE), 14'(any_if() * 4 + $urandom_range(3, 0))};
    end else if (pick < 78) begin
      action.kind = ACT_PROC;
      action.arg = 16'($urandom_range(env.cfg.num_proc_queues - 1, 0));
    end else if (pick < 95) begin
      action.kind = ACT_DROP;
    end else begin
      action.kind = mzp_act_kind_e'($urandom_range(7, 5));
    end
    return action;
  endfunction

  function int unsigned random_group();
    int unsigned groups[$];
    foreach (model.lists[g]) groups.push_back(g);
    return groups[$urandom_range(groups.size()-1, 0)];
  endfunction

  // Actions that keep a packet's copies on the side it was headed for: the fabric for ingress
  // and the line for egress, with a few processor copies, so that neither output is offered more
  // than its line rate. Only ingress flows take small multicast groups.
  function mzp_action_t same_side_action(bit egress, bit monitor);
    mzp_action_t action;
    int unsigned pick;
    action = '0;
    action.prio = PRIO_W'($urandom_range(15, 0));
    action.cls_valid = ($urandom_range(3, 0) == 0);
    action.cls = CLASS_W'($urandom_range(7, 0));
    pick = $urandom_range(99, 0);
    if (monitor) begin
      if (pick < 60) begin
        action.kind = ACT_PROC;
        action.arg = 16'($urandom_range(env.cfg.num_proc_queues - 1, 0));
      end else if (pick < 90) begin
        action.kind = ACT_QUEUE;
        action.arg = same_side_queue(egress);
      end else begin
        action.kind = ACT_FORWARD;
      end
      return action;
    end
    if (pick < 70) begin
      action.kind = ACT_FORWARD;
    end else if (pick < 82) begin
      action.kind = ACT_QUEUE;
      action.arg = same_side_queue(egress);
    end else if (pick < 91) begin
      action.kind = ACT_DROP;
    end else if (pick < 95 && !egress && small_groups > 0) begin
      action.kind = ACT_MCAST;
      action.arg = 16'($urandom_range(small_groups - 1, 0));
    end else if (pick < 98) begin
      action.kind = ACT_PROC;
      action.arg = 16'($urandom_range(env.cfg.num_proc_queues - 1, 0));
    end else begin
      action.kind = ACT_FORWARD;
    end
    return action;
  endfunction

  function logic [15:0] same_side_queue(bit egress);
    if (egress) return {2'(QK_BE), 14'(any_if() * 4 + $urandom_range(3, 0))};
    return {2'(QK_VOQ), 14'(other_port() * 8 + $urandom_range(7, 0))};
  endfunction

  // One flow of a test's own traffic, which the full tables are built around
  function void add_traffic_flow(mzp_packet base, bit egress, int unsigned in_if,
                                 int unsigned in_port, int unsigned flow_cls,
                                 int unsigned out_if);
    class_traffic_flow_t flow;
    flow.id = 0;
    flow.egress = egress;
    flow.in_table = 1'b0;
    flow.base = base;
    flow.in_if = in_if;
    flow.in_port = in_port;
    flow.cls = flow_cls;
    flow.out_if = out_if;
    pool.push_back(flow);
  endfunction

  // Every table full for the line-rate tests: every multicast group, every flow entry with
  // table_pct percent of the traffic's flows among them, and every rule cut around a traffic
  // flow, all loaded by backdoor but the group words and the words held in flops
  task line_rate_tables(int unsigned table_pct = 80);
    int unsigned chains[int unsigned][$];
    class_traffic_flow_t entries[$];
    bit taken[logic [297:0]];
    int unsigned free_ids[4][$];
    int unsigned next_bank;
    int unsigned traffic_entries;
    same_side = 1'b1;
    small_groups = 64;

    // Groups: small ones of VOQ copies for the traffic, the rest up to 16 copies
    for (int g = 0; g < env.cfg.num_mc_groups; g++) begin
      int unsigned copies;
      mzp_mc_copy_t list[$];
      copies = (g < small_groups) ? $urandom_range(3, 1) : $urandom_range(16, 1);
      for (int k = 0; k < copies; k++) begin
        mzp_mc_copy_t copy;
        copy.out_if = IF_W'(any_if());
        if (g >= small_groups && $urandom_range(9, 0) == 0) begin
          copy.qid = {2'(QK_BE), 14'(copy.out_if * 4 + k % 4)};
        end else begin
          copy.qid = {2'(QK_VOQ), 14'(other_port() * 8 + $urandom_range(7, 0))};
        end
        list.push_back(copy);
      end
      model.lists[g] = list;
      model.group_block[g] = g;
    end
    next_block = env.cfg.num_mc_groups;

    // Flow entries: most of the traffic's flows, then other flows up to a full table
    traffic_entries = 0;
    foreach (pool[i]) begin
      if (taken.exists({pool[i].egress, model.key_of(pool[i].base)})) continue;
      if ($urandom_range(99, 0) >= table_pct) continue;
      taken[{pool[i].egress, model.key_of(pool[i].base)}] = 1'b1;
      entries.push_back(pool[i]);
      traffic_entries++;
    end
    while (entries.size() < env.cfg.num_flows) begin
      class_traffic_flow_t flow;
      flow = new_flow($urandom_range(1, 0), 128);
      if (taken.exists({flow.egress, model.key_of(flow.base)})) continue;
      taken[{flow.egress, model.key_of(flow.base)}] = 1'b1;
      entries.push_back(flow);
    end

    // Identifiers by chain, each entry of a chain in the bank after its predecessor's
    for (int id = 0; id < env.cfg.num_flows; id++) free_ids[id%4].push_back(id);
    foreach (entries[i]) chains[model.bucket_of(entries[i].base)].push_back(i);
    next_bank = 0;
    foreach (chains[bucket]) begin
      foreach (chains[bucket][k]) begin
        int unsigned bank;
        int unsigned id;
        bank = (next_bank + k) % 4;
        while (free_ids[bank].size() == 0) bank = (bank + 1) % 4;
        id = free_ids[bank].pop_front();
        entries[chains[bucket][k]].id = id;
        entries[chains[bucket][k]].in_table = 1'b1;
        model.add_flow(id, model.key_of(entries[chains[bucket][k]].base),
                       entries[chains[bucket][k]].egress,
                       same_side_action(entries[chains[bucket][k]].egress, 1'b0), bucket);
      end
      next_bank = (next_bank + 1) % 4;
    end
    foreach (pool[i]) begin
      if (!pool[i].in_table) continue;
      pool[i].id = model.flow_of_key[{pool[i].egress, model.key_of(pool[i].base)}];
    end
    table_flows = env.cfg.num_flows;
    env.note($sformatf("%0d flows in %0d buckets, %0d of them flows of the traffic (%0d flows)",
                       model.flows.num(), model.chains.num(), traffic_entries, pool.size()));

    // Rules around the traffic's flows, a quarter of them monitors
    make_rules(env.cfg.num_rules);
    tables.load_groups_backdoor();
    tables.load_exact_backdoor();
    tables.load_filter_backdoor();
  endtask

  // Multicast groups of VOQ copies, with a few best-effort copies
  function void make_groups(int unsigned count);
    for (int g = 0; g < count; g++) begin
      int unsigned copies;
      mzp_mc_copy_t list[$];
      copies = (g == 0) ? 16 : (g == 1) ? 0 : $urandom_range(max_copies, 1);
      for (int k = 0; k < copies; k++) begin
        mzp_mc_copy_t copy;
        copy.out_if = IF_W'(any_if());
        if ($urandom_range(9, 0) == 0) copy.qid = {2'(QK_BE), 14'(copy.out_if * 4 + k % 4)};
        else copy.qid = {2'(QK_VOQ), 14'(other_port() * 8 + $urandom_range(7, 0))};
        list.push_back(copy);
      end
      model.lists[g] = list;
      model.group_block[g] = next_block++;
    end
  endfunction

  // A new flow of the traffic, a line flow for ingress and a fabric flow for egress
  function class_traffic_flow_t new_flow(bit egress, int unsigned size);
    class_traffic_flow_t flow;
    flow.egress = egress;
    flow.in_table = 1'b0;
    flow.in_if = any_if();
    flow.in_port = other_port();
    flow.cls = $urandom_range(7, 0);
    flow.out_if = any_if();
    flow.base = egress ? egress_packet(size) : line_packet(size, flow.in_if);
    flow.base.in_if = flow.in_if;
    return flow;
  endfunction

  // Fill the flow table: a few long chains, up to the walk limit and past it, then single flows
  function void make_flows(int unsigned count);
    int unsigned id;
    int unsigned chain_lengths[$] = '{16, 17, 8, 5, 4, 3, 2, 2};
    id = 0;
    foreach (chain_lengths[c]) begin
      int unsigned bucket;
      int unsigned ports[$];
      class_traffic_flow_t flow;
      do flow = new_flow(c % 2, 128); while (!flow.base.info().ports_valid);
      bucket = model.bucket_of(flow.base);
      colliding_ports(flow.base, bucket, chain_lengths[c], ports);
      foreach (ports[i]) begin
        class_traffic_flow_t member;
        if (id >= count) break;
        member = flow;
        member.base = flow.base.copy();
        member.base.put16(member.base.info().hdr_len, ports[i]);
        if (model.bucket_of(member.base) != bucket) begin
          env.fail($sformatf("source port %0d does not hash to bucket %0d", ports[i], bucket));
          continue;
        end
        add_table_flow(member, id++, bucket);
      end
    end
    while (id < count) begin
      class_traffic_flow_t flow;
      flow = new_flow($urandom_range(1, 0), 128);
      if (model.flow_of_key.exists({flow.egress, model.key_of(flow.base)})) continue;
      add_table_flow(flow, id++, model.bucket_of(flow.base));
    end
    env.note($sformatf("%0d flows in %0d buckets, longest chain %0d", model.flows.num(),
                       model.chains.num(), chain_lengths[1]));
  endfunction

  // Source ports that put a flow into one bucket. The CRC is affine in the key bits, so the
  // bucket of every port follows from the effect of each port bit alone.
  function void colliding_ports(mzp_packet base, int unsigned bucket, int unsigned count,
                                ref int unsigned ports[$]);
    int unsigned at;
    int unsigned sport;
    int unsigned mask;
    logic [31:0] crc0;
    logic [31:0] delta[16];
    logic [31:0] crc;
    mzp_packet probe;
    at = base.info().hdr_len;
    sport = base.info().sport;
    crc0 = crc32(base.flow_key());
    probe = base.copy();
    for (int b = 0; b < 16; b++) begin
      probe.put16(at, sport ^ (1 << b));
      delta[b] = crc32(probe.flow_key()) ^ crc0;
    end
    mask = 2 * env.cfg.num_flows - 1;
    ports.push_back(sport);

    // Walk the ports in Gray code order, one bit flip each
    crc = crc0;
    for (int unsigned g = 1; g < 65536 && ports.size() < count; g++) begin
      int unsigned flip;
      flip = 0;
      while (((g >> flip) & 1) == 0) flip++;
      crc ^= delta[flip];
      if ((crc & mask) == bucket) ports.push_back(sport ^ (g ^ (g >> 1)));
    end
  endfunction

  // Spread a part-filled table over the whole identifier range, keeping neighbours in
  // different banks
  function int unsigned spread_id(int unsigned index);
    int unsigned stride;
    stride = env.cfg.num_flows / table_flows;
    if (stride < 4) return index;
    return index * stride + index % 4;
  endfunction

  function void add_table_flow(class_traffic_flow_t flow, int unsigned index, int unsigned bucket);
    int unsigned id;
    id = spread_id(index);
    flow.id = id;
    flow.in_table = 1'b1;
    model.add_flow(id, model.key_of(flow.base), flow.egress, random_action(flow.egress, 1'b0),
                    bucket);
    pool.push_back(flow);
  endfunction

  // Rules of every field kind, each cut around one flow of the pool so that traffic meets it
  function void make_rules(int unsigned count);
    for (int r = 0; r < count; r++) begin
      class_rule_t rule;
      class_traffic_flow_t flow;
      mzp_flow_key_t key;
      int unsigned width;
      int unsigned kind;
      flow = pool[$urandom_range(pool.size()-1, 0)];
      key = model.key_of(flow.base);
      width = key.v6 ? 128 : 32;
      rule.v6 = key.v6;
      tables.prefix_range(key.src_addr, pick_length(width, r), rule.src_lo, rule.src_hi);
      tables.prefix_range(key.dst_addr, pick_length(width, r + 1), rule.dst_lo, rule.dst_hi);
      if (rule.src_lo == 0 && !key.v6) rule.src_hi = '1;
      if (rule.dst_lo == 0 && !key.v6) rule.dst_hi = '1;
      rule.exclusive = (r % 4 != 3);
      port_range(key.src_l4, r, rule.sport_lo, rule.sport_hi);
      port_range(key.dst_l4, r + 2, rule.dport_lo, rule.dport_hi);
      if (!rule.exclusive && narrow_monitors) begin
        rule.sport_lo = key.src_l4;
        rule.sport_hi = key.src_l4;
        rule.dport_lo = key.dst_l4;
        rule.dport_hi = key.dst_l4;
      end
      rule.proto = (r % 3 == 0) ? -1 : int'(key.proto);
      kind = r % 6;
      rule.input_value = -1;
      case (kind)
        0: rule.input_kind = INPUT_ANY;
        1: begin
          rule.input_kind  = flow.egress ? INPUT_FABRIC : INPUT_LINE;
          rule.input_value = flow.egress ? int'(flow.in_port) : int'(flow.in_if);
        end
        2: rule.input_kind = flow.egress ? INPUT_FABRIC : INPUT_LINE;
        3: rule.input_kind = INPUT_PROC;
        default: rule.input_kind = INPUT_ANY;
      endcase
      case (r % 5)
        0: rule.direction = DIR_EITHER;
        1: rule.direction = flow.egress ? DIR_INGRESS : DIR_EGRESS;
        default: rule.direction = flow.egress ? DIR_EGRESS : DIR_INGRESS;
      endcase
      rule.action = random_action(flow.egress, !rule.exclusive);
      model.rules.push_back(rule);
    end
  endfunction

  // Prefix lengths from wildcard to host, by rule number
  function int unsigned pick_length(int unsigned width, int unsigned r);
    case (r % 5)
      0: return 0;
      1: return width;
      default: return $urandom_range(width, 1);
    endcase
  endfunction

  // Wildcard, exact port, a range around the port, or the range above it
  function void port_range(int unsigned port, int unsigned r, output int unsigned lo,
                           output int unsigned hi);
    case (r % 4)
      0: begin
        lo = 0;
        hi = 65535;
      end
      1: begin
        lo = port;
        hi = port;
      end
      2: begin
        lo = (port > 100) ? port - $urandom_range(100, 0) : 0;
        hi = (port < 65435) ? port + $urandom_range(100, 0) : 65535;
      end
      default: begin
        lo = port;
        hi = 65535;
      end
    endcase
  endfunction

  // Routes, tables and the scoreboard
  task setup(int unsigned flows, int unsigned groups);
    prepare(48, LINE_GBPS);
    env.proc_credits();
    if (groups > 0) make_groups(groups);
    table_flows = flows;
    make_flows(flows);

    // Flows that the table does not hold
    for (int i = 0; i < flows / 4 + 8; i++) pool.push_back(new_flow($urandom_range(1, 0), 128));
    make_rules(env.cfg.num_rules);
    tables.load_groups();
    tables.load_exact();
    tables.load_filter();
    env.note($sformatf("%0d window writes, %.1f cycles each", tables.writes,
                       real'(tables.write_cycles) / real'(tables.writes)));
  endtask

  // One packet of a flow at a size, and what the classifiers see of it
  function mzp_packet flow_packet_of(class_traffic_flow_t flow, int unsigned size,
                                     output class_input_t in);
    mzp_packet pkt;
    if (flow.base.version() == 6 && size < 100) size = 100;
    pkt = flow.base.copy();
    pkt.resize(size, $urandom);
    pkt.fix_lengths();
    pkt.stamp(env.next_id++);
    in.egress = flow.egress;
    in.src = flow.egress ? SRC_FABRIC : SRC_LINE;
    in.in_port = flow.egress ? flow.in_port : 0;
    in.in_if = flow.in_if;
    in.ih_out_port = flow.egress ? model.port_id : 0;
    in.ih_out_if = flow.egress ? flow.out_if : 0;
    in.ih_cls = flow.cls;
    in.origin = flow.egress ? $sformatf("fabric%0d.%0d", flow.in_port, flow.cls) :
        $sformatf("if%0d", flow.in_if);
    return pkt;
  endfunction

  function void offer(class_traffic_flow_t flow, mzp_packet pkt);
    if (flow.egress) begin
      env.fabric.send(flow.in_port, flow.cls,
                      fabric_ih(flow.in_port, flow.cls, flow.out_if, pkt.size()), pkt);
    end else env.line_in.send(pkt);
  endfunction

  // One packet of a flow at a size, predicted and offered
  function mzp_class_expect send_flow(class_traffic_flow_t flow, int unsigned size,
                                      bit discard_last = 1'b0);
    mzp_packet pkt;
    class_input_t in;
    mzp_class_expect exp;
    pkt = flow_packet_of(flow, size, in);
    exp = model.predict(pkt, in);
    if (discard_last && exp.copies.size() > 0) exp.copies[$].dest = DEST_DROP;
    foreach (exp.copies[i]) begin
      if (exp.copies[i].kind == QK_VOQ && exp.copies[i].qindex == blocked_voq &&
          exp.copies[i].dest != DEST_DROP) begin
        exp.copies[i].optional = 1'b1;
        held_copies++;
      end
    end
    csb.add_copies(exp);
    offer(flow, pkt);
    return exp;
  endfunction

  function int unsigned random_size(int unsigned sizes[$]);
    return sizes[$urandom_range(sizes.size()-1, 0)];
  endfunction

  // Offer packets of random flows into the line and from the fabric
  function void traffic(int unsigned count, int unsigned sizes[$]);
    class_traffic_flow_t ingress[$];
    class_traffic_flow_t egress[$];
    foreach (pool[i]) begin
      if (pool[i].egress) egress.push_back(pool[i]);
      else ingress.push_back(pool[i]);
    end
    for (int i = 0; i < count; i++) begin
      void'(send_flow(ingress[$urandom_range(ingress.size()-1, 0)], random_size(sizes)));
      void'(send_flow(egress[$urandom_range(egress.size()-1, 0)], random_size(sizes)));
    end
  endfunction

  // Wait for every copy, then compare the counters of the units with the model
  task finish_traffic(string what, int unsigned limit = 200000);
    longint unsigned start;
    start = env.cycle;
    if (env.watchdog < env.cycle + limit + 20000) env.watchdog = env.cycle + limit + 20000;
    while (!(csb.outstanding() == 0 && env.line_in.idle() && env.fabric.idle() &&
             env.fabric.quiet())) begin
      @(posedge env.ctl.clk);
      if ((env.cycle - start) % 20000 == 0) begin
        env.note($sformatf("%0d copies still to leave", csb.outstanding()));
      end
      if (env.cycle > start + limit || (env.line_in.idle() && env.fabric.idle() &&
                                         env.cycle > csb.last_progress + 20000)) begin
        break;
      end
    end
    wait_cycles(500);
    csb.final_check();
    env.checks += csb.copies_seen;
    env.note($sformatf("%s: %0d copies left, %0d on the fabric, %0d on the line, %0d to the processor",
                       what, csb.copies_seen, csb.seen.exists(DEST_FABRIC) ? csb.seen[DEST_FABRIC] : 0,
                       csb.seen.exists(DEST_LINE) ? csb.seen[DEST_LINE] : 0,
                       csb.seen.exists(DEST_PROC) ? csb.seen[DEST_PROC] : 0));
  endtask

  task check_class_counters();
    expect_reg("exact", "LOOKUP_COUNT", model.exact_lookups);
    expect_reg("exact", "HIT_COUNT", model.exact_hits);
    expect_reg("exact", "MISS_COUNT", model.exact_misses);
    expect_reg("exact", "WALK_LIMIT_COUNT", model.walk_limits);
    expect_reg("exact", "EXCEPTION_COUNT", model.exact_errors);
    expect_reg("gfilter", "LOOKUP_COUNT", model.gf_lookups);
    expect_reg("gfilter", "EXCL_HIT_COUNT", model.gf_excl);
    expect_reg("gfilter", "MON_HIT_COUNT", model.gf_mon);
    expect_reg("gfilter", "ERROR_COUNT", model.gf_errors);
    expect_reg("resolve", "VOQ_COUNT", model.counted("voq"));
    expect_reg("resolve", "BE_COUNT", model.counted("be"));
    expect_reg("resolve", "QUEUE_ACTION_COUNT", model.counted("queue"));
    expect_reg("resolve", "PROC_ACTION_COUNT", model.counted("proc"));
    expect_stat("action drops", mzp_stats_pkg::EVT_RESOLVE_ACTION, model.counted("drop"));
    expect_reg("resolve", "MCAST_COUNT", model.counted("mcast"));
    expect_reg("resolve", "MON_COUNT", model.counted("mon"));
    expect_stat("monitor copies left out", mzp_stats_pkg::EVT_RESOLVE_MON_SKIP,
                model.counted("mon-skip"));
    expect_reg("resolve", "PROC_EXCEPTION_COUNT", model.counted("proc-exception"));
    expect_stat("exception drops", mzp_stats_pkg::EVT_RESOLVE_EXCEPTION,
                model.counted("drop-exception"));
    expect_stat("copy list errors", mzp_stats_pkg::EVT_RESOLVE_LIST_ERR,
                model.counted("list-error"));
    expect_reg("resolve", "PROC_NOROUTE_COUNT", model.counted("proc-noroute"));
    expect_stat("no-route drops", mzp_stats_pkg::EVT_RESOLVE_NOROUTE,
                model.counted("drop-noroute"));
    expect_reg("route", "LOOKUP_COUNT", model.lookups);
    expect_reg("route", "HIT_COUNT", model.hits);
  endtask

  // Chunks and descriptors all back at rest, apart from the 16 first chunks of the reassembly
  // pools, and no release found a zero count
  task check_rest();
    logic [31:0] free0;
    logic [31:0] free1;
    env.read(env.regs.find("bufmgr", "FREE0"), free0);
    env.read(env.regs.find("bufmgr", "FREE1"), free1);
    env.expect_eq(free0 + free1, env.cfg.num_chunks - REASM_POOL_CHUNKS,
                  "free chunks of both channels at rest");
    expect_reg("bufmgr", "CHAINED", REASM_POOL_CHUNKS);
    expect_reg("bufmgr", "LEAKED", 0);
    expect_stat("releases of a zero count", mzp_stats_pkg::EVT_BUF_UNDERFLOW, 0);
    expect_reg("qm", "FREE_DESC", env.cfg.num_desc);
  endtask

  // Throughput of both inputs over the run
  function void report_rates(string what, real floor = 0.98);
    real line_rate;
    real fabric_rate;
    line_rate = env.rate_of(env.line_in.sent_bytes, env.line_in.first_cycle,
                            env.line_in.last_cycle);
    fabric_rate = env.rate_of(env.fabric.sent_bytes, env.fabric.first_send, env.fabric.last_send);
    env.note($sformatf("%s: line input took %0d packets at %.2f Gb/s, fabric input %.2f Gb/s",
                       what, env.line_in.sent_packets, line_rate, fabric_rate));
    env.checks += 2;
    if (line_rate < LINE_GBPS * floor) env.fail($sformatf("line input ran at %.2f Gb/s", line_rate));
    if (fabric_rate < LINE_GBPS * floor) begin
      env.fail($sformatf("fabric input ran at %.2f Gb/s", fabric_rate));
    end
  endfunction

  // Mixed traffic against full tables
  task mixed(int unsigned flows, int unsigned count);
    int unsigned sizes[$] = '{64, 65, 129, 300, 576, 1500};
    setup(flows, 0);
    env.note($sformatf("offering %0d packets each way at %.1f Gb/s", count, LINE_GBPS));
    traffic(count, sizes);
    finish_traffic("mixed");
    report_rates("mixed");
    check_class_counters();
    check_rest();
  endtask

  // Multicast groups up to 16 copies and monitor copies
  task mcast();
    int unsigned sizes[$] = '{64, 129, 576, 1500};
    class_traffic_flow_t full_group[$];
    mzp_action_t action;
    longint unsigned start;
    longint unsigned copies;
    mcast_pct = 8;
    setup(256, 64);

    // Monitored flows sent to the 16-copy group, whose monitor copy is left out
    foreach (pool[i]) begin
      class_input_t in;
      in.egress = pool[i].egress;
      in.src = pool[i].egress ? SRC_FABRIC : SRC_LINE;
      in.in_port = pool[i].in_port;
      in.in_if = pool[i].in_if;
      if (pool[i].in_table && !pool[i].egress && full_group.size() < 2 &&
          model.monitored(model.key_of(pool[i].base), in)) begin
        full_group.push_back(pool[i]);
      end
    end
    action = '0;
    action.prio = '1;
    action.kind = ACT_MCAST;
    action.arg = 16'd0;
    foreach (full_group[i]) set_flow_action(full_group[i], action);
    env.note($sformatf("%0d monitored flows sent to the 16-copy group", full_group.size()));

    env.note("offering multicast and monitored traffic at line rate");
    traffic(1500, sizes);
    foreach (full_group[i]) for (int k = 0; k < 10; k++) void'(send_flow(full_group[i], 129));
    copies = csb.copies_expected;
    finish_traffic("multicast");
    start = (env.line_in.first_cycle < env.fabric.first_send) ? env.line_in.first_cycle :
        env.fabric.first_send;
    env.note($sformatf("%0d copies of %0d packets, %.3f copies per cycle from the first input to the last departure",
                       copies, 2 * 1500 + 10 * full_group.size(), real'(copies) /
                       real'(csb.last_progress - start)));
    report_rates("multicast");
    check_class_counters();
    check_rest();
  endtask

  // Table flows of one direction, for tests that pick their own
  function void table_flows_of(bit egress, ref class_traffic_flow_t picked[$]);
    foreach (pool[i]) if (pool[i].in_table && pool[i].egress == egress) picked.push_back(pool[i]);
  endfunction

  // Give a table flow a new action in the model and in its entry
  task set_flow_action(class_traffic_flow_t flow, mzp_action_t action);
    int unsigned bucket;
    int next;
    bucket = model.bucket_of(flow.base);
    model.flows[flow.id].action = action;
    next = -1;
    foreach (model.chains[bucket][i]) begin
      if (model.chains[bucket][i] == flow.id && i + 1 < model.chains[bucket].size()) begin
        next = model.chains[bucket][i+1];
      end
    end
    tables.window_write(TBL_EXACT_ENTRY, flow.id, tables.entry_word(flow.id, next));
  endtask

  function int unsigned flat_queue(mzp_qkind_e kind, int unsigned index);
    case (kind)
      QK_VOQ: return index;
      QK_FLOW: return env.cfg.num_fab_ports * 8 + index;
      QK_BE: return env.cfg.num_fab_ports * 8 + env.cfg.num_flows + index;
      default: return env.cfg.num_fab_ports * 8 + env.cfg.num_flows + env.cfg.num_if * 4 + index;
    endcase
  endfunction

  task read_reg(string unit, string name, output logic [31:0] value);
    env.read(env.regs.find(unit, name), value);
  endtask

  // A 16-copy packet whose last copy goes to a VOQ held at its packet limit
  task discard16();
    class_traffic_flow_t ingress[$];
    class_traffic_flow_t plug_flow;
    class_traffic_flow_t mc_flow;
    mzp_action_t action;
    table_word_t word;
    longint unsigned drops_before;
    longint unsigned drops_after;
    longint unsigned unused_bytes;
    bit err;
    int unsigned port;
    int unsigned sizes[$] = '{64, 129, 576, 1500};
    int unsigned count;
    int unsigned polls;
    max_copies = 15;
    setup(256, 8);
    port = env.cfg.num_fab_ports - 1;
    blocked_voq = port * 8;

    // Group 0 has 16 copies; make its last one the held VOQ
    model.lists[0][15].qid = {2'(QK_VOQ), 14'(blocked_voq)};
    tables.write_list(model.group_block[0], model.lists[0]);
    table_flows_of(1'b0, ingress);
    plug_flow = ingress[0];
    mc_flow = ingress[1];
    action = '0;
    action.prio = '1;
    action.kind = ACT_QUEUE;
    action.arg = {2'(QK_VOQ), 14'(blocked_voq)};
    set_flow_action(plug_flow, action);
    action.kind = ACT_MCAST;
    action.arg = 16'd0;
    set_flow_action(mc_flow, action);
    tables.window_write(TBL_QM_QCFG, flat_queue(QK_VOQ, blocked_voq), 1);

    // Hold the port's credits and plug its VOQ until one packet waits in it
    env.fabric.credit_pct[port] = 0;
    polls = 0;
    do begin
      void'(send_flow(plug_flow, 1500));
      wait_cycles(600);
      tables.window_read(TBL_QM_QCFG, flat_queue(QK_VOQ, blocked_voq), word, err);
    end while (word[48:32] == 0 && ++polls < 40);
    env.checks++;
    if (word[48:32] != 1) begin
      env.fail($sformatf("the held VOQ holds %0d packets, expected 1", word[48:32]));
    end
    env.note($sformatf("VOQ %0d held with %0d packet after %0d plugs", blocked_voq, word[48:32],
                       polls + 1));

    // Multicast packets at line rate beside other traffic, each losing its last copy
    env.read_stat(mzp_stats_pkg::STAT_EVT_BASE + mzp_stats_pkg::EVT_QM_QLIMIT, drops_before,
                  unused_bytes);
    held_copies = 0;
    count = 40;
    for (int i = 0; i < count; i++) begin
      mzp_class_expect exp;
      exp = send_flow(mc_flow, random_size(sizes), 1'b1);
      env.checks++;
      if (exp.copies.size() != 16 || exp.copies[15].qindex != blocked_voq) begin
        env.fail($sformatf("the model gave %0d copies for the 16-copy group", exp.copies.size()));
      end
    end
    traffic(200, sizes);
    while (!(env.line_in.idle() && env.fabric.idle())) @(posedge env.ctl.clk);
    wait_cycles(3000);
    env.read_stat(mzp_stats_pkg::STAT_EVT_BASE + mzp_stats_pkg::EVT_QM_QLIMIT, drops_after,
                  unused_bytes);
    env.expect_eq(drops_after - drops_before, count + held_copies,
                  "discards at the packet limit of the held VOQ");
    env.note($sformatf("%0d copies discarded at the packet limit, %0d of them last copies",
                       drops_after - drops_before, count));

    // Release the port, then every chain must be back exactly once
    env.fabric.credit_pct[port] = 100;
    finish_traffic("discard");
    env.checks++;
    if (csb.optional_lost < count) begin
      env.fail($sformatf("%0d copies left out, expected at least %0d", csb.optional_lost, count));
    end
    check_class_counters();
    check_rest();
  endtask

  // Back-to-back hits on one flow, its counters read through the window under traffic
  task counters();
    class_traffic_flow_t ingress[$];
    class_traffic_flow_t egress[$];
    class_traffic_flow_t hot;
    mzp_action_t action;
    table_word_t word;
    bit err;
    longint unsigned last_packets;
    int unsigned sizes[$] = '{64, 65, 129};
    setup(512, 0);
    table_flows_of(1'b0, ingress);
    table_flows_of(1'b1, egress);
    hot = ingress[0];
    action = '0;
    action.prio = '1;
    action.kind = ACT_DROP;
    set_flow_action(hot, action);
    env.note($sformatf("offering 3000 packets of flow %0d back to back, beside fabric traffic",
                       hot.id));
    for (int i = 0; i < 3000; i++) begin
      void'(send_flow(hot, random_size(sizes)));
      if (i % 4 == 0) void'(send_flow(egress[$urandom_range(egress.size()-1, 0)], 129));
    end

    // Counter reads under traffic never go back and stay whole
    last_packets = 0;
    while (!env.line_in.idle()) begin
      wait_cycles(500);
      tables.window_read(TBL_EXACT_COUNTER, hot.id, word, err);
      env.checks++;
      if (word[63:0] < last_packets || word[127:64] < 64 * word[63:0] ||
          word[127:64] > 129 * word[63:0]) begin
        env.fail($sformatf("counter read under traffic: %0d packets, %0d bytes after %0d packets",
                           word[63:0], word[127:64], last_packets));
      end
      last_packets = word[63:0];
    end
    finish_traffic("counters");

    // Every flow's counters against the model
    foreach (model.flows[id]) begin
      if (id != hot.id && model.flow_packets[id] == 0 && $urandom_range(7, 0) != 0) continue;
      tables.window_read(TBL_EXACT_COUNTER, id, word, err);
      env.checks++;
      if (word[63:0] != model.flow_packets[id] || word[127:64] != model.flow_bytes[id]) begin
        env.fail($sformatf("flow %0d counters %0d packets %0d bytes, expected %0d and %0d", id,
                           word[63:0], word[127:64], model.flow_packets[id],
                           model.flow_bytes[id]));
      end
    end
    env.note($sformatf("flow %0d counted %0d packets and %0d bytes", hot.id,
                       model.flow_packets[hot.id], model.flow_bytes[hot.id]));
    check_class_counters();
    check_rest();
  endtask

  task inject(int unsigned ram, int unsigned addr);
    env.write(env.regs.find("ctrl", "INJ_ADDR"), addr);
    env.write(env.regs.find("ctrl", "INJ_BIT"), (1 << 16) | 3);
    env.write(env.regs.find("ctrl", "INJ_CTRL"), (1 << 31) | (1 << 8) | ram);
  endtask

  task expect_uncorrectable(int unsigned ram, string what);
    logic [31:0] value;
    env.read(env.regs.find("ctrl", $sformatf("ECC_COUNT%0d", ram)), value);
    env.checks++;
    if (value[31:16] == 0) env.fail($sformatf("no uncorrectable error counted for %s", what));
    else env.note($sformatf("%0d uncorrectable reads counted for %s", value[31:16], what));
  endtask

  // Uncorrectable words in a flow entry, a copy list and the filter's exclusive mask
  task ecc();
    class_traffic_flow_t ingress[$];
    class_traffic_flow_t egress[$];
    class_traffic_flow_t victim;
    class_traffic_flow_t mc_flow;
    class_traffic_flow_t others[$];
    mzp_action_t action;
    int unsigned bucket;
    int unsigned sizes[$] = '{64, 129, 576};
    mcast_pct = 0;
    setup(256, 8);
    env.write_reg("resolve", "EXCEPTION_ACTION", 1);
    model.exception_to_proc = 1'b1;
    table_flows_of(1'b0, ingress);
    table_flows_of(1'b1, egress);
    victim = ingress[0];
    mc_flow = ingress[ingress.size()-1];
    action = '0;
    action.prio = '1;
    action.kind = ACT_MCAST;
    action.arg = 16'd2;
    set_flow_action(mc_flow, action);
    bucket = model.bucket_of(victim.base);

    // Traffic of the untouched flows runs through the injections
    foreach (pool[i]) begin
      if (model.bucket_of(pool[i].base) == bucket || pool[i].id == mc_flow.id) continue;
      if (pool[i].in_table && model.flows[pool[i].id].action.kind == ACT_MCAST) continue;
      others.push_back(pool[i]);
    end
    for (int i = 0; i < 1200; i++) void'(send_flow(others[$urandom_range(others.size()-1, 0)],
                                                   random_size(sizes)));
    wait_cycles(2000);
    env.note($sformatf("injecting into flow entry %0d and the list block of group 2", victim.id));
    inject(RAMID_EXACT_BASE + 1 + victim.id % 4, victim.id / 4);
    inject(RAMID_RESOLVE_BASE + 3, model.group_block[2]);
    model.bad_entry[victim.id] = 1'b1;
    model.bad_block[model.group_block[2]] = 1'b1;
    wait_cycles(50);
    for (int i = 0; i < 40; i++) begin
      foreach (pool[j]) begin
        if (pool[j].in_table && model.bucket_of(pool[j].base) == bucket) begin
          void'(send_flow(pool[j], random_size(sizes)));
        end
      end
      void'(send_flow(mc_flow, random_size(sizes)));
    end
    finish_traffic("entry and list errors");
    expect_uncorrectable(RAMID_EXACT_BASE + 1 + victim.id % 4, "the flow entry bank");
    expect_uncorrectable(RAMID_RESOLVE_BASE + 3, "the copy lists");

    // Rewrite both words, then the same flows go through again
    set_flow_action(victim, model.flows[victim.id].action);
    tables.write_list(model.group_block[2], model.lists[2]);
    model.bad_entry.delete();
    model.bad_block.delete();
    for (int i = 0; i < 20; i++) begin
      void'(send_flow(victim, random_size(sizes)));
      void'(send_flow(mc_flow, random_size(sizes)));
    end
    finish_traffic("after the rewrite");

    // The exclusive mask of the active bank fails every lookup until a swap
    env.note($sformatf("injecting into the exclusive mask of bank %0d", tables.active_bank));
    inject(RAMID_GFILTER_BASE + 5, (2 << 12) | tables.active_bank);
    model.bad_filter_all = 1'b1;
    wait_cycles(50);
    for (int i = 0; i < 100; i++) begin
      void'(send_flow(ingress[$urandom_range(ingress.size()-1, 0)], 129));
      void'(send_flow(egress[$urandom_range(egress.size()-1, 0)], 129));
    end
    finish_traffic("filter mask error");
    expect_uncorrectable(RAMID_GFILTER_BASE + 5, "the filter's action and mask memories");
    tables.load_filter();
    model.bad_filter_all = 1'b0;
    traffic(300, sizes);
    finish_traffic("after the swap");
    check_class_counters();
    check_rest();
  endtask

  // The header-rate review case with a monitor filter on one packet in twenty
  task header_rate();
    class_traffic_flow_t plain[2][$];
    class_traffic_flow_t watched[2][$];
    longint unsigned first_in;
    longint unsigned last_in;
    longint unsigned window_start;
    longint unsigned window_end;
    int unsigned seen_start;
    int unsigned seen_end;
    int unsigned count;
    int unsigned copies;
    int unsigned monitored;
    real offered;
    real offered_copies;
    real carried;
    env.fabric.init_credits = env.cfg.fab_rx_fifo_cells;
    mcast_pct = 0;
    setup(env.cfg.num_flows, 0);

    // Split the IPv4 flows of each direction by whether a monitor rule copies them
    foreach (pool[i]) begin
      class_input_t in;
      if (pool[i].base.version() != 4) continue;
      in.egress = pool[i].egress;
      in.src = pool[i].egress ? SRC_FABRIC : SRC_LINE;
      in.in_port = pool[i].in_port;
      in.in_if = pool[i].in_if;
      if (model.monitored(model.key_of(pool[i].base), in)) watched[pool[i].egress].push_back(pool[i]);
      else plain[pool[i].egress].push_back(pool[i]);
    end
    env.note($sformatf("monitored IPv4 flows: %0d ingress, %0d egress", watched[0].size(),
                       watched[1].size()));
    env.checks++;
    if (watched[0].size() + watched[1].size() == 0) begin
      env.fail("no flow meets a monitor rule");
      return;
    end

    // Every tenth packet of a direction with monitored flows is one of them
    count = 2000;
    copies = 0;
    monitored = 0;
    env.note($sformatf("offering %0d packets of 64 bytes each way at %.1f Gb/s", count, LINE_GBPS));
    for (int i = 0; i < count; i++) begin
      for (int egress = 0; egress < 2; egress++) begin
        class_traffic_flow_t flow;
        mzp_class_expect exp;
        if (i % 10 == 0 && watched[egress].size() > 0) begin
          flow = watched[egress][$urandom_range(watched[egress].size()-1, 0)];
          monitored++;
        end else flow = plain[egress][$urandom_range(plain[egress].size()-1, 0)];
        exp = send_flow(flow, 64);
        copies += exp.copies.size();
      end
    end

    // Departures over the steady part of the run
    wait_cycles(count * 4096 / 1000 / 4);
    window_start = env.cycle;
    seen_start = csb.copies_seen;
    while (!(env.line_in.idle() && env.fabric.idle())) @(posedge env.ctl.clk);
    window_end = env.cycle;
    seen_end = csb.copies_seen;
    first_in = (env.line_in.first_cycle < env.fabric.first_send) ? env.line_in.first_cycle :
        env.fabric.first_send;
    last_in = (env.line_in.last_cycle > env.fabric.last_send) ? env.line_in.last_cycle :
        env.fabric.last_send;
    finish_traffic("header rate", 60000);
    offered = real'(2 * count) / real'(last_in - first_in);
    offered_copies = real'(copies) / real'(last_in - first_in);
    carried = real'(seen_end - seen_start) / real'(window_end - window_start);
    env.note($sformatf(
             "%.3f packets per cycle offered (%0d monitored), %.3f copies per cycle due and %.3f left over cycles %0d to %0d, the last one %0d cycles after the last input",
             offered, monitored, offered_copies, carried, window_start, window_end,
             csb.last_progress - last_in));
    // The inputs run a little above 10 Gb/s, so the line output lags them; the bound on the
    // last departure is that of the unicast review case
    env.checks++;
    if (csb.last_progress > last_in + 2000) begin
      env.fail($sformatf("the last copy left %0d cycles after the last input",
                         csb.last_progress - last_in));
    end
    report_rates("header rate");
    check_class_counters();
    check_rest();
  endtask

  function string signature(mzp_class_expect exp);
    string text;
    text = exp.outcome;
    foreach (exp.copies[i]) begin
      text = {text, $sformatf(" %0d.%0d.%0d.%0d.%0d.%0d", exp.copies[i].dest, exp.copies[i].port,
                              exp.copies[i].qindex, exp.copies[i].flags, exp.copies[i].cls,
                              exp.copies[i].flow_id)};
    end
    return text;
  endfunction

  // Lookups of every classifier and every copy of resolution finished, which is what a
  // barrier waits for
  task barrier(string what);
    logic [31:0] value;
    int unsigned polls;
    bit busy;
    polls = 0;
    do begin
      busy = 1'b0;
      read_reg("resolve", "STATUS", value);
      busy |= (value[15:8] != 0) || value[1];
      read_reg("exact", "STATUS", value);
      busy |= (value[5:1] != 0);
      read_reg("gfilter", "STATUS", value);
      busy |= (value[6:1] != 0);
    end while (busy && ++polls < 2000);
    env.checks++;
    if (busy) env.fail($sformatf("%s: lookups still in flight after %0d polls", what, polls));
  endtask

  // One update under a burst of traffic: every packet of the burst may see the old or the new
  // answer, and the one write that switches them falls inside the burst
  task update_step(int unsigned step, ref int unsigned free_ids[$], ref int unsigned free_blocks[$]);
    class_traffic_flow_t burst_flows[$];
    class_traffic_flow_t focus;
    mzp_packet packets[$];
    class_input_t inputs[$];
    mzp_class_expect old_answer[$];
    mzp_class_expect after[$];
    int unsigned switch_id;
    int unsigned switch_addr;
    table_word_t switch_word;
    int unsigned released_id;
    int unsigned released_block;
    int unsigned kind;
    int unsigned bucket;
    int unsigned sizes[$] = '{64, 129, 576};
    int unsigned changed;
    string what;
    kind = step % 4;
    released_id = '1;
    released_block = '1;

    // Pick the subject of the update
    if (kind == 0) begin
      int unsigned candidates[$];
      foreach (pool[i]) if (!pool[i].in_table) candidates.push_back(i);
      focus = pool[candidates[$urandom_range(candidates.size()-1, 0)]];
    end else if (kind == 1) begin
      int unsigned candidates[$];
      foreach (pool[i]) if (pool[i].in_table) candidates.push_back(i);
      focus = pool[candidates[$urandom_range(candidates.size()-1, 0)]];
    end else begin
      int unsigned candidates[$];
      foreach (pool[i]) begin
        if (kind == 3 && pool[i].in_table && model.flows[pool[i].id].action.kind == ACT_MCAST &&
            model.lists.exists(model.flows[pool[i].id].action.arg)) begin
          candidates.push_back(i);
        end
      end
      if (candidates.size() > 0) focus = pool[candidates[$urandom_range(candidates.size()-1, 0)]];
      else focus = pool[$urandom_range(pool.size()-1, 0)];
    end
    for (int i = 0; i < 200; i++) begin
      burst_flows.push_back((i % 3 == 0) ? focus : pool[$urandom_range(pool.size()-1, 0)]);
    end

    // Old answers
    foreach (burst_flows[i]) begin
      class_input_t in;
      packets.push_back(flow_packet_of(burst_flows[i], random_size(sizes), in));
      inputs.push_back(in);
      old_answer.push_back(model.predict(packets[i], inputs[i]));
    end

    // Change the model, and write every word but the one that switches
    bucket = model.bucket_of(focus.base);
    case (kind)
      0: begin
        int unsigned id;
        int next;
        id = free_ids.pop_front();
        next = (model.chains.exists(bucket) && model.chains[bucket].size() > 0) ?
            model.chains[bucket][0] : -1;
        model.add_flow(id, model.key_of(focus.base), focus.egress,
                        random_action(focus.egress, 1'b0), bucket);
        model.move_to_head(id, bucket);
        tables.window_write(TBL_EXACT_COUNTER, id, '0);
        tables.window_write(TBL_EXACT_ENTRY, id, tables.entry_word(id, next));
        foreach (pool[i]) if (pool[i].base == focus.base) begin
          pool[i].in_table = 1'b1;
          pool[i].id = id;
        end
        switch_id = TBL_EXACT_BUCKET;
        switch_addr = bucket;
        switch_word = tables.bucket_word(bucket);
        what = $sformatf("insert of flow %0d at the head of bucket %0d", id, bucket);
      end
      1: begin
        int position;
        int unsigned id;
        id = focus.id;
        position = 0;
        foreach (model.chains[bucket][i]) if (model.chains[bucket][i] == id) position = i;
        model.remove_flow(id, bucket);
        if (position == 0) begin
          switch_id = TBL_EXACT_BUCKET;
          switch_addr = bucket;
          switch_word = tables.bucket_word(bucket);
        end else begin
          int unsigned prev;
          prev = model.chains[bucket][position-1];
          switch_id = TBL_EXACT_ENTRY;
          switch_addr = prev;
          switch_word = tables.entry_word(prev, (position < model.chains[bucket].size()) ?
                                          model.chains[bucket][position] : -1);
        end
        foreach (pool[i]) if (pool[i].base == focus.base) pool[i].in_table = 1'b0;
        released_id = id;
        what = $sformatf("delete of flow %0d at position %0d of bucket %0d", id, position + 1,
                         bucket);
      end
      2: begin
        for (int i = 0; i < 8; i++) begin
          int unsigned r;
          r = $urandom_range(model.rules.size() - 1, 0);
          if (i < 2) model.rules[r].exclusive = !model.rules[r].exclusive;
          model.rules[r].action = random_action(focus.egress, !model.rules[r].exclusive);
        end
        tables.load_filter(1'b0);
        switch_id = TBL_GFILTER_SWAP;
        switch_addr = 0;
        switch_word = '0;
        what = "filter bank swap";
      end
      default: begin
        int unsigned group;
        int unsigned block;
        mzp_mc_copy_t list[$];
        group = (focus.in_table && model.flows[focus.id].action.kind == ACT_MCAST &&
                 model.lists.exists(model.flows[focus.id].action.arg)) ?
            model.flows[focus.id].action.arg : random_group();
        block = free_blocks.pop_front();
        for (int k = 0; k < $urandom_range(16, 1); k++) begin
          mzp_mc_copy_t copy;
          copy.out_if = IF_W'(any_if());
          copy.qid = {2'(QK_VOQ), 14'(other_port() * 8 + $urandom_range(7, 0))};
          list.push_back(copy);
        end
        released_block = model.group_block[group];
        model.lists[group] = list;
        model.group_block[group] = block;
        tables.write_list(block, list);
        switch_id = TBL_MC_GROUPS;
        switch_addr = group;
        switch_word = '0;
        switch_word[15:0] = 16'(block);
        switch_word[20:16] = 5'(list.size());
        what = $sformatf("list swap of group %0d to block %0d", group, block);
      end
    endcase

    // New answers, then the burst with the switching write inside it
    changed = 0;
    foreach (packets[i]) begin
      mzp_class_expect exp;
      exp = model.predict(packets[i], inputs[i]);
      if (signature(exp) != signature(old_answer[i])) begin
        exp.alternative = old_answer[i].copies;
        exp.alternative_outcome = old_answer[i].outcome;
        exp.has_alternative = 1'b1;
        changed++;
      end
      csb.add_copies(exp);
      offer(burst_flows[i], packets[i]);
    end
    env.note($sformatf("step %0d: %s, %0d of %0d packets may see either answer", step, what,
                       changed, packets.size()));
    wait_cycles($urandom_range(1500, 200));
    if (switch_id == TBL_GFILTER_SWAP) tables.swap_banks();
    else tables.window_write(switch_id, switch_addr, switch_word);

    // Wait for the burst, then the barrier before anything freed is reused
    while (!(env.line_in.idle() && env.fabric.idle())) @(posedge env.ctl.clk);
    barrier(what);
    if (released_id != '1) free_ids.push_front(released_id);
    if (released_block != '1) free_blocks.push_front(released_block);
  endtask

  // Inserts, deletes, bank swaps and list swaps under traffic
  task updates();
    int unsigned free_ids[$];
    int unsigned free_blocks[$];
    mcast_pct = 8;
    setup(env.cfg.num_flows / 2, 16);
    for (int id = env.cfg.num_flows / 2; id < env.cfg.num_flows; id++) free_ids.push_back(id);
    for (int b = next_block; b < 2 * env.cfg.num_mc_groups; b++) free_blocks.push_back(b);
    for (int step = 0; step < 16; step++) update_step(step, free_ids, free_blocks);
    finish_traffic("updates");
    check_rest();
  endtask
endclass
