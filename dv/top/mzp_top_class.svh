// Classification and replication tests of the top level

// Scoreboard of packets that leave as several copies
class mzp_class_sb extends mzp_fab_sink;
  mzp_top_env env;
  mzp_class_expect expected[int unsigned];
  int unsigned order[string][$];
  int unsigned seen[dest_e];
  int unsigned copies_seen;
  int unsigned copies_expected;
  int unsigned optional_lost;
  int unsigned errors;
  string first_error;
  longint unsigned last_progress;

  function new(mzp_top_env env);
    this.env = env;
    errors = 0;
    copies_seen = 0;
    copies_expected = 0;
    optional_lost = 0;
    last_progress = 0;
  endfunction

  function void error(string text);
    env.fail({"scoreboard: ", text});
    errors++;
  endfunction

  virtual function void fabric_error(string text);
    error({"fabric: ", text});
  endfunction

  function void add(mzp_class_expect exp);
    if (expected.exists(exp.pkt.id)) error($sformatf("packet %0d predicted twice", exp.pkt.id));
    if (exp.copies.size() == 0 && !exp.has_alternative) return;
    expected[exp.pkt.id] = exp;
    copies_expected += exp.copies.size();
    if (!exp.has_alternative) foreach (exp.copies[i]) order[exp.copies[i].order].push_back(exp.pkt.id);
  endfunction

  function int unsigned outstanding();
    int unsigned total;
    total = 0;
    foreach (expected[id]) total += expected[id].copies.size();
    return total;
  endfunction

  // Pick the copy that this departure is, from the packet's current answer or its alternative
  function int find_copy(mzp_class_copy copies[$], dest_e dest, int unsigned port, bit has_ih,
                         mzp_ih_t ih);
    foreach (copies[i]) begin
      if (copies[i].dest != dest || copies[i].port != port) continue;
      if (has_ih && (ih.qkind != copies[i].kind || ih.qindex != copies[i].qindex)) continue;
      return i;
    end
    return -1;
  endfunction

  function void observe(dest_e dest, int unsigned port, mzp_packet pkt, bit has_ih, mzp_ih_t ih,
                        bit bad, longint unsigned cycle);
    int unsigned id;
    int pick;
    mzp_class_expect exp;
    mzp_class_copy copy;
    id = pkt.read_stamp();
    last_progress = cycle;
    copies_seen++;
    seen[dest] = seen.exists(dest) ? seen[dest] + 1 : 1;
    if (!expected.exists(id)) begin
      error($sformatf("unexpected copy on %0d port %0d (stamp %0d, %0d bytes, queue %0d.%0d)", dest,
                      port, id, pkt.size(), ih.qkind, ih.qindex));
      return;
    end
    exp  = expected[id];
    pick = find_copy(exp.copies, dest, port, has_ih, ih);
    if (pick < 0 && exp.has_alternative) begin
      pick = find_copy(exp.alternative, dest, port, has_ih, ih);
      if (pick >= 0) begin
        exp.copies = exp.alternative;
        exp.outcome = exp.alternative_outcome;
      end
    end
    exp.has_alternative = 1'b0;
    if (pick < 0) begin
      error($sformatf("%s (%s) left on %0d port %0d queue %0d.%0d, not one of its %0d copies",
                      exp.pkt.describe(), exp.outcome, dest, port, ih.qkind, ih.qindex,
                      exp.copies.size()));
      return;
    end
    copy = exp.copies[pick];
    exp.copies.delete(pick);
    if (exp.copies.size() == 0) expected.delete(id);
    if (pkt.data != exp.pkt.data) error($sformatf("%s left with different bytes", exp.pkt.describe()));
    if (bad) error($sformatf("%s left marked bad", exp.pkt.describe()));
    if (has_ih) check_ih(exp, copy, ih);

    // Order within the flow and queue
    if (order.exists(copy.order) && order[copy.order].size() > 0) begin
      if (order[copy.order][0] != id) begin
        error($sformatf("%s left out of order in %s (head is packet %0d)", exp.pkt.describe(),
                        copy.order, order[copy.order][0]));
        foreach (order[copy.order][i]) begin
          if (order[copy.order][i] == id) begin
            order[copy.order].delete(i);
            break;
          end
        end
      end else void'(order[copy.order].pop_front());
    end
  endfunction

  function void check_ih(mzp_class_expect exp, mzp_class_copy copy, mzp_ih_t ih);
    if (ih.flags != copy.flags || ih.flow_id != copy.flow_id ||
        (copy.check_cls && ih.cls != copy.cls) ||
        (copy.kind == QK_VOQ && ih.out_port != copy.out_port)) begin
      error($sformatf(
            "%s (%s) %s: IH flags %05b flow %0d class %0d port %0d, expected flags %05b flow %0d class %0d port %0d",
            exp.pkt.describe(), exp.outcome, copy.describe(), ih.flags, ih.flow_id, ih.cls,
            ih.out_port, copy.flags, copy.flow_id, copy.cls, copy.out_port));
    end
  endfunction

  virtual function void take_cell_packet(int unsigned dst, mzp_ih_t ih, mzp_packet pkt, bit bad,
                                         longint unsigned cycle);
    observe(DEST_FABRIC, dst, pkt, 1'b1, ih, bad, cycle);
  endfunction

  // Report what never came, apart from copies that may be lost
  function void final_check();
    int unsigned shown;
    int unsigned missing;
    shown   = 0;
    missing = 0;
    foreach (expected[id]) begin
      foreach (expected[id].copies[i]) begin
        if (expected[id].copies[i].dest == DEST_DROP) begin
          optional_lost++;
          continue;
        end
        missing++;
        if (shown++ < 8) begin
          error($sformatf("%s (%s) never left as %s", expected[id].pkt.describe(),
                          expected[id].outcome, expected[id].copies[i].describe()));
        end
      end
    end
    if (missing != 0) error($sformatf("%0d predicted copies missing", missing));
  endfunction
endclass

class mzp_class_line_sink extends mzp_pkt_sink;
  mzp_class_sb sb;
  function new(mzp_class_sb sb);
    this.sb = sb;
  endfunction
  virtual function void take(mzp_packet pkt, bit tuser, longint unsigned cycle);
    sb.observe(DEST_LINE, pkt.out_if, pkt, 1'b0, '0, tuser, cycle);
  endfunction
endclass

class mzp_class_proc_sink extends mzp_pkt_sink;
  mzp_class_sb sb;
  mzp_proc_sink credits;
  function new(mzp_class_sb sb, mzp_proc_sink credits);
    this.sb = sb;
    this.credits = credits;
  endfunction
  virtual function void take(mzp_packet pkt, bit tuser, longint unsigned cycle);
    mzp_ih_t ih;
    logic [127:0] bits;
    mzp_packet datagram;
    if (pkt.size() < IH_BYTES) begin
      sb.error($sformatf("processor packet of %0d bytes has no IH", pkt.size()));
      return;
    end
    for (int i = 0; i < IH_BYTES; i++) bits[8*i+:8] = pkt.data[i];
    ih = bits;
    datagram = new();
    for (int i = IH_BYTES; i < pkt.size(); i++) datagram.data.push_back(pkt.data[i]);
    credits.credits_due.push_back(ih.qindex);
    sb.observe(DEST_PROC, ih.qindex, datagram, 1'b1, ih, tuser, cycle);
  endfunction
endclass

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
  localparam int unsigned REST_POOL_CHUNKS = 16;

  mzp_class_model cmodel;
  mzp_class_tables tables;
  mzp_class_sb csb;
  class_traffic_flow_t pool[$];
  int unsigned table_flows;
  int unsigned next_block;
  int unsigned mcast_pct;
  int unsigned max_copies;
  int unsigned blocked_voq;
  bit narrow_monitors;

  function new(mzp_top_env env);
    super.new(env);
    cmodel = new(env.cfg, env.model);
    tables = new(env, cmodel);
    csb = new(env);
    next_block = 0;
    mcast_pct = 0;
    max_copies = 16;
    blocked_voq = '1;
    narrow_monitors = 1'b1;
  endfunction

  task run(string name);
    if (!env.unicast_path_built() || !env.has("linesched") || !env.has("exact") ||
        !env.has("gfilter")) begin
      env.fail("the classifiers and the unicast path are not built in the top");
      return;
    end
    case (name)
      "mixed": mixed(env.cfg.num_flows, 3000, 1'b0);
      "mcast": mcast();
      "discard16": discard16();
      "counters": counters();
      "updates": updates();
      "ecc": ecc();
      "header_rate": header_rate();
      "build": mixed(table_size(), 600, 1'b1);
      default: env.fail($sformatf("unknown classification test %s", name));
    endcase
  endtask

  // Flows loaded at the other builds: the whole table up to 2,048 flows, and a part of it above
  function int unsigned table_size();
    return (env.cfg.num_flows > 2048) ? 1024 : env.cfg.num_flows;
  endfunction

  // Route the output ports to the classification scoreboard
  function void attach();
    mzp_class_line_sink line_sink;
    mzp_class_proc_sink proc_sink;
    line_sink = new(csb);
    proc_sink = new(csb, env.proc_adapter);
    env.line_out.sink = line_sink;
    env.proc_out.sink = proc_sink;
    env.fabric.sink = csb;
  endfunction

  // Random actions of flows and rules
  function mzp_action_t random_action(bit egress, bit monitor);
    mzp_action_t action;
    int unsigned pick;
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
    if (pick < mcast_pct && cmodel.lists.num() > 0) begin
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
    foreach (cmodel.lists[g]) groups.push_back(g);
    return groups[$urandom_range(groups.size()-1, 0)];
  endfunction

  // Multicast groups of VOQ copies, with a few best-effort copies
  function void make_groups(int unsigned count);
    for (int g = 0; g < count; g++) begin
      int unsigned copies;
      copies = (g == 0) ? 16 : (g == 1) ? 0 : $urandom_range(max_copies, 1);
      cmodel.lists[g] = {};
      for (int k = 0; k < copies; k++) begin
        mzp_mc_copy_t copy;
        copy.out_if = IF_W'(any_if());
        if ($urandom_range(9, 0) == 0) copy.qid = {2'(QK_BE), 14'(copy.out_if * 4 + k % 4)};
        else copy.qid = {2'(QK_VOQ), 14'(other_port() * 8 + $urandom_range(7, 0))};
        cmodel.lists[g].push_back(copy);
      end
      cmodel.group_block[g] = next_block++;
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
      bucket = cmodel.bucket_of(flow.base);
      colliding_ports(flow.base, bucket, chain_lengths[c], ports);
      foreach (ports[i]) begin
        class_traffic_flow_t member;
        if (id >= count) break;
        member = flow;
        member.base = flow.base.copy();
        member.base.put16(member.base.info().hdr_len, ports[i]);
        if (cmodel.bucket_of(member.base) != bucket) begin
          env.fail($sformatf("source port %0d does not hash to bucket %0d", ports[i], bucket));
          continue;
        end
        add_table_flow(member, id++, bucket);
      end
    end
    while (id < count) begin
      class_traffic_flow_t flow;
      flow = new_flow($urandom_range(1, 0), 128);
      if (cmodel.flow_of_key.exists({flow.egress, cmodel.key_of(flow.base)})) continue;
      add_table_flow(flow, id++, cmodel.bucket_of(flow.base));
    end
    env.note($sformatf("%0d flows in %0d buckets, longest chain %0d", cmodel.flows.num(),
                       cmodel.chains.num(), chain_lengths[1]));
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

  function void add_table_flow(class_traffic_flow_t flow, int unsigned id, int unsigned bucket);
    flow.id = id;
    flow.in_table = 1'b1;
    cmodel.add_flow(id, cmodel.key_of(flow.base), flow.egress, random_action(flow.egress, 1'b0),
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
      key = cmodel.key_of(flow.base);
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
      cmodel.rules.push_back(rule);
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
    attach();
    env.proc_credits();
    if (groups > 0) make_groups(groups);
    make_flows(flows);
    table_flows = flows;

    // Flows that the table does not hold
    for (int i = 0; i < flows / 4 + 8; i++) pool.push_back(new_flow($urandom_range(1, 0), 128));
    make_rules(env.cfg.num_rules);
    tables.load_groups();
    tables.load_exact();
    tables.load_filter();
    env.note($sformatf("%0d window writes, %.1f cycles each", tables.writes,
                       real'(tables.write_cycles) / real'(tables.writes)));
  endtask

  // One packet of a flow at a size, predicted and offered
  function void send_flow(class_traffic_flow_t flow, int unsigned size);
    mzp_packet pkt;
    class_input_t in;
    mzp_class_expect exp;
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
    exp = cmodel.predict(pkt, in);
    foreach (exp.copies[i]) if (exp.copies[i].qindex == blocked_voq) exp.copies[i].dest = DEST_DROP;
    csb.add(exp);
    if (flow.egress) env.fabric.send(flow.in_port, flow.cls, fabric_ih(flow.in_port, flow.cls,
                                                                      flow.out_if, pkt.size()), pkt);
    else env.line_in.send(pkt);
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
      send_flow(ingress[$urandom_range(ingress.size()-1, 0)], random_size(sizes));
      send_flow(egress[$urandom_range(egress.size()-1, 0)], random_size(sizes));
    end
  endfunction

  // Wait for every copy, then compare the counters of the units with the model
  task finish_traffic(string what, int unsigned limit = 200000);
    longint unsigned start;
    start = env.cycle;
    if (env.watchdog < env.cycle + limit + 20000) env.watchdog = env.cycle + limit + 20000;
    while (!(csb.outstanding() == csb.optional_lost && env.line_in.idle() && env.fabric.idle() &&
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
    expect_reg("exact", "LOOKUP_COUNT", cmodel.exact_lookups);
    expect_reg("exact", "HIT_COUNT", cmodel.exact_hits);
    expect_reg("exact", "MISS_COUNT", cmodel.exact_misses);
    expect_reg("exact", "WALK_LIMIT_COUNT", cmodel.walk_limits);
    expect_reg("exact", "EXCEPTION_COUNT", cmodel.exact_errors);
    expect_reg("gfilter", "LOOKUP_COUNT", cmodel.gf_lookups);
    expect_reg("gfilter", "EXCL_HIT_COUNT", cmodel.gf_excl);
    expect_reg("gfilter", "MON_HIT_COUNT", cmodel.gf_mon);
    expect_reg("gfilter", "ERROR_COUNT", cmodel.gf_errors);
    expect_reg("resolve", "VOQ_COUNT", cmodel.counted("voq"));
    expect_reg("resolve", "BE_COUNT", cmodel.counted("be"));
    expect_reg("resolve", "QUEUE_ACTION_COUNT", cmodel.counted("queue"));
    expect_reg("resolve", "PROC_ACTION_COUNT", cmodel.counted("proc"));
    expect_reg("resolve", "DROP_ACTION_COUNT", cmodel.counted("drop"));
    expect_reg("resolve", "MCAST_COUNT", cmodel.counted("mcast"));
    expect_reg("resolve", "MON_COUNT", cmodel.counted("mon"));
    expect_reg("resolve", "MON_SKIP_COUNT", cmodel.counted("mon-skip"));
    expect_reg("resolve", "PROC_EXCEPTION_COUNT", cmodel.counted("proc-exception"));
    expect_reg("resolve", "DROP_EXCEPTION_COUNT", cmodel.counted("drop-exception"));
    expect_reg("resolve", "LIST_ERR_COUNT", cmodel.counted("list-error"));
    expect_reg("resolve", "PROC_NOROUTE_COUNT", cmodel.counted("proc-noroute"));
    expect_reg("resolve", "DROP_NOROUTE_COUNT", cmodel.counted("drop-noroute"));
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
    env.expect_eq(free0 + free1, env.cfg.num_chunks - REST_POOL_CHUNKS,
                  "free chunks of both channels at rest");
    expect_reg("bufmgr", "CHAINED", REST_POOL_CHUNKS);
    expect_reg("bufmgr", "LEAKED", 0);
    expect_reg("bufmgr", "UNDERFLOWS", 0);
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
  task mixed(int unsigned flows, int unsigned count, bit short_run);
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
    mcast_pct = 8;
    setup(256, 64);
    env.note("offering multicast and monitored traffic at line rate");
    traffic(1500, sizes);
    finish_traffic("multicast");
    report_rates("multicast");
    check_class_counters();
    check_rest();
  endtask

  task discard16();
    env.fail("not written");
  endtask

  task counters();
    env.fail("not written");
  endtask

  task updates();
    env.fail("not written");
  endtask

  task ecc();
    env.fail("not written");
  endtask

  task header_rate();
    env.fail("not written");
  endtask
endclass
