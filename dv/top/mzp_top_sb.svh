// Scoreboards of the output ports

class mzp_top_sb extends mzp_fab_sink;
  mzp_expect expected[int unsigned];
  int unsigned flows[string][$];
  int unsigned seen[dest_e];
  int unsigned protocols[string];
  int unsigned errors;
  int unsigned lost;
  int unsigned lost_chunks;
  int unsigned bad_packets;
  int unsigned bad_restamped;
  int unsigned bad_unknown;
  bit allow_bad;
  bit bad_data_ok;
  bit allow_loss;
  int unsigned allowed_losses;
  longint unsigned last_progress;
  longint unsigned out_bytes[dest_e];
  longint unsigned out_first[dest_e];
  longint unsigned out_last[dest_e];
  longint unsigned latency_sum;
  longint unsigned latency_count;
  longint unsigned latency_min;
  longint unsigned latency_max;
  mzp_pcap_writer pcap;

  // Cover points of the test plan
  covergroup cg_top_departure with function sample (int dest, bit v6, bit bad);
    cp_dest: coverpoint dest {bins fabric = {DEST_FABRIC}; bins line = {DEST_LINE}; bins proc = {DEST_PROC};}
    cp_family: coverpoint v6 {bins ipv4 = {1'b0}; bins ipv6 = {1'b1};}
    x_dest_family: cross cp_dest, cp_family;
    cp_bad: coverpoint bad {bins clean = {1'b0}; bins bad = {1'b1};}
  endgroup

  function new();
    cg_top_departure = new;
    errors = 0;
    lost = 0;
    lost_chunks = 0;
    bad_packets = 0;
    bad_restamped = 0;
    bad_unknown = 0;
    allow_bad = 1'b0;
    allow_loss = 1'b0;
    allowed_losses = 0;
    last_progress = 0;
    latency_sum = 0;
    latency_count = 0;
    latency_min = 0;
    latency_max = 0;
    pcap = null;
  endfunction

  string first_error;

  function void error(string text);
    if (errors == 0) first_error = text;
    errors++;
    if (errors <= 20) $display("ERROR scoreboard: %s", text);
  endfunction

  virtual function void fabric_error(string text);
    error({"fabric: ", text});
  endfunction

  function string dest_name(dest_e dest);
    case (dest)
      DEST_FABRIC: return "fabric";
      DEST_LINE: return "line";
      DEST_PROC: return "processor";
      default: return "drop";
    endcase
  endfunction

  function void add(mzp_expect exp);
    if (exp.dest == DEST_DROP) return;
    if (expected.exists(exp.pkt.id)) error($sformatf("packet %0d predicted twice", exp.pkt.id));
    expected[exp.pkt.id] = exp;
    flows[exp.flow].push_back(exp.pkt.id);
  endfunction

  function int unsigned outstanding();
    return expected.num();
  endfunction

  // Forget every prediction, for a reset that abandons the packets in flight
  function void abandon();
    lost += expected.num();
    expected.delete();
    flows.delete();
  endfunction

  // Count the line protocols that the pcap check compares
  function void count_protocol(mzp_packet pkt);
    ip_info_t ip;
    string name;
    ip = pkt.info();
    name = (ip.version == 4) ? "ip" : "ipv6";
    protocols[name] = protocols.exists(name) ? protocols[name] + 1 : 1;
    case (ip.proto)
      PROTO_TCP: name = "tcp";
      PROTO_UDP: name = "udp";
      PROTO_ICMP: name = "icmp";
      PROTO_ICMP6: name = "icmpv6";
      default: name = "other";
    endcase
    protocols[name] = protocols.exists(name) ? protocols[name] + 1 : 1;
  endfunction

  // The datagram bytes of a copy that lie in its first chunk, which its descriptor names
  function bit head_agrees(mzp_expect exp, mzp_packet pkt);
    int unsigned bytes;
    if (exp.pkt.size() != pkt.size()) return 1'b0;
    bytes = (pkt.size() < CHUNK_BYTES - IH_BYTES) ? pkt.size() : CHUNK_BYTES - IH_BYTES;
    for (int i = 0; i < bytes; i++) if (exp.pkt.data[i] != pkt.data[i]) return 1'b0;
    return 1'b1;
  endfunction

  function bit leaves_here(mzp_expect exp, dest_e dest, int unsigned port, mzp_packet pkt);
    return exp.dest == dest && exp.port == port && exp.pkt.size() == pkt.size();
  endfunction

  // Find the prediction of a marked copy when marked data may be taken as bad. A copy that reads
  // past an uncorrectable chunk link takes the rest of its bytes from whatever chunk the link
  // named, stamp included, so the stamp alone can name another packet. Take the stamp's packet
  // when it leaves here with this length and first chunk, then any such packet, then the stamp's
  // packet when it leaves here with this length (a read error inside the first chunk) or has this
  // first chunk (a copy on the wrong port, which the checks below report).
  function bit find_marked(dest_e dest, int unsigned port, mzp_packet pkt, inout int unsigned id);
    int unsigned stamp;
    stamp = id;
    if (expected.exists(stamp) && leaves_here(expected[stamp], dest, port, pkt) &&
        head_agrees(expected[stamp], pkt)) begin
      return 1'b1;
    end
    foreach (expected[other]) begin
      if (leaves_here(expected[other], dest, port, pkt) && head_agrees(expected[other], pkt)) begin
        id = other;
        bad_restamped++;
        return 1'b1;
      end
    end
    return expected.exists(stamp) &&
        (leaves_here(expected[stamp], dest, port, pkt) || head_agrees(expected[stamp], pkt));
  endfunction

  function void observe(dest_e dest, int unsigned port, mzp_packet pkt, bit has_ih, mzp_ih_t ih,
                        bit bad, longint unsigned cycle);
    int unsigned id;
    mzp_expect exp;
    string where;
    id = pkt.read_stamp();
    where = $sformatf("%s port %0d", dest_name(dest), port);
    last_progress = cycle;
    seen[dest] = seen.exists(dest) ? seen[dest] + 1 : 1;
    if (!out_first.exists(dest)) begin
      out_first[dest] = cycle;
      out_bytes[dest] = 0;
    end
    out_last[dest] = cycle;
    out_bytes[dest] += pkt.size();
    if (bad && bad_data_ok && !find_marked(dest, port, pkt, id)) begin
      bad_packets++;
      bad_unknown++;
      return;
    end
    if (!expected.exists(id)) begin
      error($sformatf("unexpected packet on %s (stamp %0d, %0d bytes)", where, id, pkt.size()));
      return;
    end
    exp = expected[id];
    pkt.id = id;
    cg_top_departure.sample(int'(dest), pkt.info().version == 6, bad);

    // Latency from the last beat on the line input to the departure
    if (exp.pkt.done_cycle != 0 && cycle > exp.pkt.done_cycle) begin
      longint unsigned latency;
      latency = cycle - exp.pkt.done_cycle;
      if (latency_count == 0 || latency < latency_min) latency_min = latency;
      if (latency > latency_max) latency_max = latency;
      latency_sum += latency;
      latency_count++;
    end
    if (exp.dest != dest || exp.port != port) begin
      error($sformatf(
            "%s left on %s, expected %s port %0d",
            exp.pkt.describe(),
            where,
            dest_name(
                exp.dest
            ),
            exp.port
            ));
    end
    if (pkt.data != exp.pkt.data && !(bad && bad_data_ok)) begin
      error($sformatf(
            "%s left on %s with different bytes (%0d seen)", exp.pkt.describe(), where, pkt.size()
            ));
    end
    if (has_ih) check_ih(exp, ih);
    if (bad) begin
      bad_packets++;
      if (!allow_bad && !exp.bad && !exp.may_be_bad) begin
        error($sformatf("%s left on %s marked bad", exp.pkt.describe(), where));
      end
    end else if (exp.bad) begin
      error($sformatf("%s left on %s without its bad mark", exp.pkt.describe(), where));
    end

    // Check the order within the flow
    if (flows[exp.flow].size() == 0 || flows[exp.flow][0] != id) begin
      if (!allow_loss) begin
        error($sformatf(
              "%s left out of order in flow %s (head is packet %0d)",
              exp.pkt.describe(),
              exp.flow,
              flows[exp.flow].size() ? flows[exp.flow][0] : -1
              ));
      end
      while (flows[exp.flow].size() > 0 && flows[exp.flow][0] != id) begin
        int unsigned skipped;
        skipped = flows[exp.flow].pop_front();
        lost++;
        if (expected.exists(skipped)) begin
          lost_chunks += (expected[skipped].pkt.size() + IH_BYTES + 255) / 256;
        end
        expected.delete(skipped);
      end
    end
    if (flows[exp.flow].size() > 0) void'(flows[exp.flow].pop_front());
    expected.delete(id);
    if (dest == DEST_LINE) begin
      count_protocol(pkt);
      if (pcap != null) pcap.write(pkt, cycle);
    end
  endfunction

  function void check_ih(mzp_expect exp, mzp_ih_t ih);
    mzp_ih_t want;
    want = exp.ih;
    if (ih.len != want.len || ih.cmd != want.cmd || ih.src != want.src ||
        ih.qkind != want.qkind || ih.qindex != want.qindex || ih.credit_count != 0 ||
        ih.credit_queue != 0) begin
      error($sformatf(
            "%s: IH len %0d src %0d cmd %0d queue %0d.%0d, expected %0d %0d %0d %0d.%0d",
            exp.pkt.describe(),
            ih.len,
            ih.src,
            ih.cmd,
            ih.qkind,
            ih.qindex,
            want.len,
            want.src,
            want.cmd,
            want.qkind,
            want.qindex
            ));
    end
    if (exp.check_ih && (ih.out_port != want.out_port || ih.out_if != want.out_if ||
                         ih.cls != want.cls || ih.flow_hash != want.flow_hash ||
                         ih.in_if != want.in_if || ih.in_port != want.in_port ||
                         ih.flow_id != want.flow_id || ih.flags != want.flags)) begin
      error($sformatf(
            "%s: IH port %0d if %0d to %0d.%0d class %0d hash %03x flow %0d flags %05b, expected port %0d if %0d to %0d.%0d class %0d hash %03x flow %0d flags %05b",
            exp.pkt.describe(),
            ih.in_port,
            ih.in_if,
            ih.out_port,
            ih.out_if,
            ih.cls,
            ih.flow_hash,
            ih.flow_id,
            ih.flags,
            want.in_port,
            want.in_if,
            want.out_port,
            want.out_if,
            want.cls,
            want.flow_hash,
            want.flow_id,
            want.flags
            ));
    end
  endfunction

  virtual function void take_cell_packet(int unsigned dst, mzp_ih_t ih, mzp_packet pkt, bit bad,
                                         longint unsigned cycle);
    observe(DEST_FABRIC, dst, pkt, 1'b1, ih, bad, cycle);
  endfunction

  // Report what never came
  function void final_check();
    int unsigned shown;
    shown = 0;
    if (expected.num() > allowed_losses || (!allow_loss && expected.num() > 0)) begin
      foreach (expected[id]) begin
        if (shown++ < 8) begin
          error($sformatf(
                "%s never left (expected on %s port %0d)",
                expected[id].pkt.describe(),
                dest_name(
                    expected[id].dest
                ),
                expected[id].port
                ));
        end
      end
      error($sformatf("%0d predicted packets missing", expected.num()));
    end
  endfunction
endclass

// Adapters from the stream monitors
class mzp_line_sink extends mzp_pkt_sink;
  mzp_top_sb sb;
  function new(mzp_top_sb sb);
    this.sb = sb;
  endfunction
  virtual function void take(mzp_packet pkt, bit tuser, longint unsigned cycle);
    sb.observe(DEST_LINE, pkt.out_if, pkt, 1'b0, '0, tuser, cycle);
  endfunction
endclass

class mzp_proc_sink extends mzp_pkt_sink;
  mzp_top_sb   sb;
  int unsigned credits_due[$];
  function new(mzp_top_sb sb);
    this.sb = sb;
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
    credits_due.push_back(ih.qindex);
    sb.observe(DEST_PROC, ih.qindex, datagram, 1'b1, ih, tuser, cycle);
  endfunction
endclass
