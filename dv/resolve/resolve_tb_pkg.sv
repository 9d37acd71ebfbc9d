// Resolution testbench classes

package resolve_tb_pkg;

  import mzp_pkg::*;

  typedef enum int {
    KIND_INGRESS,
    KIND_EGRESS,
    KIND_DIRECT,
    KIND_CREDIT
  } kind_e;

  // Outcome numbers, in the order of the counter registers
  typedef enum int {
    R_VOQ,
    R_BE,
    R_DIRECT,
    R_PROC_ROUTE,
    R_PROC_NOROUTE,
    R_PROC_EXC,
    R_DROP_ROUTE,
    R_DROP_NOROUTE,
    R_DROP_EXC,
    R_DROP_CMD,
    R_REC_ERR,
    R_CREDIT,
    R_QUEUE_ACT,
    R_PROC_ACT,
    R_DROP_ACT,
    R_MCAST,
    R_MON,
    R_MON_SKIP,
    R_GROUP_ERR,
    R_LIST_ERR,
    R_COUNT
  } result_e;

  // Exact match answer as the bench's flow dictionary gave it
  typedef struct {
    bit hit;
    bit err;
    int flow_id;
    mzp_action_t action;
  } exact_answer_t;

  // Filter answer as the bench's rule scan gave it
  typedef struct {
    bit err;
    bit excl_hit;
    int excl_rule;
    mzp_action_t excl;
    bit mon_hit;
    int mon_rule;
    mzp_action_t mon;
  } filter_answer_t;


  // Route answer as the bench's lookup model gave it
  typedef struct {
    bit hit;
    bit err;
    mzp_route_result_t result;
  } route_answer_t;

  // Shape of the traffic a test offers
  typedef struct {
    int line_pct;
    int fabric_pct;
    int v6_pct;
    int ext_pct;
    int frag_pct;
    int short_pct;
    int long_chain_pct;
  } mix_t;

  // What resolution must do with one packet
  class prediction;
    int count;
    mzp_enq_t enqs[$];
    bit freed;
    bit credit;
    result_e result;
    bit mon;
    bit mon_skip;
    bit group_err;
    bit list_err;
    int version;
    int len;
  endclass

  // CRC-32 by byte table, polynomial 0x04C11DB7, no reflection
  class flow_crc;
    static bit [31:0] table_words[256];
    static bit ready;

    static function void build();
      bit [31:0] value;
      for (int b = 0; b < 256; b++) begin
        value = 32'(b) << 24;
        for (int k = 0; k < 8; k++) begin
          value = value[31] ? ((value << 1) ^ 32'h04C1_1DB7) : (value << 1);
        end
        table_words[b] = value;
      end
      ready = 1;
    endfunction

    static function bit [31:0] compute(byte unsigned data[$]);
      bit [31:0] crc;
      if (!ready) build();
      crc = 32'hFFFF_FFFF;
      foreach (data[i]) crc = (crc << 8) ^ table_words[crc[31:24]^data[i]];
      return crc;
    endfunction
  endclass

  // One packet as reassembly hands it over, with what the model expects of it
  class packet;
    byte unsigned bytes[128];
    int len;
    mzp_src_e src;
    mzp_cmd_e cmd;
    int in_if;
    int in_port;
    int out_port;
    int out_if;
    int cls;
    mzp_qid_t qid;
    int credit_count;
    int credit_queue;
    int head;
    int nchunks;
    int serial;

    // Parsed keys, from the model
    bit v6;
    bit [127:0] src_addr;
    bit [127:0] dst_addr;
    int proto;
    int sport;
    int dport;
    int dscp;
    bit [11:0] hash;

    bit [31:0] crc;
    mzp_flow_key_t key;

    // Answers, once the engine models gave them
    bit answered;
    route_answer_t route;
    bit exact_answered;
    exact_answer_t exact;
    bit filter_answered;
    filter_answer_t filter;
    int tag;

    // Reorder record or answer word made uncorrectable by the bench
    bit record_lost;
    bit answer_lost;

    // Group versions this packet may still have seen, narrowed by what it sent
    prediction cands[$];
    int enq_index;

    function bit classified();
      return (kind() == KIND_INGRESS) || (kind() == KIND_EGRESS);
    endfunction

    function bit all_answered();
      return (answered || (kind() != KIND_INGRESS)) &&
          ((exact_answered && filter_answered) || !classified());
    endfunction

    function kind_e kind();
      if (src == SRC_LINE) return KIND_INGRESS;
      if (src == SRC_FABRIC) return KIND_EGRESS;
      case (cmd)
        CMD_INGRESS: return KIND_INGRESS;
        CMD_EGRESS: return KIND_EGRESS;
        CMD_DIRECT: return KIND_DIRECT;
        default: return KIND_CREDIT;
      endcase
    endfunction

    function mzp_hdr_rec_t record();
      mzp_hdr_rec_t rec;
      rec = '0;
      foreach (bytes[i]) rec.hdr[8*i+:8] = bytes[i];
      rec.ih.len = LEN_W'(len);
      rec.ih.src = src;
      rec.ih.cmd = cmd;
      rec.ih.in_if = IF_W'(in_if);
      rec.ih.in_port = PORT_W'(in_port);
      rec.ih.out_port = PORT_W'(out_port);
      rec.ih.out_if = IF_W'(out_if);
      rec.ih.cls = CLASS_W'(cls);
      rec.ih.qkind = qid.kind;
      rec.ih.qindex = qid.index;
      rec.ih.credit_count = 4'(credit_count);
      rec.ih.credit_queue = PQ_W'(credit_queue);
      rec.ih.timestamp = TS_W'($urandom);
      rec.head = CHUNK_W'(head);
      rec.nchunks = NCHUNK_W'(nchunks);
      return rec;
    endfunction
  endclass

  // Longest-prefix match over a flat list of prefixes
  class route_table;
    typedef struct {
      bit v6;
      int length;
      bit [127:0] prefix;
      mzp_route_result_t result;
    } entry_t;
    entry_t entries[$];

    static function bit [127:0] mask(int length);
      bit [127:0] value;
      value = '0;
      for (int i = 0; i < length; i++) value[127-i] = 1'b1;
      return value;
    endfunction

    function void fill(int count4, int count6, int drop_pct, int proc_pct, int num_ports,
                       int num_if);
      entry_t entry;
      entries.delete();
      for (int i = 0; i < count4 + count6; i++) begin
        entry.v6 = (i >= count4);
        entry.length = entry.v6 ? $urandom_range(128, 16) : $urandom_range(32, 8);
        entry.prefix = {$urandom, $urandom, $urandom, $urandom} & mask(entry.length);
        if (!entry.v6) entry.prefix[95:0] = '0;
        entry.result = '0;
        entry.result.out_port = PORT_W'($urandom_range(num_ports - 1));
        entry.result.out_if = IF_W'($urandom_range(num_if - 1));
        entry.result.cls_valid = $urandom_range(1);
        entry.result.cls = CLASS_W'($urandom);
        entry.result.rsvd = 16'($urandom);
        if ($urandom_range(99) < drop_pct) begin
          entry.result.action = ($urandom_range(3) == 0) ? mzp_route_action_e'(2'd3) : RT_DROP;
        end else if ($urandom_range(99) < proc_pct) begin
          entry.result.action = RT_PROC;
        end else begin
          entry.result.action = RT_FORWARD;
        end
        entries.push_back(entry);
      end
    endfunction

    // An address inside a random prefix, or anywhere
    function bit [127:0] pick_address(bit v6, int hit_pct);
      bit [127:0] addr;
      int index;
      addr = {$urandom, $urandom, $urandom, $urandom};
      if (($urandom_range(99) < hit_pct) && (entries.size() > 0)) begin
        for (int tries = 0; tries < 20; tries++) begin
          index = $urandom_range(entries.size() - 1);
          if (entries[index].v6 == v6) begin
            addr = (addr & ~mask(entries[index].length)) | entries[index].prefix;
            break;
          end
        end
      end
      if (!v6) addr[95:0] = '0;
      return addr;
    endfunction

    function route_answer_t lookup(bit v6, bit [127:0] addr);
      route_answer_t answer;
      int best;
      answer = '{hit: 0, err: 0, result: '0};
      best   = -1;
      foreach (entries[i]) begin
        if ((entries[i].v6 == v6) && (entries[i].length > best) && ((addr & mask(
                entries[i].length
            )) == entries[i].prefix)) begin
          best = entries[i].length;
          answer.hit = 1;
          answer.result = entries[i].result;
        end
      end
      return answer;
    endfunction
  endclass

  // One version of a multicast group: its count, block and the copies it held
  class group_version;
    int count;
    int block;
    mzp_mc_copy_t copies[$];
  endclass

  // Every version a group has had since the bench last settled it
  class mc_group;
    group_version versions[$];
    int seen;
  endclass

  // Exact match flows, by direction and key
  class exact_table;
    typedef struct {
      int flow_id;
      mzp_action_t action;
    } entry_t;
    entry_t flows[string];

    static function string name(bit egress, mzp_flow_key_t key);
      return $sformatf("%0d:%h", egress, key);
    endfunction

    function void add(bit egress, mzp_flow_key_t key, int flow_id, mzp_action_t action);
      flows[name(egress, key)] = '{flow_id: flow_id, action: action};
    endfunction

    function exact_answer_t lookup(bit egress, mzp_flow_key_t key);
      exact_answer_t answer;
      string index;
      answer = '{hit: 0, err: 0, flow_id: 0, action: '0};
      index  = name(egress, key);
      if (flows.exists(index)) begin
        answer.hit = 1;
        answer.flow_id = flows[index].flow_id;
        answer.action = flows[index].action;
      end
      return answer;
    endfunction
  endclass

  // Filter rules, matched by a linear scan in rule order
  class filter_table;
    typedef struct {
      bit exclusive;
      bit v6;
      int length;
      bit [127:0] prefix;
      int proto;
      int port_lo;
      int port_hi;
      int direction;
      mzp_action_t action;
    } rule_t;
    rule_t rules[$];

    function filter_answer_t lookup(bit egress, mzp_flow_key_t key);
      filter_answer_t answer;
      bit match;
      answer = '{
          err: 0,
          excl_hit: 0,
          excl_rule: 0,
          excl: '0,
          mon_hit: 0,
          mon_rule: 0,
          mon: '0
      };
      foreach (rules[i]) begin
        match = (rules[i].v6 == key.v6) &&
            ((key.src_addr & route_table::mask(rules[i].length)) == rules[i].prefix) &&
            ((rules[i].proto < 0) || (rules[i].proto == int'(key.proto))) &&
            (int'(key.dst_l4) >= rules[i].port_lo) && (int'(key.dst_l4) <= rules[i].port_hi) &&
            ((rules[i].direction < 0) || (rules[i].direction == int'(egress)));
        if (match && rules[i].exclusive && !answer.excl_hit) begin
          answer.excl_hit = 1;
          answer.excl_rule = i;
          answer.excl = rules[i].action;
        end
        if (match && !rules[i].exclusive && !answer.mon_hit) begin
          answer.mon_hit = 1;
          answer.mon_rule = i;
          answer.mon = rules[i].action;
        end
      end
      return answer;
    endfunction

    // A source address inside a random rule's prefix
    function bit [127:0] pick_source(bit v6, bit [127:0] addr);
      int index;
      for (int tries = 0; tries < 20 && rules.size() > 0; tries++) begin
        index = $urandom_range(rules.size() - 1);
        if (rules[index].v6 == v6) begin
          return (addr & ~route_table::mask(rules[index].length)) | rules[index].prefix;
        end
      end
      return addr;
    endfunction
  endclass

  // Builds packets and predicts what resolution does with them
  class resolve_model;
    int num_if;
    int num_ports;
    bit [2:0] class_map[64];
    bit noroute_to_proc;
    bit exception_to_proc;
    route_table routes;
    exact_table flows;
    filter_table filters;
    int num_groups;
    mc_group groups[int];
    int active_groups[$];
    bit group_bad[int];
    bit list_bad[int];
    int next_flow;
    int serial;
    int next_head;
    longint counts[R_COUNT];
    longint drop_bytes[R_COUNT];

    function new(int num_if, int num_ports, int num_groups);
      this.num_if = num_if;
      this.num_ports = num_ports;
      this.num_groups = num_groups;
      routes = new();
      flows = new();
      filters = new();
      foreach (class_map[n]) class_map[n] = 3'(n >> 3);
      clear_counts();
    endfunction

    function void clear_counts();
      foreach (counts[i]) counts[i] = 0;
      foreach (drop_bytes[i]) drop_bytes[i] = 0;
    endfunction

    // Keys as the specification defines them, by walking the bytes
    function void parse(packet p);
      int limit;
      int offset;
      int next;
      bit nonfirst;
      byte unsigned key[$];
      p.v6 = (p.bytes[0] >> 4) == 6;
      p.src_addr = '0;
      p.dst_addr = '0;
      nonfirst = 0;
      limit = (p.len < 128) ? p.len : 128;
      if (p.v6) begin
        for (int i = 0; i < 16; i++) begin
          p.src_addr[127-8*i-:8] = p.bytes[8+i];
          p.dst_addr[127-8*i-:8] = p.bytes[24+i];
        end
        p.dscp = ((p.bytes[0] & 8'h0F) << 2) | (p.bytes[1] >> 6);
        next   = p.bytes[6];
        offset = 40;
        while ((next == 0 || next == 43 || next == 44 || next == 60) && (offset + 8 <= limit)) begin
          if (next == 44) begin
            nonfirst = (((p.bytes[offset+2] << 5) | (p.bytes[offset+3] >> 3)) != 0);
            next = p.bytes[offset];
            offset += 8;
            if (nonfirst) break;
          end else begin
            next = p.bytes[offset];
            offset += (p.bytes[offset+1] + 1) * 8;
          end
        end
      end else begin
        for (int i = 0; i < 4; i++) begin
          p.src_addr[127-8*i-:8] = p.bytes[12+i];
          p.dst_addr[127-8*i-:8] = p.bytes[16+i];
        end
        p.dscp = p.bytes[1] >> 2;
        next = p.bytes[9];
        offset = (p.bytes[0] & 8'h0F) * 4;
        nonfirst = ((((p.bytes[6] & 8'h1F) << 8) | p.bytes[7]) != 0);
      end
      p.proto = next;
      p.sport = 0;
      p.dport = 0;
      if ((next == 6 || next == 17) && !nonfirst && (offset + 4 <= limit)) begin
        p.sport = (p.bytes[offset] << 8) | p.bytes[offset+1];
        p.dport = (p.bytes[offset+2] << 8) | p.bytes[offset+3];
      end
      for (int i = 0; i < (p.v6 ? 16 : 4); i++) key.push_back(p.src_addr[127-8*i-:8]);
      for (int i = 0; i < (p.v6 ? 16 : 4); i++) key.push_back(p.dst_addr[127-8*i-:8]);
      key.push_back(8'(p.proto));
      key.push_back(8'(p.sport >> 8));
      key.push_back(8'(p.sport));
      key.push_back(8'(p.dport >> 8));
      key.push_back(8'(p.dport));
      p.crc = flow_crc::compute(key);
      p.hash = p.crc[11:0];
      p.key = '{
          src_addr: p.src_addr,
          dst_addr: p.dst_addr,
          proto: 8'(p.proto),
          src_l4: 16'(p.sport),
          dst_l4: 16'(p.dport),
          v6: p.v6
      };
    endfunction

    // IPv6 extension header chain, written into the bytes from offset 40
    function int build_chain(packet p, int count, bit long_chain, int frag_pct, int upper);
      int offset;
      int kinds[$];
      int type_now;
      int len_units;
      int next_type;
      int frag_offset;
      offset = 40;
      for (int i = 0; i < count; i++) begin
        case ($urandom_range(
            3
        ))
          0: kinds.push_back(0);
          1: kinds.push_back(43);
          2: kinds.push_back(($urandom_range(99) < frag_pct) ? 44 : 60);
          default: kinds.push_back(60);
        endcase
      end
      p.bytes[6] = (count > 0) ? 8'(kinds[0]) : 8'(upper);
      for (int i = 0; i < count; i++) begin
        type_now  = kinds[i];
        next_type = (i + 1 < count) ? kinds[i+1] : upper;
        if (offset + 8 > 128) break;
        p.bytes[offset] = 8'(next_type);
        if (type_now == 44) begin
          p.bytes[offset+1] = 8'($urandom);
          case ($urandom_range(
              2
          ))
            0: frag_offset = 0;
            1: frag_offset = 1 << $urandom_range(12);
            default: frag_offset = $urandom_range(8191, 1);
          endcase
          p.bytes[offset+2] = 8'(frag_offset >> 5);
          p.bytes[offset+3] = 8'((frag_offset << 3) | $urandom_range(1));
          offset += 8;
        end else begin
          if (long_chain) len_units = 0;
          else if ($urandom_range(9) == 0) len_units = $urandom_range(255, 8);
          else len_units = $urandom_range(3);
          p.bytes[offset+1] = 8'(len_units);
          offset += (len_units + 1) * 8;
        end
      end
      return offset;
    endfunction

    function packet make(mix_t mix);
      packet p;
      int pick;
      int upper;
      int l4;
      int ihl;
      int chain;
      int frag_offset;
      p = new();
      p.serial = serial++;
      foreach (p.bytes[i]) p.bytes[i] = 8'($urandom);
      pick = $urandom_range(99);
      p.src = (pick < mix.line_pct) ? SRC_LINE :
          (pick < mix.line_pct + mix.fabric_pct) ? SRC_FABRIC : SRC_PROC;
      p.cmd = (p.src == SRC_PROC) ?
          mzp_cmd_e'($urandom_range(3)) : (p.src == SRC_FABRIC) ? CMD_EGRESS : CMD_INGRESS;
      p.in_if = (p.src == SRC_FABRIC) ? 0 : $urandom_range(num_if - 1);
      p.in_port = (p.src == SRC_FABRIC) ? $urandom_range(num_ports - 1) : 0;
      p.out_port = 0;
      p.out_if = 0;
      p.cls = 0;
      p.qid = '0;
      p.credit_count = 0;
      p.credit_queue = 0;
      if (p.src != SRC_LINE) begin
        p.out_port = $urandom_range(num_ports - 1);
        p.out_if = $urandom_range(num_if - 1);
        p.cls = $urandom_range(7);
      end
      if (p.src == SRC_PROC) begin
        p.qid.kind  = mzp_qkind_e'($urandom_range(3));
        p.qid.index = QIDX_W'($urandom_range(num_if * 4 - 1));
        if ($urandom_range(1)) p.credit_count = $urandom_range(15);
        p.credit_queue = $urandom_range(63);
      end

      case ($urandom_range(
          5
      ))
        0, 1: upper = 6;
        2, 3: upper = 17;
        4: upper = 58;
        default: upper = ($urandom_range(1) == 0) ? 50 : 59;
      endcase

      if ($urandom_range(99) < mix.v6_pct) begin
        // IPv6 with an optional extension chain
        p.bytes[0] = 8'h60 | 8'($urandom_range(15));
        chain = 0;
        if ($urandom_range(99) < mix.ext_pct) begin
          chain = ($urandom_range(99) < mix.long_chain_pct) ? $urandom_range(13, 8) :
              $urandom_range(4, 1);
        end
        l4 = build_chain(p, chain, $urandom_range(99) < mix.long_chain_pct, mix.frag_pct, upper);
        p.len = l4 + 8 + $urandom_range(1400);
        if ($urandom_range(99) < mix.short_pct) p.len = $urandom_range(l4 + 4, 40);
      end else begin
        // IPv4 with options and fragments
        ihl = ($urandom_range(3) == 0) ? $urandom_range(15, 6) : 5;
        p.bytes[0] = 8'h40 | 8'(ihl);
        p.bytes[6] = 0;
        p.bytes[7] = 0;
        if ($urandom_range(99) < mix.frag_pct) begin
          // First fragment, or a later one at any offset, with or without more to come
          case ($urandom_range(
              2
          ))
            0: frag_offset = 0;
            1: frag_offset = 1 << $urandom_range(12);
            default: frag_offset = $urandom_range(8191, 1);
          endcase
          p.bytes[6] = 8'(($urandom_range(1) << 5) | (frag_offset >> 8));
          p.bytes[7] = 8'(frag_offset);
          if (frag_offset == 0) p.bytes[6] = 8'h20;
        end
        p.bytes[9] = 8'((upper == 58) ? 1 : upper);
        l4 = ihl * 4;
        p.len = l4 + 8 + $urandom_range(1400);
        if ($urandom_range(99) < mix.short_pct) p.len = $urandom_range(l4 + 4, l4);
        if (p.len < 20) p.len = 20;
      end
      if (p.len > MAX_PKT_BYTES) p.len = MAX_PKT_BYTES;
      p.bytes[2] = 8'(p.len >> 8);
      p.bytes[3] = 8'(p.len);
      p.head = next_head;
      next_head = (next_head + $urandom_range(7, 1)) % 65536;
      p.nchunks = (p.len + IH_BYTES + CHUNK_BYTES - 1) / CHUNK_BYTES;
      parse(p);
      return p;
    endfunction

    // Point the destination into the route table often enough to hit
    function void aim(packet p, int hit_pct);
      bit [127:0] addr;
      addr = routes.pick_address(p.v6, hit_pct);
      for (int i = 0; i < (p.v6 ? 16 : 4); i++) begin
        p.bytes[(p.v6?24 : 16)+i] = addr[127-8*i-:8];
      end
      parse(p);
    endfunction

    // Destination fields that a queue implies
    static function mzp_desc_t place(mzp_desc_t desc, mzp_qid_t qid);
      mzp_desc_t placed;
      placed = desc;
      if (qid.kind == QK_VOQ) begin
        placed.out_port = PORT_W'(qid.index / 8);
        placed.cls = CLASS_W'(qid.index % 8);
      end else if (qid.kind == QK_BE) begin
        placed.out_if = IF_W'(qid.index / 4);
      end
      placed.flags.cpu = (qid.kind == QK_PROC);
      return placed;
    endfunction

    static function mzp_qid_t action_queue(mzp_action_t action);
      mzp_qid_t qid;
      if (action.kind == ACT_PROC) begin
        qid.kind  = QK_PROC;
        qid.index = QIDX_W'(action.arg % 64);
      end else begin
        qid.kind  = mzp_qkind_e'(action.arg >> 14);
        qid.index = QIDX_W'(action.arg % 16384);
      end
      return qid;
    endfunction

    // Every prediction the group's versions allow, the oldest first
    function void predict_all(packet p);
      int group;
      int first;
      p.cands.delete();
      p.enq_index = 0;
      group = mcast_group(p);
      if (group < 0) begin
        p.cands.push_back(predict(p, null, 0));
        return;
      end
      if (!groups.exists(group)) add_group(group);
      first = groups[group].seen;
      for (int v = first; v < groups[group].versions.size(); v++) begin
        p.cands.push_back(predict(p, groups[group].versions[v], v));
      end
    endfunction

    // A group that was never written is empty, as every group is after reset
    function void add_group(int group);
      group_version empty;
      empty = new();
      groups[group] = new();
      groups[group].versions.push_back(empty);
    endfunction

    // The group a packet replicates to, or -1
    function int mcast_group(packet p);
      prediction pr;
      pr = predict(p, null, -1);
      if (pr.result != R_MCAST) return -1;
      return int'(chosen_action(p).arg % 1024);
    endfunction

    function mzp_action_t chosen_action(packet p);
      bit exact_hit;
      bit excl_hit;
      exact_hit = p.classified() && p.exact.hit;
      excl_hit  = p.classified() && p.filter.excl_hit;
      if (exact_hit && (!excl_hit || (p.exact.action.prio >= p.filter.excl.prio))) begin
        return p.exact.action;
      end
      return p.filter.excl;
    endfunction

    // What resolution must do with a packet that sees one version of its group
    function prediction predict(packet p, group_version gv, int version);
      prediction pr;
      mzp_desc_t base;
      mzp_desc_t desc;
      mzp_enq_t main[$];
      mzp_enq_t item;
      mzp_action_t action;
      mzp_qid_t qid;
      bit ingress;
      bit egress;
      bit exact_hit;
      bit excl_hit;
      bit use_exact;
      bit acted;
      bit exception;
      bit mem_exception;
      bit route_hit;
      bit mon;
      int default_cls;
      int forward_cls;
      int cls_now;
      int group;
      pr = new();
      pr.version = version;
      pr.len = p.len;
      pr.credit = (p.src == SRC_PROC) && (p.credit_count != 0);
      if (p.record_lost) begin
        pr.credit = 0;
        pr.result = R_REC_ERR;
        return pr;
      end
      ingress = (p.kind() == KIND_INGRESS);
      egress = (p.kind() == KIND_EGRESS);
      exact_hit = p.classified() && p.exact.hit;
      excl_hit = p.classified() && p.filter.excl_hit;
      use_exact = exact_hit && (!excl_hit || (p.exact.action.prio >= p.filter.excl.prio));
      acted = exact_hit || excl_hit;
      action = chosen_action(p);
      exception = (ingress && p.route.err) || p.answer_lost ||
          (p.classified() && (p.exact.err || p.filter.err)) ||
          (acted && (action.kind == ACT_MCAST) && ((action.arg % 1024) >= num_groups));
      route_hit = ingress && p.route.hit && !exception;
      default_cls = ingress ? class_map[p.dscp] : p.cls;
      forward_cls = (route_hit && p.route.result.cls_valid) ? p.route.result.cls : default_cls;
      cls_now = (acted && action.cls_valid && !exception) ? action.cls : forward_cls;

      base = '0;
      base.head = CHUNK_W'(p.head);
      base.len = LEN_W'(p.len);
      base.nchunks = NCHUNK_W'(p.nchunks);
      base.flow_hash = p.hash;
      base.flow_id = (exact_hit && !exception) ? FLOW_W'(p.exact.flow_id) : '0;
      base.out_port = route_hit ? p.route.result.out_port : PORT_W'(p.out_port);
      base.out_if = route_hit ? p.route.result.out_if : IF_W'(p.out_if);
      base.cls = CLASS_W'(cls_now);

      // Check the group's words before any copy is planned
      mem_exception = 0;
      if (!exception && acted && (action.kind == ACT_MCAST) && (gv != null)) begin
        group = int'(action.arg % 1024);
        if (group_bad.exists(group)) begin
          mem_exception = 1;
          pr.group_err  = 1;
        end else begin
          if ((gv.count > 0) && list_bad.exists(gv.block)) begin
            mem_exception = 1;
            pr.list_err   = 1;
          end
        end
      end

      if (exception || mem_exception) begin
        pr.result = exception_to_proc ? R_PROC_EXC : R_DROP_EXC;
        if (exception_to_proc) begin
          desc = base;
          desc.flow_id = '0;
          desc.out_port = PORT_W'(p.out_port);
          desc.out_if = IF_W'(p.out_if);
          desc.cls = CLASS_W'(default_cls);
          desc.flags = '0;
          desc.flags.exc = 1;
          desc.flags.cpu = 1;
          item.qid = '{kind: QK_PROC, index: '0};
          item.desc = desc;
          main.push_back(item);
        end
      end else if (acted && (action.kind == ACT_QUEUE || action.kind == ACT_PROC)) begin
        qid = action_queue(action);
        desc = place(base, qid);
        desc.flags.rsv = use_exact && (qid.kind == QK_FLOW) && (qid.index == QIDX_W'(p.exact.flow_id));
        item.qid = qid;
        item.desc = desc;
        main.push_back(item);
        pr.result = (action.kind == ACT_QUEUE) ? R_QUEUE_ACT : R_PROC_ACT;
      end else if (acted && (action.kind == ACT_MCAST)) begin
        pr.result = R_MCAST;
        if (gv != null) begin
          for (int k = 0; k < gv.count; k++) begin
            desc = base;
            item.qid = mzp_qid_t'(gv.copies[k].qid);
            desc.out_if = gv.copies[k].out_if;
            if (item.qid.kind == QK_VOQ) begin
              desc.out_port = PORT_W'(item.qid.index / 8);
              desc.cls = CLASS_W'(item.qid.index % 8);
            end
            desc.flags = '0;
            desc.flags.mc = 1;
            desc.flags.cpu = (item.qid.kind == QK_PROC);
            item.desc = desc;
            main.push_back(item);
          end
        end
      end else if (acted && (action.kind != ACT_FORWARD)) begin
        pr.result = R_DROP_ACT;
      end else if (ingress) begin
        if (!route_hit) begin
          pr.result = noroute_to_proc ? R_PROC_NOROUTE : R_DROP_NOROUTE;
          if (noroute_to_proc) begin
            item.qid = '{kind: QK_PROC, index: '0};
            item.desc = base;
            item.desc.flags.cpu = 1;
            main.push_back(item);
          end
        end else if (p.route.result.action == RT_FORWARD) begin
          item.qid  = '{kind: QK_VOQ, index: QIDX_W'(p.route.result.out_port * 8 + cls_now)};
          item.desc = base;
          main.push_back(item);
          pr.result = R_VOQ;
        end else if (p.route.result.action == RT_PROC) begin
          item.qid = '{kind: QK_PROC, index: '0};
          item.desc = base;
          item.desc.flags.cpu = 1;
          main.push_back(item);
          pr.result = R_PROC_ROUTE;
        end else begin
          pr.result = R_DROP_ROUTE;
        end
      end else if (egress) begin
        item.qid  = '{kind: QK_BE, index: QIDX_W'(p.out_if * 4 + (p.hash % 4))};
        item.desc = base;
        main.push_back(item);
        pr.result = R_BE;
      end else if (p.kind() == KIND_DIRECT) begin
        item.qid  = p.qid;
        item.desc = place(base, p.qid);
        main.push_back(item);
        pr.result = R_DIRECT;
      end else begin
        pr.result = R_DROP_CMD;
      end

      // Monitor copy, last and only while the packet has room for it
      mon = p.classified() && !exception && !mem_exception && p.filter.mon_hit &&
          ((p.filter.mon.kind == ACT_QUEUE) || (p.filter.mon.kind == ACT_PROC));
      foreach (main[i]) pr.enqs.push_back(main[i]);
      if (mon && (main.size() < MAX_COPIES)) begin
        qid  = action_queue(p.filter.mon);
        desc = base;
        if (p.filter.mon.cls_valid) desc.cls = p.filter.mon.cls;
        desc = place(desc, qid);
        desc.flags = '0;
        desc.flags.mon = 1;
        desc.flags.cpu = (qid.kind == QK_PROC);
        item.qid = qid;
        item.desc = desc;
        pr.enqs.push_back(item);
        pr.mon = 1;
      end
      pr.mon_skip = mon && (main.size() >= MAX_COPIES);
      pr.count = pr.enqs.size();
      pr.freed = (pr.count == 0);
      return pr;
    endfunction

    // Add a packet's outcome to the expected counters
    function void count(prediction pr);
      counts[pr.result]++;
      if (mzp_resolve_pkg::DROP_OUTCOMES[pr.result]) drop_bytes[pr.result] += pr.len;
      if (pr.credit) counts[R_CREDIT]++;
      if (pr.mon) counts[R_MON]++;
      if (pr.mon_skip) counts[R_MON_SKIP]++;
      if (pr.group_err) counts[R_GROUP_ERR]++;
      if (pr.list_err) counts[R_LIST_ERR]++;
    endfunction

    // A random classification action
    function mzp_action_t random_action(int forward_pct, int queue_pct, int proc_pct, int drop_pct,
                                        int prio_max, int flow_id);
      mzp_action_t action;
      int pick;
      action = '0;
      action.prio = PRIO_W'($urandom_range(prio_max));
      action.cls_valid = $urandom_range(1);
      action.cls = CLASS_W'($urandom);
      pick = $urandom_range(99);
      if (pick < forward_pct) begin
        action.kind = ACT_FORWARD;
        action.arg  = 16'($urandom);
      end else if (pick < forward_pct + queue_pct) begin
        action.kind = ACT_QUEUE;
        case ($urandom_range(
            3
        ))
          0: action.arg = {2'(QK_VOQ), 14'($urandom_range(num_ports * 8 - 1))};
          1: action.arg = {2'(QK_FLOW), 14'((flow_id >= 0) ? flow_id : $urandom_range(4095))};
          2: action.arg = {2'(QK_BE), 14'($urandom_range(num_if * 4 - 1))};
          default: action.arg = {2'(QK_PROC), 14'($urandom_range(63))};
        endcase
      end else if (pick < forward_pct + queue_pct + proc_pct) begin
        action.kind = ACT_PROC;
        action.arg  = 16'($urandom);
      end else if (pick < forward_pct + queue_pct + proc_pct + drop_pct) begin
        action.kind = ($urandom_range(3) == 0) ? mzp_act_kind_e'(3'($urandom_range(7, 5))) :
            ACT_DROP;
        action.arg = 16'($urandom);
      end else begin
        action.kind = ACT_MCAST;
        action.arg  = 16'(mc_pick());
      end
      return action;
    endfunction

    // A group of the active set, or now and then one past the table
    function int mc_pick();
      if ((num_groups < 1024) && ($urandom_range(49) == 0)) return $urandom_range(1023, num_groups);
      if (active_groups.size() == 0) return $urandom_range(num_groups - 1);
      return active_groups[$urandom_range(active_groups.size()-1)];
    endfunction

    // Point the source into the filter rules often enough to match
    function void aim_filter(packet p, int match_pct);
      bit [127:0] addr;
      if ($urandom_range(99) >= match_pct) return;
      addr = filters.pick_source(p.v6, p.src_addr);
      if (!p.v6) addr[95:0] = '0;
      for (int i = 0; i < (p.v6 ? 16 : 4); i++) begin
        p.bytes[(p.v6?8 : 12)+i] = addr[127-8*i-:8];
      end
      parse(p);
    endfunction

    // Give the packet's flow an exact match entry
    function void add_flow(packet p, mzp_action_t action, int flow_id);
      flows.add(p.kind() == KIND_EGRESS, p.key, flow_id, action);
    endfunction

    // Random filter rules over source prefixes, protocols and port ranges
    function void fill_filters(int count, int mon_pct, int forward_pct, int queue_pct, int proc_pct,
                               int drop_pct, int prio_max);
      filter_table::rule_t rule;
      filters.rules.delete();
      for (int i = 0; i < count; i++) begin
        rule.exclusive = ($urandom_range(99) >= mon_pct);
        rule.v6 = $urandom_range(1);
        rule.length = rule.v6 ? $urandom_range(64, 4) : $urandom_range(24, 2);
        rule.prefix = {$urandom, $urandom, $urandom, $urandom} & route_table::mask(rule.length);
        if (!rule.v6) rule.prefix[95:0] = '0;
        rule.proto = ($urandom_range(3) == 0) ? (($urandom_range(1) == 0) ? 6 : 17) : -1;
        rule.port_lo = ($urandom_range(3) == 0) ? $urandom_range(40000) : 0;
        rule.port_hi = ($urandom_range(3) == 0) ? $urandom_range(65535, rule.port_lo) : 65535;
        rule.direction = ($urandom_range(3) == 0) ? $urandom_range(1) : -1;
        if (rule.exclusive) begin
          rule.action = random_action(forward_pct, queue_pct, proc_pct, drop_pct, prio_max, -1);
        end else begin
          rule.action = random_action(0, 50, 50, 0, prio_max, -1);
          if ($urandom_range(9) == 0) rule.action.kind = ACT_DROP;
        end
        filters.rules.push_back(rule);
      end
    endfunction
  endclass

endpackage
