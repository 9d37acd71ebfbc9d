// Classification and replication model

typedef enum {
  INPUT_ANY,
  INPUT_LINE,
  INPUT_FABRIC,
  INPUT_PROC
} class_input_e;

typedef enum {
  DIR_INGRESS,
  DIR_EGRESS,
  DIR_EITHER
} class_dir_e;

typedef struct {
  mzp_flow_key_t key;
  bit egress;
  mzp_action_t action;
} class_flow_t;

typedef struct {
  bit v6;
  logic [127:0] src_lo;
  logic [127:0] src_hi;
  logic [127:0] dst_lo;
  logic [127:0] dst_hi;
  int unsigned sport_lo;
  int unsigned sport_hi;
  int unsigned dport_lo;
  int unsigned dport_hi;
  int proto;
  class_input_e input_kind;
  int input_value;
  class_dir_e direction;
  bit exclusive;
  mzp_action_t action;
} class_rule_t;

// Where one packet came from, as the classifiers see it
typedef struct {
  bit egress;
  mzp_src_e src;
  int unsigned in_port;
  int unsigned in_if;
  int unsigned ih_out_port;
  int unsigned ih_out_if;
  int unsigned ih_cls;
  string origin;
} class_input_t;

// One expected copy
class mzp_class_copy;
  dest_e dest;
  int unsigned port;
  mzp_qkind_e kind;
  int unsigned qindex;
  mzp_flags_t flags;
  int unsigned cls;
  bit check_cls;
  int unsigned flow_id;
  int unsigned out_port;
  int unsigned out_if;
  bit optional;
  bit ordered;
  string order;

  function string describe();
    return $sformatf("queue %0d.%0d flags %05b", kind, qindex, flags);
  endfunction
endclass

// Every copy that one packet may leave as; alternatives hold the old and new answers of an update
class mzp_class_expect;
  mzp_packet pkt;
  string outcome;
  mzp_class_copy copies[$];
  mzp_class_copy alternative[$];
  bit has_alternative;
  string alternative_outcome;
endclass

