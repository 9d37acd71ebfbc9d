// Scoreboards of the output ports

typedef class mzp_top_sb;

// One answer that a packet may leave with, and the table versions that give it
class mzp_sb_answer;
  string outcome;
  string signature;
  mzp_class_copy left[$];
  int unsigned first;
  int unsigned last;
  bit consistent;

  // Copies still due, apart from those that may be lost or never leave
  function int unsigned required();
    required = 0;
    foreach (left[i]) if (left[i].dest != DEST_DROP && !left[i].optional) required++;
  endfunction

  function int unsigned leaving();
    leaving = 0;
    foreach (left[i]) if (left[i].dest != DEST_DROP) leaving++;
  endfunction
endclass

// Every answer of one packet. Packets that the model gives one answer are checked for order
// against the other copies of their flow; packets with several answers only never to overtake.
class mzp_sb_entry;
  mzp_packet pkt;
  class_input_t in;
  bit versioned;
  longint unsigned start;
  longint unsigned left_at;
  bit complete;
  mzp_sb_answer answers[$];

  function bit certain();
    return answers.size() == 1 && !versioned;
  endfunction
endclass

// Scoreboard of one output port: the copies that the model sends there, their bytes, header,
// bad mark and order
class mzp_port_sb;
  mzp_top_sb hub;
  dest_e dest;
  string name;
  int unsigned order[string][$];
  int unsigned last_id[string];
  int unsigned seen;
  int unsigned errors;
  longint unsigned bytes;
  longint unsigned first;
  longint unsigned last;

  function new(mzp_top_sb hub, dest_e dest, string name);
    this.hub = hub;
    this.dest = dest;
    this.name = name;
    seen = 0;
    errors = 0;
    bytes = 0;
    first = 0;
    last = 0;
  endfunction

  function void error(string text);
    errors++;
    hub.error({name, ": ", text});
  endfunction

  // A copy that must keep its place in the flow
  function void enlist(int unsigned id, mzp_class_copy copy);
    order[copy.order].push_back(id);
    copy.ordered = 1'b1;
  endfunction

  function void forget_all();
    order.delete();
    last_id.delete();
  endfunction

  // Rebuild each flow's queue without the packet, because Verilator's C++ cannot delete from a
  // queue that it reaches through a loop over the flows
  function void withdraw(int unsigned id);
    string flows[$];
    foreach (order[flow]) flows.push_back(flow);
    foreach (flows[k]) begin
      int unsigned kept[$];
      foreach (order[flows[k]][i]) if (order[flows[k]][i] != id) kept.push_back(order[flows[k]][i]);
      order[flows[k]] = kept;
    end
  endfunction

  function string copies_text(mzp_sb_entry entry);
    string text;
    text = "";
    foreach (entry.answers[a]) begin
      foreach (entry.answers[a].left[i]) begin
        text = {
          text,
          $sformatf(" %s port %0d %s", hub.dest_name(entry.answers[a].left[i].dest),
                    entry.answers[a].left[i].port, entry.answers[a].left[i].describe())
        };
      end
    end
    return (text == "") ? " none" : text;
  endfunction

  function int find_copy(mzp_class_copy list[$], int unsigned port, bit has_ih, mzp_ih_t ih,
                         bit strict);
    foreach (list[i]) begin
      if (list[i].dest != dest || list[i].port != port) continue;
      if (has_ih && (ih.qkind != list[i].kind || ih.qindex != list[i].qindex)) continue;
      if (strict && has_ih && (ih.flags != list[i].flags || ih.flow_id != list[i].flow_id ||
                               (list[i].check_cls && ih.cls != list[i].cls) ||
                               (list[i].kind == QK_VOQ && ih.out_port != list[i].out_port)))
        continue;
      return i;
    end
    return -1;
  endfunction

  // The datagram bytes of a copy that lie in its first chunk, which its descriptor names
  function bit head_agrees(mzp_packet want, mzp_packet pkt);
    int unsigned count;
    if (want.size() != pkt.size()) return 1'b0;
    count = (pkt.size() < CHUNK_BYTES - IH_BYTES) ? pkt.size() : CHUNK_BYTES - IH_BYTES;
    for (int i = 0; i < count; i++) if (want.data[i] != pkt.data[i]) return 1'b0;
    return 1'b1;
  endfunction

  function bit due_here(int unsigned id, int unsigned port, mzp_packet pkt);
    mzp_sb_entry entry;
    entry = hub.entries[id];
    if (entry.pkt.size() != pkt.size()) return 1'b0;
    foreach (entry.answers[a]) begin
      foreach (entry.answers[a].left[i]) begin
        if (entry.answers[a].left[i].dest == dest && entry.answers[a].left[i].port == port)
          return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Find the prediction of a marked copy when marked data may be taken as bad. A copy that reads
  // past an uncorrectable chunk link takes the rest of its bytes from whatever chunk the link
  // named, stamp included, so the stamp alone can name another packet. Take the stamp's packet
  // when it is due here with this length and first chunk, then any such packet, then the stamp's
  // packet when it is due here with this length (a read error inside the first chunk) or has this
  // first chunk (a copy on the wrong port, which the checks below report).
  function bit find_marked(int unsigned port, mzp_packet pkt, inout int unsigned id);
    int unsigned stamp;
    stamp = id;
    if (hub.entries.exists(stamp) && due_here(stamp, port, pkt) &&
        head_agrees(hub.entries[stamp].pkt, pkt)) begin
      return 1'b1;
    end
    foreach (hub.entries[other]) begin
      if (due_here(other, port, pkt) && head_agrees(hub.entries[other].pkt, pkt)) begin
        id = other;
        hub.bad_restamped++;
        return 1'b1;
      end
    end
    return hub.entries.exists(stamp) &&
        (due_here(stamp, port, pkt) || head_agrees(hub.entries[stamp].pkt, pkt));
  endfunction

  // Take the copy that this departure is from every live answer that holds it
  function mzp_class_copy take_copy(mzp_sb_entry entry, int unsigned port, bit has_ih, mzp_ih_t ih,
                                    string where);
    mzp_class_copy copy;
    bit strict;
    int pick;
    copy = null;
    strict = !entry.certain();
    foreach (entry.answers[a]) begin
      mzp_sb_answer answer;
      answer = entry.answers[a];
      if (!answer.consistent) continue;
      if (entry.versioned && !hub.eligible(answer, entry.start, entry.left_at)) begin
        answer.consistent = 1'b0;
        continue;
      end
      pick = find_copy(answer.left, port, has_ih, ih, strict);
      if (pick < 0) begin
        if (strict) answer.consistent = 1'b0;
        continue;
      end
      if (copy == null) copy = answer.left[pick];
      answer.left.delete(pick);
    end
    if (copy != null) begin
      hub.copy_gone(entry, copy);
      return copy;
    end

    // No answer gives this copy; a packet of one answer is charged with its next copy
    if (strict) begin
      error($sformatf(
            "%s in the block from cycle %0d left on %s queue %0d.%0d flags %05b class %0d flow %0d, which no live answer gives:%s",
            entry.pkt.describe(), entry.start, where, ih.qkind, ih.qindex, ih.flags, ih.cls,
            ih.flow_id, hub.answers_text(entry)));
      hub.forget(entry.pkt.id);
      return null;
    end
    error($sformatf("%s (%s) left on %s queue %0d.%0d, expected%s", entry.pkt.describe(),
                    entry.answers[0].outcome, where, ih.qkind, ih.qindex, copies_text(entry)));
    foreach (entry.answers[0].left[i]) begin
      if (entry.answers[0].left[i].dest != DEST_DROP) begin
        copy = entry.answers[0].left[i];
        hub.copy_gone(entry, copy);
        entry.answers[0].left.delete(i);
        return copy;
      end
    end
    return null;
  endfunction

  function void observe(int unsigned port, mzp_packet pkt, bit has_ih, mzp_ih_t ih, bit bad,
                        longint unsigned cycle);
    int unsigned id;
    mzp_sb_entry entry;
    mzp_class_copy copy;
    string where;
    id = pkt.read_stamp();
    where = $sformatf("%s port %0d", name, port);

    // Rates of the port
    if (seen == 0) first = cycle;
    seen++;
    last = cycle;
    bytes += pkt.size();
    hub.departed(dest, pkt.size(), cycle);
    if (bad && hub.bad_data_ok && !find_marked(port, pkt, id)) begin
      hub.bad_packets++;
      hub.bad_unknown++;
      return;
    end
    if (!hub.entries.exists(id)) begin
      error($sformatf("unexpected copy on %s (stamp %0d, %0d bytes, queue %0d.%0d)", where, id,
                      pkt.size(), ih.qkind, ih.qindex));
      return;
    end
    entry = hub.entries[id];
    pkt.id = id;
    if (entry.left_at == 0) entry.left_at = cycle;
    hub.cg_top_departure.sample(int'(dest), pkt.info().version == 6, bad);
    hub.latency(entry.pkt, cycle);
    copy = take_copy(entry, port, has_ih, ih, where);
    if (copy == null) return;

    // Bytes, header and bad mark of the copy
    if (pkt.data != entry.pkt.data && !(bad && hub.bad_data_ok)) begin
      error($sformatf("%s left on %s with different bytes (%0d seen)", entry.pkt.describe(), where,
                      pkt.size()));
    end
    if (has_ih) begin
      if (copy.full_ih) check_full_ih(entry.pkt, copy, ih);
      else check_ih(entry, copy, ih);
    end
    if (bad) begin
      hub.bad_packets++;
      if (!hub.allow_bad && !copy.bad && !copy.may_be_bad) begin
        error($sformatf("%s left on %s marked bad", entry.pkt.describe(), where));
      end
    end else if (copy.bad) begin
      error($sformatf("%s left on %s without its bad mark", entry.pkt.describe(), where));
    end

    check_order(entry, copy, id);
    void'(hub.settle(id, 1'b0));
    if (dest == DEST_LINE) begin
      hub.count_protocol(pkt);
      if (hub.pcap != null) hub.pcap.write(pkt, cycle);
    end
  endfunction

  // Copies of one answer keep their place in the flow; those of several answers never overtake
  function void check_order(mzp_sb_entry entry, mzp_class_copy copy, int unsigned id);
    if (copy.ordered) begin
      if (order[copy.order].size() == 0 || order[copy.order][0] != id) begin
        if (!hub.allow_loss) begin
          error($sformatf("%s left out of order in flow %s (head is packet %0d)",
                          entry.pkt.describe(), copy.order,
                          order[copy.order].size() ? order[copy.order][0] : -1));
        end
        while (order[copy.order].size() > 0 && order[copy.order][0] != id) begin
          hub.skip(order[copy.order].pop_front(), dest, copy.order);
        end
      end
      if (order[copy.order].size() > 0) void'(order[copy.order].pop_front());
    end else if (last_id.exists(copy.order) && last_id[copy.order] > id) begin
      error($sformatf("%s left after packet %0d in %s", entry.pkt.describe(), last_id[copy.order],
                      copy.order));
    end
    if (!last_id.exists(copy.order) || last_id[copy.order] < id) last_id[copy.order] = id;
  endfunction

  // Every field of the header that output segmentation rebuilds from the descriptor
  function void check_full_ih(mzp_packet pkt, mzp_class_copy copy, mzp_ih_t ih);
    mzp_ih_t want;
    want = copy.ih;
    if (ih.len != want.len || ih.cmd != want.cmd || ih.src != want.src ||
        ih.qkind != want.qkind || ih.qindex != want.qindex || ih.credit_count != 0 ||
        ih.credit_queue != 0) begin
      error($sformatf("%s: IH len %0d src %0d cmd %0d queue %0d.%0d, expected %0d %0d %0d %0d.%0d",
                      pkt.describe(), ih.len, ih.src, ih.cmd, ih.qkind, ih.qindex, want.len,
                      want.src, want.cmd, want.qkind, want.qindex));
    end
    if (copy.check_all_ih && (ih.out_port != want.out_port || ih.out_if != want.out_if ||
                              ih.cls != want.cls || ih.flow_hash != want.flow_hash ||
                              ih.in_if != want.in_if || ih.in_port != want.in_port ||
                              ih.flow_id != want.flow_id || ih.flags != want.flags)) begin
      error($sformatf(
            "%s: IH port %0d if %0d to %0d.%0d class %0d hash %03x flow %0d flags %05b, expected port %0d if %0d to %0d.%0d class %0d hash %03x flow %0d flags %05b",
            pkt.describe(), ih.in_port, ih.in_if, ih.out_port, ih.out_if, ih.cls, ih.flow_hash,
            ih.flow_id, ih.flags, want.in_port, want.in_if, want.out_port, want.out_if, want.cls,
            want.flow_hash, want.flow_id, want.flags));
    end
  endfunction

  // Fields of the header that resolution sets for each copy
  function void check_ih(mzp_sb_entry entry, mzp_class_copy copy, mzp_ih_t ih);
    if (ih.flags != copy.flags || ih.flow_id != copy.flow_id ||
        (copy.check_cls && ih.cls != copy.cls) ||
        (copy.kind == QK_VOQ && ih.out_port != copy.out_port)) begin
      error($sformatf(
            "%s (%s) %s: IH flags %05b flow %0d class %0d port %0d, expected flags %05b flow %0d class %0d port %0d",
            entry.pkt.describe(), entry.answers[0].outcome, copy.describe(), ih.flags,
            ih.flow_id, ih.cls, ih.out_port, copy.flags, copy.flow_id, copy.cls, copy.out_port));
    end
    if (entry.versioned && (ih.len != LEN_W'(entry.pkt.size()) ||
                            ih.flow_hash != HASH_W'(entry.pkt.flow_hash()))) begin
      error($sformatf("%s: IH length %0d hash %03x, expected %0d %03x", entry.pkt.describe(),
                      ih.len, ih.flow_hash, entry.pkt.size(), HASH_W'(entry.pkt.flow_hash())));
    end
  endfunction
endclass

// The predictions of the model, each packet with every answer it may leave with, and the
// scoreboards of the line, fabric and processor outputs that check them
class mzp_top_sb extends mzp_fab_sink;
  mzp_sb_entry entries[int unsigned];
  mzp_port_sb ports[dest_e];

  // The single departure of each one-copy prediction, for tests that look at what is due
  mzp_expect expected[int unsigned];

  // Copies still due of the packets with one answer, and the packets with several, which
  // the drains ask about every cycle
  int unsigned certain_due;
  bit uncertain[int unsigned];

  // Table versions: each starts when its switching command is pushed, and the one before ends
  // when the queue is seen empty behind it
  longint unsigned pushed[$];
  longint unsigned settled_at[$];

  // Counts of the run
  int unsigned seen[dest_e];
  int unsigned protocols[string];
  int unsigned packets;
  int unsigned copies;
  int unsigned copies_seen;
  int unsigned copies_expected;
  int unsigned checked;
  int unsigned overlapped;
  int unsigned old_seen;
  int unsigned new_seen;
  int unsigned dropped;
  int unsigned optional_lost;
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
  string first_error;

  // Cover points of the test plan
  covergroup cg_top_departure with function sample (int dest, bit v6, bit bad);
    cp_dest: coverpoint dest {bins fabric = {DEST_FABRIC}; bins line = {DEST_LINE}; bins proc = {DEST_PROC};}
    cp_family: coverpoint v6 {bins ipv4 = {1'b0}; bins ipv6 = {1'b1};}
    x_dest_family: cross cp_dest, cp_family;
    cp_bad: coverpoint bad {bins clean = {1'b0}; bins bad = {1'b1};}
  endgroup

  function new();
    cg_top_departure = new;
    ports[DEST_LINE] = new(this, DEST_LINE, "line");
    ports[DEST_FABRIC] = new(this, DEST_FABRIC, "fabric");
    ports[DEST_PROC] = new(this, DEST_PROC, "processor");
    pushed.push_back(0);
    settled_at.push_back(0);
    packets = 0;
    copies = 0;
    copies_seen = 0;
    copies_expected = 0;
    checked = 0;
    overlapped = 0;
    old_seen = 0;
    new_seen = 0;
    dropped = 0;
    optional_lost = 0;
    errors = 0;
    lost = 0;
    lost_chunks = 0;
    bad_packets = 0;
    bad_restamped = 0;
    bad_unknown = 0;
    allow_bad = 1'b0;
    bad_data_ok = 1'b0;
    allow_loss = 1'b0;
    allowed_losses = 0;
    last_progress = 0;
    latency_sum = 0;
    latency_count = 0;
    latency_min = 0;
    latency_max = 0;
    pcap = null;
    first_error = "";
    certain_due = 0;
  endfunction

  // Note a new entry in the counts that outstanding() reads
  function void track(mzp_sb_entry entry);
    if (entry.certain()) certain_due += entry.answers[0].required();
    else uncertain[entry.pkt.id] = 1'b1;
  endfunction

  // A required copy of a one-answer packet has left or was passed over
  function void copy_gone(mzp_sb_entry entry, mzp_class_copy copy);
    if (entry.certain() && copy.dest != DEST_DROP && !copy.optional && certain_due > 0) begin
      certain_due--;
    end
  endfunction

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

  function string signature_of(mzp_class_copy list[$], string outcome);
    string text;
    text = outcome;
    foreach (list[i]) begin
      text = {
        text,
        $sformatf(" %0d.%0d.%0d.%0d.%0d.%0d", list[i].dest, list[i].port, list[i].qindex,
                  list[i].flags, list[i].cls, list[i].flow_id)
      };
    end
    return text;
  endfunction

  function mzp_sb_answer answer_of(mzp_class_copy list[$], string outcome);
    mzp_sb_answer answer;
    answer = new();
    answer.outcome = outcome;
    answer.first = version();
    answer.last = version();
    answer.consistent = 1'b1;
    foreach (list[i]) answer.left.push_back(list[i]);
    answer.signature = signature_of(list, outcome);
    return answer;
  endfunction

  function mzp_sb_entry new_entry(mzp_packet pkt);
    mzp_sb_entry entry;
    if (entries.exists(pkt.id)) error($sformatf("packet %0d predicted twice", pkt.id));
    entry = new();
    entry.pkt = pkt;
    entry.versioned = 1'b0;
    entry.start = 0;
    entry.left_at = 0;
    entry.complete = 1'b0;
    packets++;
    return entry;
  endfunction

  // A packet that leaves as one copy at most
  function void add(mzp_expect exp);
    mzp_sb_entry entry;
    mzp_class_copy copy;
    mzp_class_copy list[$];
    if (exp.dest == DEST_DROP) return;
    entry = new_entry(exp.pkt);
    copy = new();
    copy.dest = exp.dest;
    copy.port = exp.port;
    copy.kind = mzp_qkind_e'(exp.ih.qkind);
    copy.qindex = exp.ih.qindex;
    copy.flags = exp.ih.flags;
    copy.cls = exp.ih.cls;
    copy.flow_id = exp.ih.flow_id;
    copy.out_port = exp.ih.out_port;
    copy.out_if = exp.ih.out_if;
    copy.check_cls = 1'b0;
    copy.optional = 1'b0;
    copy.order = exp.flow;
    copy.full_ih = 1'b1;
    copy.check_all_ih = exp.check_ih;
    copy.ih = exp.ih;
    copy.bad = exp.bad;
    copy.may_be_bad = exp.may_be_bad;
    list.push_back(copy);
    entry.answers.push_back(answer_of(list, exp.reason));
    entries[exp.pkt.id] = entry;
    expected[exp.pkt.id] = exp;
    copies_expected++;
    ports[copy.dest].enlist(exp.pkt.id, copy);
    track(entry);
  endfunction

  // A packet and every copy it leaves as; an alternative holds the answer of the table before
  // an update, which the packet may see instead
  function void add_copies(mzp_class_expect exp);
    mzp_sb_entry entry;
    if (exp.copies.size() == 0 && !exp.has_alternative) return;
    entry = new_entry(exp.pkt);
    if (exp.has_alternative) entry.answers.push_back(answer_of(exp.alternative,
                                                               exp.alternative_outcome));
    entry.answers.push_back(answer_of(exp.copies, exp.outcome));
    copies_expected += exp.copies.size();
    if (!exp.has_alternative) begin
      foreach (exp.copies[i]) begin
        if (exp.copies[i].dest != DEST_DROP && !exp.copies[i].optional) begin
          ports[exp.copies[i].dest].enlist(exp.pkt.id, exp.copies[i]);
        end
      end
    end
    entries[exp.pkt.id] = entry;
    track(entry);
  endfunction

  // A packet whose answer may change with every table version live while it is in the block
  function void add_versioned(mzp_packet pkt, class_input_t in, mzp_class_expect exp,
                              longint unsigned cycle);
    mzp_sb_entry entry;
    entry = new_entry(pkt);
    entry.in = in;
    entry.versioned = 1'b1;
    entry.start = cycle;
    entry.answers.push_back(answer_of(exp.copies, exp.outcome));
    copies_expected += exp.copies.size();
    entries[pkt.id] = entry;
    track(entry);
  endfunction

  function int unsigned version();
    return pushed.size() - 1;
  endfunction

  function void open_version(longint unsigned at);
    pushed.push_back(at);
    settled_at.push_back('1);
  endfunction

  function void close_version(longint unsigned at);
    settled_at[$] = at;
  endfunction

  // The answer of a packet under the version just opened
  function void revise(int unsigned id, mzp_class_expect exp);
    mzp_sb_entry entry;
    entry = entries[id];
    if (entry.answers[$].signature == signature_of(exp.copies, exp.outcome)) begin
      entry.answers[$].last = version();
    end else begin
      entry.answers.push_back(answer_of(exp.copies, exp.outcome));
    end
  endfunction

  // The packet's first beat was taken
  function void started(int unsigned id, longint unsigned at);
    if (entries.exists(id)) entries[id].start = at;
  endfunction

  // Open entries, for the versions that the test opens
  function void open_ids(ref int unsigned ids[$]);
    ids.delete();
    foreach (entries[id]) if (!entries[id].complete) ids.push_back(id);
  endfunction

  // Whether some version that gives this answer was live while the packet was in the block
  function bit eligible(mzp_sb_answer answer, longint unsigned start, longint unsigned stop);
    if (stop == 0) stop = '1;
    if (pushed[answer.first] > stop) return 1'b0;
    if (answer.last + 1 < settled_at.size() && settled_at[answer.last+1] < start) return 1'b0;
    return 1'b1;
  endfunction

  function string answers_text(mzp_sb_entry entry);
    string text;
    text = "";
    foreach (entry.answers[i]) begin
      mzp_sb_answer answer;
      answer = entry.answers[i];
      text = {
        text,
        $sformatf(" [versions %0d-%0d%s%s: %s]", answer.first, answer.last,
                  (!entry.versioned || eligible(answer, entry.start, entry.left_at)) ? "" :
                  ", not live", answer.consistent ? "" : ", ruled out", answer.signature)
      };
    end
    return text;
  endfunction

  // A packet is done when a live answer has no copy left due; count which answer it took
  function bit settle(int unsigned id, bit at_end);
    mzp_sb_entry entry;
    int unsigned live;
    int taken;
    bit more;
    entry = entries[id];
    live  = 0;
    taken = -1;
    more  = 1'b0;
    foreach (entry.answers[i]) begin
      if (entry.versioned && !eligible(entry.answers[i], entry.start, entry.left_at)) continue;
      live++;
      if (!entry.answers[i].consistent) continue;
      if (entry.answers[i].required() == 0 && taken < 0) taken = i;
      if (entry.answers[i].leaving() > 0) more = 1'b1;
    end
    if (taken < 0) return 1'b0;
    if (!entry.complete) begin
      entry.complete = 1'b1;
      checked++;
      if (entry.left_at == 0) dropped++;
      if (live > 1) begin
        overlapped++;
        if (taken == 0) old_seen++;
        else new_seen++;
      end
    end
    if (!more || at_end) begin
      foreach (entry.answers[taken].left[i]) optional_lost++;
      forget(id);
    end
    return 1'b1;
  endfunction

  // A copy passed over in its flow, lost where the test allows loss
  function void skip(int unsigned id, dest_e dest, string flow);
    mzp_sb_entry entry;
    lost++;
    if (!entries.exists(id)) return;
    entry = entries[id];
    lost_chunks += (entry.pkt.size() + IH_BYTES + 255) / 256;
    foreach (entry.answers[a]) begin
      foreach (entry.answers[a].left[i]) begin
        if (entry.answers[a].left[i].dest == dest && entry.answers[a].left[i].order == flow) begin
          copy_gone(entry, entry.answers[a].left[i]);
          entry.answers[a].left.delete(i);
          break;
        end
      end
    end
    foreach (entry.answers[a]) if (entry.answers[a].leaving() > 0) return;
    forget(id);
  endfunction

  // Take back the prediction of a packet that the model now drops
  function void withdraw(int unsigned id);
    forget(id);
    foreach (ports[dest]) ports[dest].withdraw(id);
  endfunction

  function void forget(int unsigned id);
    if (entries.exists(id) && entries[id].certain()) begin
      int unsigned left;
      left = entries[id].answers[0].required();
      certain_due = (certain_due > left) ? certain_due - left : 0;
    end
    entries.delete(id);
    expected.delete(id);
    uncertain.delete(id);
  endfunction

  // Forget every prediction, for tests that account for what is left themselves
  function void forget_all();
    entries.delete();
    expected.delete();
    uncertain.delete();
    certain_due = 0;
    foreach (ports[dest]) ports[dest].forget_all();
  endfunction

  // Stop the order checks of the copies still due
  function void forget_order();
    foreach (ports[dest]) ports[dest].forget_all();
  endfunction

  // Forget every prediction, for a reset that abandons the packets in flight
  function void abandon();
    lost += entries.num();
    forget_all();
  endfunction

  // Copies still due on every port, under the answer with the fewest where a packet has several
  function int unsigned outstanding();
    int unsigned total;
    total = certain_due;
    foreach (uncertain[id]) begin
      int least;
      if (!entries.exists(id) || entries[id].complete) continue;
      least = -1;
      foreach (entries[id].answers[a]) begin
        if (!entries[id].answers[a].consistent) continue;
        if (least < 0 || entries[id].answers[a].required() < least) begin
          least = entries[id].answers[a].required();
        end
      end
      if (least > 0) total += least;
    end
    return total;
  endfunction

  function void departed(dest_e dest, int unsigned size, longint unsigned cycle);
    last_progress = cycle;
    copies_seen++;
    copies++;
    seen[dest] = seen.exists(dest) ? seen[dest] + 1 : 1;
    if (!out_first.exists(dest)) begin
      out_first[dest] = cycle;
      out_bytes[dest] = 0;
    end
    out_last[dest] = cycle;
    out_bytes[dest] += size;
  endfunction

  // Latency from the last beat on the line input to the departure
  function void latency(mzp_packet pkt, longint unsigned cycle);
    longint unsigned value;
    if (pkt.done_cycle == 0 || cycle <= pkt.done_cycle) return;
    value = cycle - pkt.done_cycle;
    if (latency_count == 0 || value < latency_min) latency_min = value;
    if (value > latency_max) latency_max = value;
    latency_sum += value;
    latency_count++;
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

  function void observe(dest_e dest, int unsigned port, mzp_packet pkt, bit has_ih, mzp_ih_t ih,
                        bit bad, longint unsigned cycle);
    ports[dest].observe(port, pkt, has_ih, ih, bad, cycle);
  endfunction

  virtual function void take_cell_packet(int unsigned dst, mzp_ih_t ih, mzp_packet pkt, bit bad,
                                         longint unsigned cycle);
    ports[DEST_FABRIC].observe(dst, pkt, 1'b1, ih, bad, cycle);
  endfunction

  // Report what never came, port by port, apart from copies that may be lost
  function void final_check();
    int unsigned ids[$];
    int unsigned missing[dest_e];
    int unsigned shown;
    int unsigned total;
    shown = 0;
    total = 0;
    foreach (entries[id]) ids.push_back(id);
    foreach (ids[k]) begin
      mzp_sb_entry entry;
      mzp_sb_answer answer;
      if (!entries.exists(ids[k])) continue;
      if (settle(ids[k], 1'b1)) continue;
      entry = entries[ids[k]];
      answer = entry.answers[$];
      foreach (entry.answers[a]) if (entry.answers[a].consistent) answer = entry.answers[a];
      foreach (answer.left[i]) begin
        mzp_class_copy copy;
        copy = answer.left[i];
        if (copy.dest == DEST_DROP || copy.optional) begin
          optional_lost++;
          continue;
        end
        missing[copy.dest] = missing.exists(copy.dest) ? missing[copy.dest] + 1 : 1;
        total++;
        if (total > allowed_losses && shown++ < 8) begin
          ports[copy.dest].error($sformatf("%s (%s) never left on port %0d as %s%s",
                                           entry.pkt.describe(), answer.outcome, copy.port,
                                           copy.describe(), entry.certain() ? "" :
                                           {", answers:", answers_text(entry)}));
        end
      end
    end
    if (total > allowed_losses) begin
      foreach (missing[dest]) begin
        ports[dest].error($sformatf("%0d predicted copies missing", missing[dest]));
      end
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
    sb.ports[DEST_LINE].observe(pkt.out_if, pkt, 1'b0, '0, tuser, cycle);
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
      sb.ports[DEST_PROC].error($sformatf("processor packet of %0d bytes has no IH", pkt.size()));
      return;
    end
    for (int i = 0; i < IH_BYTES; i++) bits[8*i+:8] = pkt.data[i];
    ih = bits;
    datagram = new();
    for (int i = IH_BYTES; i < pkt.size(); i++) datagram.data.push_back(pkt.data[i]);
    credits_due.push_back(ih.qindex);
    sb.ports[DEST_PROC].observe(ih.qindex, datagram, 1'b1, ih, tuser, cycle);
  endfunction
endclass
