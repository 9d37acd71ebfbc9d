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
    R_COUNT
  } result_e;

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

    // Route answer, once the lookup model gave one
    bit answered;
    route_answer_t route;
    int tag;

    // Reorder record made uncorrectable by the bench
    bit record_lost;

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

  // Builds packets and predicts what resolution does with them
  class resolve_model;
    int num_if;
    int num_ports;
    bit [2:0] class_map[64];
    bit noroute_to_proc;
    bit exception_to_proc;
    route_table routes;
    int serial;
    int next_head;
    longint counts[R_COUNT];

    function new(int num_if, int num_ports);
      this.num_if = num_if;
      this.num_ports = num_ports;
      routes = new();
      foreach (class_map[n]) class_map[n] = 3'(n >> 3);
      clear_counts();
    endfunction

    function void clear_counts();
      foreach (counts[i]) counts[i] = 0;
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
      p.hash = flow_crc::compute(key) & 12'hFFF;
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

    // What resolution must do with a packet
    function void predict(packet p, output bit enq_valid, output mzp_enq_t enq, output bit drop,
                          output bit credit, output result_e result);
      bit hit;
      bit exc;
      int cls_now;
      enq_valid = 0;
      drop = 0;
      enq = '0;
      enq.desc.head = CHUNK_W'(p.head);
      enq.desc.len = LEN_W'(p.len);
      enq.desc.nchunks = NCHUNK_W'(p.nchunks);
      enq.desc.flow_hash = p.hash;
      enq.desc.out_port = PORT_W'(p.out_port);
      enq.desc.out_if = IF_W'(p.out_if);
      enq.desc.cls = CLASS_W'(p.cls);
      enq.qid.kind = QK_PROC;
      enq.qid.index = '0;
      credit = (p.src == SRC_PROC) && (p.credit_count != 0);
      if (p.record_lost) begin
        credit = 0;
        result = R_REC_ERR;
        return;
      end
      case (p.kind())
        KIND_INGRESS: begin
          exc = p.route.err;
          hit = p.route.hit && !exc;
          cls_now = (hit && p.route.result.cls_valid) ? p.route.result.cls : class_map[p.dscp];
          enq.desc.cls = CLASS_W'(cls_now);
          if (hit) begin
            enq.desc.out_port = p.route.result.out_port;
            enq.desc.out_if   = p.route.result.out_if;
          end
          if (exc) begin
            enq_valid = exception_to_proc;
            result = exception_to_proc ? R_PROC_EXC : R_DROP_EXC;
            enq.desc.flags.exc = 1;
          end else if (!hit) begin
            enq_valid = noroute_to_proc;
            result = noroute_to_proc ? R_PROC_NOROUTE : R_DROP_NOROUTE;
          end else if (p.route.result.action == RT_FORWARD) begin
            enq_valid = 1;
            enq.qid.kind = QK_VOQ;
            enq.qid.index = QIDX_W'(p.route.result.out_port * 8 + cls_now);
            result = R_VOQ;
          end else if (p.route.result.action == RT_PROC) begin
            enq_valid = 1;
            result = R_PROC_ROUTE;
          end else begin
            result = R_DROP_ROUTE;
          end
        end
        KIND_EGRESS: begin
          enq_valid = 1;
          enq.qid.kind = QK_BE;
          enq.qid.index = QIDX_W'(p.out_if * 4 + (p.hash % 4));
          result = R_BE;
        end
        KIND_DIRECT: begin
          enq_valid = 1;
          enq.qid = p.qid;
          result = R_DIRECT;
          if (p.qid.kind == QK_VOQ) begin
            enq.desc.out_port = PORT_W'(p.qid.index / 8);
            enq.desc.cls = CLASS_W'(p.qid.index % 8);
          end else if (p.qid.kind == QK_BE) begin
            enq.desc.out_if = IF_W'(p.qid.index / 4);
          end
        end
        default: result = R_DROP_CMD;
      endcase
      drop = !enq_valid;
      if (!enq_valid) enq = '0;
      else enq.desc.flags.cpu = (enq.qid.kind == QK_PROC);
    endfunction
  endclass

endpackage