class mzp_class_model;
  mzp_cfg_t cfg;
  mzp_ref_model base;

  // Flow dictionary and the chains that software builds from it
  class_flow_t flows[int unsigned];
  int unsigned flow_of_key[logic [297:0]];
  int unsigned chains[int unsigned][$];

  // Rules by number, multicast groups and their lists
  class_rule_t rules[$];
  int unsigned group_block[int unsigned];
  mzp_mc_copy_t lists[int unsigned][$];

  // Words made uncorrectable
  bit bad_entry[int unsigned];
  bit bad_block[int unsigned];
  bit bad_filter_all;

  // Counters that the units keep
  int unsigned exact_lookups;
  int unsigned exact_hits;
  int unsigned exact_misses;
  int unsigned walk_limits;
  int unsigned exact_errors;
  int unsigned gf_lookups;
  int unsigned gf_excl;
  int unsigned gf_mon;
  int unsigned gf_errors;
  int unsigned outcomes[string];
  longint unsigned flow_packets[int unsigned];
  longint unsigned flow_bytes[int unsigned];

  function new(mzp_cfg_t cfg, mzp_ref_model base);
    this.cfg = cfg;
    this.base = base;
    bad_filter_all = 1'b0;
    clear_counts();
  endfunction

  function void clear_counts();
    exact_lookups = 0;
    exact_hits = 0;
    exact_misses = 0;
    walk_limits = 0;
    exact_errors = 0;
    gf_lookups = 0;
    gf_excl = 0;
    gf_mon = 0;
    gf_errors = 0;
    outcomes.delete();
  endfunction

  function void count(string name);
    outcomes[name] = outcomes.exists(name) ? outcomes[name] + 1 : 1;
  endfunction

  function int unsigned counted(string name);
    return outcomes.exists(name) ? outcomes[name] : 0;
  endfunction

  // Flow key and CRC of a datagram, as the parser forms them
  function mzp_flow_key_t key_of(mzp_packet pkt);
    mzp_flow_key_t key;
    ip_info_t ip;
    ip = pkt.info();
    key = '0;
    key.v6 = (ip.version == 6);
    key.src_addr = ip.src;
    key.dst_addr = ip.dst;
    key.proto = 8'(ip.proto);
    if (ip.ports_valid) begin
      key.src_l4 = 16'(ip.sport);
      key.dst_l4 = 16'(ip.dport);
    end
    return key;
  endfunction

  function int unsigned bucket_of(mzp_packet pkt);
    return crc32(pkt.flow_key()) & (2 * cfg.num_flows - 1);
  endfunction

  // Add a flow at the tail of its chain; software links it at the head, so chains are kept
  // head first
  function void add_flow(int unsigned id, mzp_flow_key_t key, bit egress, mzp_action_t action,
                         int unsigned bucket);
    class_flow_t flow;
    flow.key = key;
    flow.egress = egress;
    flow.action = action;
    flows[id] = flow;
    flow_of_key[{egress, key}] = id;
    chains[bucket].push_back(id);
    flow_packets[id] = 0;
    flow_bytes[id] = 0;
  endfunction

  // Software links a new entry at the head of its chain
  function void move_to_head(int unsigned id, int unsigned bucket);
    foreach (chains[bucket][i]) begin
      if (chains[bucket][i] == id) begin
        chains[bucket].delete(i);
        break;
      end
    end
    chains[bucket].push_front(id);
  endfunction

  function void remove_flow(int unsigned id, int unsigned bucket);
    foreach (chains[bucket][i]) begin
      if (chains[bucket][i] == id) begin
        chains[bucket].delete(i);
        break;
      end
    end
    flow_of_key.delete({flows[id].egress, flows[id].key});
    flows.delete(id);
  endfunction

  // Walk a chain as the specification describes, but over the dictionary's own list
  function void exact(mzp_flow_key_t key, bit egress, int unsigned bucket, int unsigned len,
                      output bit hit, output bit err, output int unsigned id);
    hit = 1'b0;
    err = 1'b0;
    id  = 0;
    exact_lookups++;
    if (chains.exists(bucket)) begin
      foreach (chains[bucket][i]) begin
        int unsigned entry;
        if (i >= 16) break;
        entry = chains[bucket][i];
        if (bad_entry.exists(entry)) begin
          err = 1'b1;
          break;
        end
        if (flows[entry].key == key && flows[entry].egress == egress) begin
          hit = 1'b1;
          id  = entry;
          break;
        end
      end
    end
    if (err) exact_errors++;
    else if (hit) begin
      exact_hits++;
      flow_packets[id]++;
      flow_bytes[id] += len;
    end else begin
      exact_misses++;
      if (walk_limited(key, egress, bucket)) walk_limits++;
    end
  endfunction

  // A walk that read 16 entries with the chain going on gives up
  function bit walk_limited(mzp_flow_key_t key, bit egress, int unsigned bucket);
    bit valid;
    if (!chains.exists(bucket) || chains[bucket].size() <= 16) return 1'b0;
    valid = 1'b0;
    foreach (chains[bucket][i]) if (flows[chains[bucket][i]].egress == egress) valid = 1'b1;
    return valid;
  endfunction

  // Linear scan of the rules, lowest number first
  function bit rule_matches(class_rule_t rule, mzp_flow_key_t key, class_input_t in);
    if (rule.v6 != key.v6) return 1'b0;
    if (key.src_addr < rule.src_lo || key.src_addr > rule.src_hi) return 1'b0;
    if (key.dst_addr < rule.dst_lo || key.dst_addr > rule.dst_hi) return 1'b0;
    if (key.src_l4 < rule.sport_lo || key.src_l4 > rule.sport_hi) return 1'b0;
    if (key.dst_l4 < rule.dport_lo || key.dst_l4 > rule.dport_hi) return 1'b0;
    if (rule.proto >= 0 && key.proto != rule.proto) return 1'b0;
    if (rule.direction == DIR_INGRESS && in.egress) return 1'b0;
    if (rule.direction == DIR_EGRESS && !in.egress) return 1'b0;
    case (rule.input_kind)
      INPUT_LINE:
      if (in.src != SRC_LINE || (rule.input_value >= 0 && in.in_if != rule.input_value))
        return 1'b0;
      INPUT_FABRIC:
      if (in.src != SRC_FABRIC || (rule.input_value >= 0 && in.in_port != rule.input_value))
        return 1'b0;
      INPUT_PROC: if (in.src != SRC_PROC) return 1'b0;
      default: ;
    endcase
    return 1'b1;
  endfunction

  function void filter(mzp_flow_key_t key, class_input_t in, output int excl, output int mon,
                       output bit err);
    excl = -1;
    mon  = -1;
    err  = bad_filter_all;
    gf_lookups++;
    if (err) begin
      gf_errors++;
      return;
    end
    foreach (rules[r]) begin
      if (!rule_matches(rules[r], key, in)) continue;
      if (rules[r].exclusive && excl < 0) excl = r;
      if (!rules[r].exclusive && mon < 0) mon = r;
    end
    if (excl >= 0) gf_excl++;
    if (mon >= 0) gf_mon++;
  endfunction

  // Whether a packet meets a monitor rule with a copy, without counting the lookup
  function bit monitored(mzp_flow_key_t key, class_input_t in);
    foreach (rules[r]) begin
      if (rules[r].exclusive || !rule_matches(rules[r], key, in)) continue;
      return rules[r].action.kind == ACT_QUEUE || rules[r].action.kind == ACT_PROC;
    end
    return 1'b0;
  endfunction

  // One copy for a queue
  function mzp_class_copy queue_copy(mzp_packet pkt, int unsigned kind, int unsigned index,
                                     int unsigned out_port, int unsigned out_if, int unsigned cls,
                                     int unsigned flow_id, class_input_t in);
    mzp_class_copy copy;
    copy = new();
    copy.kind = mzp_qkind_e'(kind);
    copy.qindex = index;
    copy.flags = '0;
    copy.flow_id = flow_id;
    copy.out_port = out_port;
    copy.out_if = out_if;
    copy.cls = cls;
    copy.check_cls = 1'b1;
    copy.optional = 1'b0;
    copy.ordered = 1'b0;
    case (kind)
      QK_VOQ: begin
        copy.dest = DEST_FABRIC;
        copy.port = index / 8;
        copy.out_port = index / 8;
        copy.cls = index % 8;
      end
      QK_BE: begin
        copy.dest = DEST_LINE;
        copy.port = index / 4;
        copy.out_if = index / 4;
      end
      QK_PROC: begin
        copy.dest = DEST_PROC;
        copy.port = index;
        copy.flags.cpu = 1'b1;
      end
      default: begin
        copy.dest = DEST_DROP;
      end
    endcase
    copy.order = $sformatf("%0d.%0d from %s:%s", kind, index, in.origin, pkt.key_string());
    return copy;
  endfunction

  // Every copy of one classified packet, and the counters it moves
  function mzp_class_expect predict(mzp_packet pkt, class_input_t in);
    mzp_class_expect exp;
    mzp_flow_key_t key;
    mzp_action_t action;
    mzp_action_t mon_action;
    mzp_route_result_t route;
    logic [34:0] result;
    ip_info_t ip;
    bit route_hit;
    bit exact_hit;
    bit exact_err;
    bit filter_err;
    bit have_action;
    bit exception;
    int unsigned flow_id;
    int excl;
    int mon;
    int unsigned cls;
    int unsigned out_port;
    int unsigned out_if;
    int unsigned group;
    exp = new();
    exp.pkt = pkt;
    key = key_of(pkt);
    ip = pkt.info();

    // Answers of the three engines
    route_hit = 1'b0;
    route = '0;
    if (!in.egress) begin
      base.lookups++;
      route_hit = base.lookup(ip.dst, ip.version == 6, result);
      if (route_hit) begin
        base.hits++;
        route = mzp_route_result_t'(result);
      end else base.misses++;
    end
    exact(key, in.egress, bucket_of(pkt), pkt.size(), exact_hit, exact_err, flow_id);
    filter(key, in, excl, mon, filter_err);
    if (!in.egress) cls = (route_hit && route.cls_valid) ? int'(route.cls) : base.class_map[ip.dscp];
    else cls = in.ih_cls;
    out_port = route_hit ? int'(route.out_port) : in.ih_out_port;
    out_if = route_hit ? int'(route.out_if) : in.ih_out_if;

    // Exact match against the best exclusive rule, a tie to the exact match
    have_action = 1'b0;
    action = '0;
    if (exact_hit) begin
      action = flows[flow_id].action;
      have_action = 1'b1;
    end
    if (excl >= 0 && (!exact_hit || rules[excl].action.prio > action.prio)) begin
      action = rules[excl].action;
      have_action = 1'b1;
    end
    if (!exact_hit) flow_id = 0;
    exception = exact_err || filter_err;
    group = action.arg[MCG_W-1:0];
    if (!exception && have_action && action.kind == ACT_MCAST) begin
      if (group >= cfg.num_mc_groups) exception = 1'b1;
      else if (lists.exists(group) && lists[group].size() > 0 &&
               bad_block.exists(group_block[group])) begin
        exception = 1'b1;
        count("list-error");
      end
    end

    if (exception) begin
      exp.outcome = "exception";
      if (base.exception_to_proc) begin
        mzp_class_copy copy;
        copy = queue_copy(pkt, QK_PROC, 0, in.ih_out_port, in.ih_out_if, cls, 0, in);
        copy.flags.exc = 1'b1;
        copy.check_cls = 1'b0;
        exp.copies.push_back(copy);
        count("proc-exception");
      end else count("drop-exception");
      return exp;
    end
    if (have_action && action.cls_valid) cls = action.cls;

    // The packet's own copies
    if (!have_action || action.kind == ACT_FORWARD) begin
      if (in.egress) begin
        exp.outcome = "be";
        exp.copies.push_back(queue_copy(pkt, QK_BE, in.ih_out_if * 4 + pkt.flow_hash() % 4,
                                        out_port, out_if, cls, flow_id, in));
        count("be");
      end else if (!route_hit) begin
        exp.outcome = "noroute";
        if (base.noroute_to_proc) begin
          exp.copies.push_back(queue_copy(pkt, QK_PROC, 0, out_port, out_if, cls, flow_id, in));
          count("proc-noroute");
        end else count("drop-noroute");
      end else if (route.action == RT_FORWARD) begin
        exp.outcome = "voq";
        exp.copies.push_back(queue_copy(pkt, QK_VOQ, route.out_port * 8 + cls, out_port, out_if,
                                        cls, flow_id, in));
        count("voq");
      end else if (route.action == RT_PROC) begin
        exp.outcome = "proc-route";
        exp.copies.push_back(queue_copy(pkt, QK_PROC, 0, out_port, out_if, cls, flow_id, in));
        count("proc-route");
      end else begin
        exp.outcome = "drop-route";
        count("drop-route");
      end
    end else begin
      case (action.kind)
        ACT_QUEUE: begin
          exp.outcome = "queue";
          exp.copies.push_back(queue_copy(pkt, action.arg[15:14], action.arg[13:0], out_port,
                                          out_if, cls, flow_id, in));
          count("queue");
        end
        ACT_PROC: begin
          exp.outcome = "proc";
          exp.copies.push_back(queue_copy(pkt, QK_PROC, action.arg[5:0], out_port, out_if, cls,
                                          flow_id, in));
          count("proc");
        end
        ACT_MCAST: begin
          exp.outcome = "mcast";
          if (lists.exists(group)) begin
            foreach (lists[group][k]) begin
              mzp_class_copy copy;
              copy = queue_copy(pkt, lists[group][k].qid[15:14], lists[group][k].qid[13:0],
                                out_port, lists[group][k].out_if, cls, flow_id, in);
              copy.out_if = lists[group][k].out_if;
              copy.flags.mc = 1'b1;
              exp.copies.push_back(copy);
            end
          end
          count("mcast");
        end
        default: begin
          exp.outcome = "drop";
          count("drop");
        end
      endcase
    end

    // Monitor copy last, unless the list already gave 16
    if (mon >= 0) begin
      mzp_class_copy copy;
      mon_action = rules[mon].action;
      if (mon_action.kind == ACT_QUEUE || mon_action.kind == ACT_PROC) begin
        if (exp.copies.size() >= MAX_COPIES) begin
          count("mon-skip");
        end else begin
          if (mon_action.kind == ACT_QUEUE) begin
            copy = queue_copy(pkt, mon_action.arg[15:14], mon_action.arg[13:0], out_port, out_if,
                              mon_action.cls_valid ? mon_action.cls : cls, flow_id, in);
          end else begin
            copy = queue_copy(pkt, QK_PROC, mon_action.arg[5:0], out_port, out_if,
                              mon_action.cls_valid ? mon_action.cls : cls, flow_id, in);
          end
          copy.flags.mon = 1'b1;
          exp.copies.push_back(copy);
          count("mon");
        end
      end
    end
    return exp;
  endfunction
endclass
