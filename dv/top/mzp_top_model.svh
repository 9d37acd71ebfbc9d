// Transaction-level reference model of the top level

typedef class mzp_stats_model;
typedef class mzp_scfq_model;
typedef class mzp_proc_window_model;

typedef struct {
  logic [127:0] addr;
  int unsigned len;
  bit v6;
  logic [34:0] result;
} route_t;

typedef enum {
  DEST_DROP,
  DEST_FABRIC,
  DEST_LINE,
  DEST_PROC
} dest_e;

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

// One predicted departure
class mzp_expect;
  mzp_packet pkt;
  dest_e dest;
  string reason;
  int unsigned port;
  mzp_ih_t ih;
  bit check_ih;
  bit may_be_bad;
  bit bad;
  string flow;
endclass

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
  bit full_ih;
  bit check_all_ih;
  mzp_ih_t ih;
  bit bad;
  bit may_be_bad;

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

// Route table images in the layout of the route lookup unit
class mzp_route_builder;
  int unsigned node_words;
  logic [33:0] root[2][int unsigned];
  logic [63:0] bank[6][int unsigned];
  logic [34:0] result_mem[int unsigned];
  int unsigned bank_next[6];
  int unsigned result_next;
  logic [31:0] reads[$];

  function new(int unsigned node_words);
    this.node_words = node_words;
  endfunction

  function void clear();
    root[0].delete();
    root[1].delete();
    foreach (bank[i]) begin
      bank[i].delete();
      bank_next[i] = 0;
    end
    result_mem.delete();
    result_next = 0;
  endfunction

  function int unsigned alloc_result(logic [34:0] value);
    result_mem[result_next] = value;
    return result_next++;
  endfunction

  function logic [127:0] prefix_mask(int unsigned len);
    return (len == 0) ? '0 : ~((128'd1 << (128 - len)) - 1);
  endfunction

  // Build one node at a reserved address, then its children below it
  function void build_node(route_t routes[$], int unsigned level, int unsigned last_level,
                           int unsigned addr);
    int unsigned depth;
    logic [14:0] internal;
    logic [15:0] external;
    logic [63:0] word;
    int unsigned child_base;
    int unsigned result_base;
    route_t below[16][$];
    logic [34:0] internal_result[15];
    logic [34:0] full_result[16];
    int unsigned value;
    int unsigned rel;
    int unsigned bit_index;
    int unsigned n;

    depth = 12 + 4 * level;
    internal = '0;
    external = '0;
    foreach (routes[i]) begin
      value = int'((routes[i].addr >> (124 - depth)) & 128'hF);
      if (routes[i].len < depth + 4) begin
        rel = routes[i].len - depth;
        bit_index = (1 << rel) - 1 + (value >> (4 - rel));
        internal[bit_index] = 1'b1;
        internal_result[bit_index] = routes[i].result;
      end else if (level == last_level) begin
        external[value] = 1'b1;
        full_result[value] = routes[i].result;
      end else begin
        external[value] = 1'b1;
        below[value].push_back(routes[i]);
      end
    end

    // Allocate the result array, then the children as one contiguous block
    result_base = result_next;
    for (int j = 0; j < 15; j++) if (internal[j]) void'(alloc_result(internal_result[j]));
    if (level == last_level) begin
      child_base = result_next;
      for (int v = 0; v < 16; v++) if (external[v]) void'(alloc_result(full_result[v]));
    end else begin
      child_base = bank_next[(level+1)%6];
      bank_next[(level+1)%6] += $countones(external);
      n = 0;
      for (int v = 0; v < 16; v++) begin
        if (external[v]) begin
          build_node(below[v], level + 1, last_level, child_base + n);
          n++;
        end
      end
    end
    word = '0;
    word[14:0] = internal;
    word[30:15] = external;
    word[46:31] = 16'(child_base);
    word[62:47] = 16'(result_base);
    bank[level%6][addr] = word;
  endfunction

  // Turn a prefix list into the images
  function void build(route_t routes[$]);
    int unsigned root_len[2][int unsigned];
    route_t deep[2][int unsigned][$];
    int unsigned fam;
    int unsigned first;
    int unsigned count;
    int unsigned result_addr;
    int unsigned node_addr;
    logic [33:0] word;
    clear();
    foreach (routes[i]) begin
      fam = routes[i].v6;
      if (routes[i].len <= 12) begin
        first = int'(routes[i].addr[127:116]) & ~((1 << (12 - routes[i].len)) - 1);
        count = 1 << (12 - routes[i].len);
        result_addr = alloc_result(routes[i].result);
        for (int e = first; e < first + count; e++) begin
          if (!root_len[fam].exists(e) || root_len[fam][e] <= routes[i].len) begin
            root_len[fam][e] = routes[i].len;
            word = root[fam].exists(e) ? root[fam][e] : '0;
            word[32:17] = 16'(result_addr);
            word[33] = 1'b1;
            root[fam][e] = word;
          end
        end
      end else begin
        deep[fam][int'(routes[i].addr[127:116])].push_back(routes[i]);
      end
    end
    for (fam = 0; fam < 2; fam++) begin
      foreach (deep[fam][e]) begin
        node_addr = bank_next[0]++;
        build_node(deep[fam][e], 0, fam ? 28 : 4, node_addr);
        word = root[fam].exists(e) ? root[fam][e] : '0;
        word[15:0] = 16'(node_addr);
        word[16] = 1'b1;
        root[fam][e] = word;
      end
    end
  endfunction

  // Walk the images as the specification describes, for the model's self-check
  function bit walk(logic [127:0] addr, bit v6, output logic [34:0] result);
    logic [33:0] word;
    logic [63:0] node;
    int unsigned best;
    bit found;
    int unsigned last_level;
    int unsigned level;
    int unsigned node_addr;
    int unsigned value;
    int unsigned index;
    logic [14:0] internal;
    logic [15:0] external;
    last_level = v6 ? 28 : 4;
    reads.delete();
    reads.push_back(word_key(v6 ? 1 : 0, int'(addr[127:116])));
    word  = root[v6].exists(int'(addr[127:116])) ? root[v6][int'(addr[127:116])] : '0;
    found = word[33];
    best  = word[32:17];
    if (word[16]) begin
      node_addr = word[15:0];
      for (level = 0; level <= last_level; level++) begin
        reads.push_back(word_key(2 + level % 6, node_addr));
        node = bank[level%6].exists(node_addr) ? bank[level%6][node_addr] : '0;
        internal = node[14:0];
        external = node[30:15];
        value = int'((addr >> (112 - 4 * level)) & 128'hF);
        for (int r = 3; r >= 0; r--) begin
          index = (1 << r) - 1 + (value >> (4 - r));
          if (internal[index]) begin
            found = 1'b1;
            best  = node[62:47] + $countones(internal & ((15'd1 << index) - 1));
            break;
          end
        end
        if (!external[value]) break;
        if (level == last_level) begin
          found = 1'b1;
          best  = node[46:31] + $countones(external & ((16'd1 << value) - 1));
        end else begin
          node_addr = node[46:31] + $countones(external & ((16'd1 << value) - 1));
        end
      end
    end
    if (found) reads.push_back(word_key(8, best));
    result = found && result_mem.exists(best) ? result_mem[best] : '0;
    return found;
  endfunction

  // Route RAM offset and word address of one table read, as one key
  function logic [31:0] word_key(int unsigned ram, int unsigned addr);
    return (32'(ram) << 24) | 32'(addr & 24'hFF_FFFF);
  endfunction

  function int unsigned words_used();
    int unsigned total;
    total = result_next;
    foreach (bank_next[i]) total += bank_next[i];
    return total;
  endfunction
endclass

// Admission and best-effort push-out of the queue manager, for arrivals that the test spaces
// far enough apart that each push-out drop is carried out before the next arrival, and for
// queues that nothing dequeues while the model follows them. A class that the model limits
// must hold no queue that it does not follow.
class mzp_admission_model;
  int unsigned be_limit;
  int unsigned packet_limit[int unsigned];
  int unsigned queue_class[int unsigned];
  int unsigned class_limit[int unsigned];
  int unsigned queued[int unsigned][$];
  int unsigned chunks_of[int unsigned];
  int unsigned drop_queue[int unsigned];
  int unsigned discarded;
  int unsigned class_discarded;
  int unsigned pushed_out;

  function new();
    be_limit = '1;
    discarded = 0;
    class_discarded = 0;
    pushed_out = 0;
  endfunction

  function int unsigned class_of(int unsigned index);
    return queue_class.exists(index) ? queue_class[index] : 0;
  endfunction

  // Chunks of an admission class over the queues that the model follows
  function int unsigned class_chunks(int unsigned aclass);
    int unsigned total;
    total = 0;
    foreach (queued[index]) if (class_of(index) == aclass) total += chunks_in(index);
    return total;
  endfunction

  static function int unsigned chunks(int unsigned len);
    return (len + IH_BYTES + CHUNK_BYTES - 1) / CHUNK_BYTES;
  endfunction

  function int unsigned packets_in(int unsigned index);
    return queued.exists(index) ? queued[index].size() : 0;
  endfunction

  function int unsigned chunks_in(int unsigned index);
    int unsigned total;
    total = 0;
    if (queued.exists(index)) foreach (queued[index][i]) total += chunks_of[queued[index][i]];
    return total;
  endfunction

  // One arrival at best-effort queue index (interface * 4 + sub-queue). Returns 0 when it is
  // discarded, and sets pushed to the packet that its push-out drop removes, or -1.
  function bit arrive(int unsigned index, int unsigned id, int unsigned len, output int pushed);
    int unsigned line_if;
    int unsigned occupancy;
    int unsigned drop;
    pushed = -1;
    line_if = index / 4;

    // Packet limit, then the chunk limit of the admission class. The descriptor and chunk
    // reserves are not followed, so a test must keep far from them.
    if (packet_limit.exists(index) && packet_limit[index] != 0 &&
        packets_in(index) >= packet_limit[index]) begin
      discarded++;
      return 1'b0;
    end
    if (class_limit.exists(class_of(index)) &&
        class_chunks(class_of(index)) >= class_limit[class_of(index)]) begin
      class_discarded++;
      return 1'b0;
    end

    // Occupancy of the interface before the arrival, and the drop queue with its hysteresis
    occupancy = 0;
    for (int q = 0; q < 4; q++) occupancy += chunks_in(line_if * 4 + q);
    chunks_of[id] = chunks(len);
    queued[index].push_back(id);
    if (occupancy < be_limit) return 1'b1;
    if (!drop_queue.exists(line_if)) drop_queue[line_if] = 0;
    drop = drop_queue[line_if];
    begin
      bit shortest;
      int unsigned longest;
      int unsigned held_chunks[4];
      for (int q = 0; q < 4; q++) begin
        held_chunks[q] = chunks_in(line_if * 4 + q);
        if (line_if * 4 + q == index) held_chunks[q] -= chunks_of[id];
      end
      shortest = 1'b1;
      for (int q = 0; q < 4; q++) if (held_chunks[drop] > held_chunks[q]) shortest = 1'b0;
      if (shortest) begin
        longest = 0;
        for (int q = 1; q < 4; q++) if (held_chunks[q] > held_chunks[longest]) longest = q;
        drop = longest;
      end
    end
    drop_queue[line_if] = drop;

    // The drop takes the head of the drop queue as it is after the arrival
    if (packets_in(line_if * 4 + drop) > 0) begin
      pushed = queued[line_if*4+drop].pop_front();
      pushed_out++;
    end
    return 1'b1;
  endfunction
endclass

// Transaction-level model: route, flow and filter lookups, resolution and its copies, the
// queue and counter decisions, with the statistics and scheduler models as its parts
class mzp_top_model;
  mzp_cfg_t cfg;
  route_t routes[$];
  int unsigned class_map[64];
  bit noroute_to_proc;
  bit exception_to_proc;
  int unsigned port_id;

  // Route table words with injected errors, keyed as the builder keys its reads
  mzp_route_builder builder;
  bit uncorrectable[logic [31:0]];
  bit correctable[logic [31:0]];
  int unsigned error_reads[logic [31:0]];
  int unsigned lookups;
  int unsigned hits;
  int unsigned misses;
  int unsigned exceptions;
  int unsigned corrected_reads;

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

  // Parts that model the statistics engine and the schedulers
  mzp_stats_model stats;
  mzp_scfq_model line_scfq[int unsigned];
  mzp_proc_window_model proc_windows[int unsigned];

  // Cover points of the test plan
  covergroup cg_top_model_drop with function sample (int reason);
    cp_reason: coverpoint reason {
      bins abort = {0};
      bins over_length = {1};
      bins header = {2};
      bins truncated = {3};
      bins length = {4};
      bins timeout = {5};
      bins fabric = {6};
      bins dram_write = {7};
      bins no_buffer = {8};
      bins no_route = {9};
      bins exception = {10};
      bins route = {11};
    }
  endgroup

  covergroup cg_top_model_enqueue with function sample (int kind);
    cp_kind: coverpoint kind {
      bins voq = {0};
      bins best_effort = {1};
      bins direct = {2};
      bins credit_event = {3};
      bins proc_no_route = {4};
      bins proc_exception = {5};
      bins proc_route = {6};
    }
  endgroup

  function new(mzp_cfg_t cfg);
    this.cfg = cfg;
    stats = new();
    bad_filter_all = 1'b0;
    clear_counts();
    cg_top_model_drop = new;
    cg_top_model_enqueue = new;
    for (int d = 0; d < 64; d++) class_map[d] = d / 8;
    noroute_to_proc = 1'b0;
    exception_to_proc = 1'b0;
    port_id = 0;
    builder = null;
    lookups = 0;
    hits = 0;
    misses = 0;
    exceptions = 0;
    corrected_reads = 0;
  endfunction

  // Answers already found, keyed by family and address, because flows repeat their destinations
  logic [35:0] answers[logic [128:0]];

  function void routes_changed();
    answers.delete();
  endfunction

  // Linear longest-prefix match
  function bit lookup(logic [127:0] addr, bit v6, output logic [34:0] result);
    int best;
    if (answers.exists({v6, addr})) begin
      result = answers[{v6, addr}][34:0];
      return answers[{v6, addr}][35];
    end
    best   = -1;
    result = '0;
    foreach (routes[i]) begin
      if (routes[i].v6 == v6 && (routes[i].len == 0 ||
          (addr >> (128 - routes[i].len)) == (routes[i].addr >> (128 - routes[i].len)))) begin
        if (best < 0 || routes[i].len >= routes[best].len) best = i;
      end
    end
    if (best >= 0) result = routes[best].result;
    answers[{v6, addr}] = {best >= 0, result};
    return best >= 0;
  endfunction

  // Walk the table images and note the words with errors that the walk reads
  function bit lookup_fails(logic [127:0] addr, bit v6);
    logic [34:0] unused;
    if (builder == null || (uncorrectable.num() == 0 && correctable.num() == 0)) return 1'b0;
    void'(builder.walk(addr, v6, unused));
    foreach (builder.reads[i]) begin
      if (uncorrectable.exists(builder.reads[i]) || correctable.exists(builder.reads[i])) begin
        error_reads[builder.reads[i]] = error_reads.exists(builder.reads[i]) ?
            error_reads[builder.reads[i]] + 1 : 1;
      end
      if (uncorrectable.exists(builder.reads[i])) return 1'b1;
      if (correctable.exists(builder.reads[i])) corrected_reads++;
    end
    return 1'b0;
  endfunction

  // Reassembly checks, in the order of the specification
  function string check(mzp_packet pkt);
    ip_info_t ip;
    if (pkt.abort) return "abort";
    if (pkt.size() > MAX_PKT_BYTES) return "over-length";
    ip = pkt.info();
    if (ip.version != 4 && ip.version != 6) return "header";
    if (ip.version == 4 && pkt.size() >= 1 && (pkt.data[0] & 8'h0F) < 5) return "header";
    if (ip.version == 4 && pkt.size() < 20) return "truncated";
    if (ip.version == 6 && pkt.size() < 40) return "truncated";
    if (pkt.size() < ip.ip_len) return "truncated";
    if (pkt.size() > ip.ip_len) return "length";
    if (ip.version == 4 && ip.hdr_len > pkt.size()) return "header";
    if (ip.version == 4 && !pkt.ipv4_checksum_ok()) return "header";
    return "";
  endfunction

  // Drops by the resolution stage carry its own counter names, the others the reason
  function string drop_name(string reason);
    case (reason)
      "noroute", "route", "exception": return {"drop-", reason};
      default: return reason;
    endcase
  endfunction

  function void count_drop(string reason);
    count(drop_name(reason));
    case (reason)
      "abort": cg_top_model_drop.sample(0);
      "over-length": cg_top_model_drop.sample(1);
      "header": cg_top_model_drop.sample(2);
      "truncated": cg_top_model_drop.sample(3);
      "length": cg_top_model_drop.sample(4);
      "timeout": cg_top_model_drop.sample(5);
      "fabric": cg_top_model_drop.sample(6);
      "write": cg_top_model_drop.sample(7);
      "nobuf": cg_top_model_drop.sample(8);
      "noroute": cg_top_model_drop.sample(9);
      "exception": cg_top_model_drop.sample(10);
      "route": cg_top_model_drop.sample(11);
      default: ;
    endcase
  endfunction

  function void count_enqueue(string kind);
    count(kind);
    case (kind)
      "voq": cg_top_model_enqueue.sample(0);
      "be": cg_top_model_enqueue.sample(1);
      "direct": cg_top_model_enqueue.sample(2);
      "credit-event": cg_top_model_enqueue.sample(3);
      "proc-noroute": cg_top_model_enqueue.sample(4);
      "proc-exception": cg_top_model_enqueue.sample(5);
      "proc-route": cg_top_model_enqueue.sample(6);
      default: ;
    endcase
  endfunction

  function int unsigned dropped(string reason);
    return counted(drop_name(reason));
  endfunction

  function int unsigned enqueued(string kind);
    return counted(kind);
  endfunction

  // Flow of a packet at one output, from one input: order holds only inside it
  function string flow_of(mzp_packet pkt, string where, string origin);
    return {where, " from ", origin, ":", pkt.key_string()};
  endfunction

  function string fabric_origin(int unsigned src, int unsigned cls);
    return $sformatf("fabric%0d.%0d", src, cls);
  endfunction

  // IH that output segmentation rebuilds for a fabric or processor copy
  function mzp_ih_t rebuilt_ih(mzp_packet pkt, mzp_src_e src, mzp_cmd_e cmd, int unsigned in_if,
                               int unsigned out_port, int unsigned out_if, int unsigned cls,
                               mzp_qkind_e kind, int unsigned qindex);
    mzp_ih_t ih;
    ih = '0;
    ih.len = LEN_W'(pkt.size());
    ih.src = src;
    ih.cmd = cmd;
    ih.in_if = IF_W'(in_if);
    ih.out_port = PORT_W'(out_port);
    ih.out_if = IF_W'(out_if);
    ih.cls = CLASS_W'(cls);
    ih.flow_hash = HASH_W'(pkt.flow_hash());
    ih.qkind = kind;
    ih.qindex = QIDX_W'(qindex);
    ih.flags.cpu = (kind == QK_PROC);
    return ih;
  endfunction

  // A datagram that arrived on line interface in_if, or from the processor as ingress
  function mzp_expect predict_ingress(mzp_packet pkt, mzp_src_e src, int unsigned ih_out_port = 0,
                                      int unsigned ih_out_if = 0);
    class_input_t in;
    in = ingress_input(pkt, src, ih_out_port, ih_out_if);
    return departure(predict(pkt, in), in);
  endfunction

  function class_input_t ingress_input(mzp_packet pkt, mzp_src_e src, int unsigned ih_out_port = 0,
                                       int unsigned ih_out_if = 0);
    class_input_t in;
    in.egress = 1'b0;
    in.src = src;
    in.in_port = 0;
    in.in_if = pkt.in_if;
    in.ih_out_port = ih_out_port;
    in.ih_out_if = ih_out_if;
    in.ih_cls = 0;
    in.origin = (src == SRC_LINE) ? $sformatf("if%0d", pkt.in_if) : "processor";
    return in;
  endfunction

  // The single departure of a packet that leaves as one copy at most, for the unicast scoreboard
  function mzp_expect departure(mzp_class_expect answer, class_input_t in);
    mzp_expect exp;
    mzp_class_copy copy;
    mzp_cmd_e cmd;
    exp = new();
    exp.pkt = answer.pkt;
    exp.check_ih = !in.egress;
    case (answer.outcome)
      "voq", "be": exp.reason = "";
      "proc-route", "drop-route": exp.reason = "route";
      default: exp.reason = answer.outcome;
    endcase
    if (answer.copies.size() > 1) begin
      $fatal(1, "%s leaves as %0d copies where the unicast scoreboard takes one",
             answer.pkt.describe(), answer.copies.size());
    end
    if (answer.copies.size() == 0) begin
      exp.dest = DEST_DROP;
      return exp;
    end
    copy = answer.copies[0];
    exp.dest = copy.dest;
    exp.port = copy.port;
    exp.flow = copy.order;
    cmd = (copy.kind == QK_VOQ || in.egress) ? CMD_EGRESS : CMD_INGRESS;
    exp.ih = rebuilt_ih(answer.pkt, in.src, cmd, in.in_if, copy.out_port, copy.out_if, copy.cls,
                        copy.kind, copy.qindex);
    exp.ih.flags = copy.flags;
    exp.ih.flow_id = FLOW_W'(copy.flow_id);
    return exp;
  endfunction

  // A packet from the processor, by the command in its IH
  function mzp_expect predict_proc(mzp_packet pkt, mzp_ih_t ih);
    mzp_expect   exp;
    int unsigned index;
    if (ih.credit_count != 0 && check(pkt) == "") count_enqueue("credit-event");
    case (ih.cmd)
      CMD_INGRESS: begin
        pkt.in_if = ih.in_if;
        return predict_ingress(pkt, SRC_PROC, ih.out_port, ih.out_if);
      end
      CMD_EGRESS: return predict_egress(pkt, ih.out_if, 1'b0, "processor");
      CMD_DIRECT: begin
        exp = new();
        exp.pkt = pkt;
        exp.reason = check(pkt);
        if (exp.reason != "") begin
          exp.dest = DEST_DROP;
          count_drop(exp.reason);
          return exp;
        end
        count_enqueue("direct");
        index = ih.qindex;
        exp.check_ih = 1'b1;
        case (ih.qkind)
          QK_VOQ: begin
            exp.dest = DEST_FABRIC;
            exp.port = index / 8;
            exp.ih = rebuilt_ih(pkt, SRC_PROC, CMD_EGRESS, ih.in_if, index / 8, ih.out_if,
                                index % 8, QK_VOQ, index);
            exp.flow = flow_of(pkt, $sformatf("fabric%0d.%0d", index / 8, index % 8), "processor");
          end
          QK_BE: begin
            exp.dest = DEST_LINE;
            exp.port = index / 4;
            exp.flow = flow_of(pkt, $sformatf("line%0d.%0d", index / 4, index % 4), "processor");
          end
          QK_PROC: begin
            exp.dest = DEST_PROC;
            exp.port = index;
            exp.ih = rebuilt_ih(pkt, SRC_PROC, CMD_DIRECT, ih.in_if, ih.out_port, ih.out_if, ih.cls,
                                QK_PROC, index);
            exp.flow = flow_of(pkt, $sformatf("proc%0d", index), "processor");
          end
          default: begin
            exp.dest   = DEST_DROP;
            exp.reason = "flow-queue";
          end
        endcase
        return exp;
      end
      default: begin
        exp = new();
        exp.pkt = pkt;
        exp.dest = DEST_DROP;
        exp.reason = check(pkt);
        if (exp.reason == "") exp.reason = "credit";
        count_drop(exp.reason);
        return exp;
      end
    endcase
  endfunction

  // A packet that arrived from the fabric, or from the processor as egress, for line interface
  // out_if. The origin names the fabric input and class that it came by.
  function mzp_expect predict_egress(mzp_packet pkt, int unsigned out_if, bit cell_error,
                                     string origin = "fabric");
    class_input_t in;
    in = egress_input(out_if, origin);
    return departure(predict(pkt, in, cell_error), in);
  endfunction

  function class_input_t egress_input(int unsigned out_if, string origin = "fabric");
    class_input_t in;
    int unsigned src_port;
    int unsigned src_cls;
    in.egress = 1'b1;
    in.src = (origin == "processor") ? SRC_PROC : SRC_FABRIC;
    in.in_port = 0;
    in.in_if = 0;
    in.ih_out_port = port_id;
    in.ih_out_if = out_if;
    in.ih_cls = 0;
    in.origin = origin;
    if ($sscanf(origin, "fabric%d.%d", src_port, src_cls) == 2) begin
      in.in_port = src_port;
      in.ih_cls = src_cls;
    end
    return in;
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
    case (kind)
      QK_VOQ: copy.order = flow_of(pkt, $sformatf("fabric%0d.%0d", index / 8, index % 8), in.origin);
      QK_BE: copy.order = flow_of(pkt, $sformatf("line%0d.%0d", index / 4, index % 4), in.origin);
      QK_PROC: copy.order = flow_of(pkt, $sformatf("proc%0d", index), in.origin);
      default: copy.order = flow_of(pkt, $sformatf("queue%0d.%0d", kind, index), in.origin);
    endcase
    return copy;
  endfunction

  // Every copy of one packet and the counters it moves: reassembly checks, the three lookups,
  // resolution, the multicast list and the monitor copy
  function mzp_class_expect predict(mzp_packet pkt, class_input_t in, bit cell_error = 1'b0);
    mzp_class_expect exp;
    mzp_flow_key_t key;
    mzp_action_t action;
    mzp_action_t mon_action;
    mzp_route_result_t route;
    logic [34:0] result;
    ip_info_t ip;
    bit route_hit;
    bit route_failed;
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
    exp.outcome = cell_error ? "fabric" : check(pkt);
    if (exp.outcome != "") begin
      count_drop(exp.outcome);
      return exp;
    end
    key = key_of(pkt);
    ip = pkt.info();

    // Answers of the three engines
    route_hit = 1'b0;
    route_failed = 1'b0;
    route = '0;
    if (!in.egress) begin
      lookups++;
      route_failed = lookup_fails(ip.dst, ip.version == 6);
      route_hit = !route_failed && lookup(ip.dst, ip.version == 6, result);
      if (route_failed) exceptions++;
      else if (route_hit) begin
        hits++;
        route = mzp_route_result_t'(result);
      end else misses++;
    end
    exact(key, in.egress, bucket_of(pkt), pkt.size(), exact_hit, exact_err, flow_id);
    filter(key, in, excl, mon, filter_err);
    if (!in.egress) cls = (route_hit && route.cls_valid) ? int'(route.cls) : class_map[ip.dscp];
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
    exception = route_failed || exact_err || filter_err;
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
      if (exception_to_proc) begin
        mzp_class_copy copy;
        copy = queue_copy(pkt, QK_PROC, 0, in.ih_out_port, in.ih_out_if, cls, 0, in);
        copy.flags.exc = 1'b1;
        copy.check_cls = route_failed;
        exp.copies.push_back(copy);
        count_enqueue("proc-exception");
      end else count_drop("exception");
      return exp;
    end
    if (have_action && action.cls_valid) cls = action.cls;

    // The packet's own copies
    if (!have_action || action.kind == ACT_FORWARD) begin
      if (in.egress) begin
        exp.outcome = "be";
        exp.copies.push_back(queue_copy(pkt, QK_BE, in.ih_out_if * 4 + pkt.flow_hash() % 4,
                                        out_port, out_if, cls, flow_id, in));
        count_enqueue("be");
      end else if (!route_hit) begin
        exp.outcome = "noroute";
        if (noroute_to_proc) begin
          exp.copies.push_back(queue_copy(pkt, QK_PROC, 0, out_port, out_if, cls, flow_id, in));
          count_enqueue("proc-noroute");
        end else count_drop("noroute");
      end else if (route.action == RT_FORWARD) begin
        exp.outcome = "voq";
        exp.copies.push_back(queue_copy(pkt, QK_VOQ, route.out_port * 8 + cls, out_port, out_if,
                                        cls, flow_id, in));
        count_enqueue("voq");
      end else if (route.action == RT_PROC) begin
        exp.outcome = "proc-route";
        exp.copies.push_back(queue_copy(pkt, QK_PROC, 0, out_port, out_if, cls, flow_id, in));
        count_enqueue("proc-route");
      end else begin
        exp.outcome = "drop-route";
        count_drop("route");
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

  // Exact SCFQ of one line interface and the window of one processor queue, made on first use
  function mzp_scfq_model line_scheduler(int unsigned line_if);
    if (!line_scfq.exists(line_if)) line_scfq[line_if] = new();
    return line_scfq[line_if];
  endfunction

  function mzp_proc_window_model proc_window(int unsigned queue, int unsigned window);
    if (!proc_windows.exists(queue)) proc_windows[queue] = new(window);
    return proc_windows[queue];
  endfunction
endclass
