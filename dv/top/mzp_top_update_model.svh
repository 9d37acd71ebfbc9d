// Table updates through the update queue and their old-or-new oracle

typedef struct {
  int unsigned table_id;
  int unsigned addr;
  table_word_t data;
} table_write_t;

// One trie node as software keeps it, at its place in a node bank
class mzp_trie_node;
  int unsigned level;
  int unsigned addr;
  bit placed;
  logic [14:0] internal;
  logic [34:0] internal_result[15];
  logic [15:0] external;
  mzp_trie_node child[16];
  logic [34:0] full_result[16];
  int unsigned child_base;
  int unsigned result_base;

  function new(int unsigned level);
    this.level = level;
    addr = 0;
    placed = 1'b0;
    internal = '0;
    external = '0;
    child_base = 0;
    result_base = 0;
  endfunction

  function logic [63:0] word();
    logic [63:0] value;
    value = '0;
    value[14:0] = internal;
    value[30:15] = external;
    value[46:31] = 16'(child_base);
    value[62:47] = 16'(result_base);
    return value;
  endfunction

  function bit empty();
    return internal == '0 && external == '0;
  endfunction
endclass

// Tree Bitmap trie that software changes in place: new nodes and arrays go into free words, one
// node or root word switches, and the words left behind are freed only after a barrier
class mzp_route_trie;
  localparam int unsigned RESULT_MEM = 6;
  localparam int unsigned NUM_MEMS = 7;

  int unsigned node_words;
  mzp_trie_node top[2][int unsigned];
  logic [33:0] root[2][int unsigned];
  bit used[NUM_MEMS][];
  bit freed_before[NUM_MEMS][];
  int unsigned pending_mem[$];
  int unsigned pending_base[$];
  int unsigned pending_count[$];
  int unsigned reused_words;
  int unsigned freed_words;
  bit out_of_words;

  // Words of the update in progress, the one word that switches, and every word as written
  table_write_t writes[$];
  table_write_t switch_write;
  string switch_place;
  int unsigned switch_level;
  mzp_route_builder image;

  function new(int unsigned node_words);
    this.node_words = node_words;
    image = new(node_words);
    for (int m = 0; m < NUM_MEMS; m++) begin
      used[m] = new[node_words];
      freed_before[m] = new[node_words];
    end
    reused_words = 0;
    freed_words  = 0;
    out_of_words = 1'b0;
  endfunction

  // Take over the images that the table was loaded from
  function void import_images(mzp_route_builder built);
    for (int fam = 0; fam < 2; fam++) begin
      foreach (built.root[fam][e]) begin
        logic [33:0] word;
        word = built.root[fam][e];
        root[fam][e] = word;
        image.root[fam][e] = word;
        if (word[33]) used[RESULT_MEM][word[32:17]] = 1'b1;
        if (word[16]) begin
          top[fam][e] = parse(built, 0, word[15:0], fam ? 28 : 4);
          used[0][word[15:0]] = 1'b1;
        end
      end
    end
    for (int b = 0; b < 6; b++) foreach (built.bank[b][a]) image.bank[b][a] = built.bank[b][a];
    foreach (built.result_mem[a]) image.result_mem[a] = built.result_mem[a];
  endfunction

  function mzp_trie_node parse(mzp_route_builder built, int unsigned level, int unsigned addr,
                               int unsigned last);
    mzp_trie_node node;
    logic [63:0] word;
    int unsigned n;
    node = new(level);
    node.addr = addr;
    node.placed = 1'b1;
    word = built.bank[level%6][addr];
    node.internal = word[14:0];
    node.external = word[30:15];
    node.child_base = word[46:31];
    node.result_base = word[62:47];
    n = 0;
    for (int j = 0; j < 15; j++) begin
      if (node.internal[j]) begin
        node.internal_result[j] = built.result_mem[node.result_base+n];
        used[RESULT_MEM][node.result_base+n] = 1'b1;
        n++;
      end
    end
    n = 0;
    for (int v = 0; v < 16; v++) begin
      if (!node.external[v]) continue;
      if (level == last) begin
        node.full_result[v] = built.result_mem[node.child_base+n];
        used[RESULT_MEM][node.child_base+n] = 1'b1;
      end else begin
        node.child[v] = parse(built, level + 1, node.child_base + n, last);
        used[(level+1)%6][node.child_base+n] = 1'b1;
      end
      n++;
    end
    return node;
  endfunction

  // Lowest run of free words, first fit, so that freed words come back soon
  function int unsigned alloc(int unsigned mem, int unsigned count);
    int unsigned base;
    base = 0;
    while (base + count <= node_words) begin
      int unsigned clash;
      clash = '1;
      for (int unsigned a = base; a < base + count; a++) begin
        if (used[mem][a]) begin
          clash = a;
          break;
        end
      end
      if (clash == '1) begin
        for (int unsigned a = base; a < base + count; a++) begin
          used[mem][a] = 1'b1;
          if (freed_before[mem][a]) reused_words++;
        end
        return base;
      end
      base = clash + 1;
    end
    out_of_words = 1'b1;
    return 0;
  endfunction

  function void free_later(int unsigned mem, int unsigned base, int unsigned count);
    if (count == 0) return;
    pending_mem.push_back(mem);
    pending_base.push_back(base);
    pending_count.push_back(count);
  endfunction

  // Give back the words left behind, once a barrier has completed
  function int unsigned reclaim();
    int unsigned words;
    words = 0;
    foreach (pending_mem[i]) begin
      for (int unsigned a = pending_base[i]; a < pending_base[i] + pending_count[i]; a++) begin
        used[pending_mem[i]][a] = 1'b0;
        freed_before[pending_mem[i]][a] = 1'b1;
        words++;
      end
    end
    pending_mem.delete();
    pending_base.delete();
    pending_count.delete();
    freed_words += words;
    return words;
  endfunction

  function int unsigned words_in_use();
    int unsigned total;
    total = 0;
    foreach (used[m]) foreach (used[m][a]) total += used[m][a];
    return total;
  endfunction

  // Queue one word and keep the image in step
  function table_write_t word_write(int unsigned mem, int unsigned addr, logic [63:0] data);
    table_write_t write;
    write.addr = addr;
    write.data = table_word_t'(data);
    if (mem < 6) begin
      write.table_id = TBL_ROUTE_BANK0 + mem;
      image.bank[mem][addr] = data;
    end else if (mem == RESULT_MEM) begin
      write.table_id = TBL_ROUTE_RESULT;
      image.result_mem[addr] = data[34:0];
    end else begin
      write.table_id = (mem == 7) ? TBL_ROUTE_ROOT4 : TBL_ROUTE_ROOT6;
      image.root[mem-7][addr] = data[33:0];
    end
    return write;
  endfunction

  function void emit(int unsigned mem, int unsigned addr, logic [63:0] data);
    writes.push_back(word_write(mem, addr, data));
  endfunction

  function void switch_node(mzp_trie_node node);
    switch_write = word_write(node.level % 6, node.addr, node.word());
    switch_place =
        $sformatf("level-%0d node, bank %0d word %0d", node.level, node.level % 6, node.addr);
    switch_level = node.level;
  endfunction

  function void switch_root(int unsigned fam, int unsigned entry, logic [33:0] word);
    root[fam][entry] = word;
    switch_write = word_write(7 + fam, entry, 64'(word));
    switch_place = $sformatf("IPv%0d root word %0d", fam ? 6 : 4, entry);
    switch_level = '1;
  endfunction

  // New result arrays of a node, written before the switch
  function void new_internal_array(mzp_trie_node node);
    int unsigned n;
    n = $countones(node.internal);
    node.result_base = (n == 0) ? 0 : alloc(RESULT_MEM, n);
    n = 0;
    for (int j = 0; j < 15; j++) begin
      if (node.internal[j]) emit(RESULT_MEM, node.result_base + n++, 64'(node.internal_result[j]));
    end
  endfunction

  function void new_full_array(mzp_trie_node node);
    int unsigned n;
    n = $countones(node.external);
    node.child_base = (n == 0) ? 0 : alloc(RESULT_MEM, n);
    n = 0;
    for (int v = 0; v < 16; v++) begin
      if (node.external[v]) emit(RESULT_MEM, node.child_base + n++, 64'(node.full_result[v]));
    end
  endfunction

  // New child block: existing children are copied word for word, new ones are built below
  function void new_child_block(mzp_trie_node node, int unsigned last);
    int unsigned n;
    int unsigned bank;
    bank = (node.level + 1) % 6;
    n = $countones(node.external);
    node.child_base = (n == 0) ? 0 : alloc(bank, n);
    n = 0;
    for (int v = 0; v < 16; v++) begin
      mzp_trie_node kid;
      if (!node.external[v]) continue;
      kid = node.child[v];
      kid.addr = node.child_base + n++;
      if (!kid.placed) place(kid, last);
      emit(bank, kid.addr, kid.word());
    end
  endfunction

  function void place(mzp_trie_node node, int unsigned last);
    new_internal_array(node);
    if (node.level == last) new_full_array(node);
    else new_child_block(node, last);
    node.placed = 1'b1;
  endfunction

  function int unsigned stride_of(route_t route, int unsigned level);
    return int'((route.addr >> (112 - 4 * level)) & 128'hF);
  endfunction

  // Nodes for a prefix from one level down, not yet placed
  function mzp_trie_node chain(route_t route, int unsigned level, int unsigned last);
    mzp_trie_node node;
    int unsigned  depth;
    int unsigned  value;
    int unsigned  rel;
    node  = new(level);
    depth = 12 + 4 * level;
    value = stride_of(route, level);
    if (route.len < depth + 4) begin
      rel = route.len - depth;
      node.internal[(1<<rel)-1+(value>>(4-rel))] = 1'b1;
      node.internal_result[(1<<rel)-1+(value>>(4-rel))] = route.result;
    end else if (level == last) begin
      node.external[value] = 1'b1;
      node.full_result[value] = route.result;
    end else begin
      node.external[value] = 1'b1;
      node.child[value] = chain(route, level + 1, last);
    end
    return node;
  endfunction

  // Insert a prefix of 13 bits or more. Returns 0 when it is already there.
  function bit insert(route_t route);
    int unsigned  fam;
    int unsigned  last;
    int unsigned  entry;
    mzp_trie_node node;
    fam   = route.v6;
    last  = fam ? 28 : 4;
    entry = int'(route.addr[127:116]);
    writes.delete();

    // A root entry without a level-0 node gets a whole new chain
    if (!top[fam].exists(entry)) begin
      logic [33:0] word;
      node = chain(route, 0, last);
      node.addr = alloc(0, 1);
      place(node, last);
      emit(0, node.addr, node.word());
      top[fam][entry] = node;
      word = root[fam].exists(entry) ? root[fam][entry] : '0;
      word[15:0] = 16'(node.addr);
      word[16] = 1'b1;
      switch_root(fam, entry, word);
      return 1'b1;
    end
    node = top[fam][entry];
    for (int unsigned level = 0; level <= last; level++) begin
      int unsigned depth;
      int unsigned value;
      depth = 12 + 4 * level;
      value = stride_of(route, level);
      if (route.len < depth + 4) begin
        int unsigned rel;
        int unsigned index;
        rel   = route.len - depth;
        index = (1 << rel) - 1 + (value >> (4 - rel));
        if (node.internal[index]) return 1'b0;
        free_later(RESULT_MEM, node.result_base, $countones(node.internal));
        node.internal[index] = 1'b1;
        node.internal_result[index] = route.result;
        new_internal_array(node);
        switch_node(node);
        return 1'b1;
      end
      if (level == last) begin
        if (node.external[value]) return 1'b0;
        free_later(RESULT_MEM, node.child_base, $countones(node.external));
        node.external[value] = 1'b1;
        node.full_result[value] = route.result;
        new_full_array(node);
        switch_node(node);
        return 1'b1;
      end
      if (node.external[value]) begin
        node = node.child[value];
        continue;
      end
      free_later((level + 1) % 6, node.child_base, $countones(node.external));
      node.external[value] = 1'b1;
      node.child[value] = chain(route, level + 1, last);
      new_child_block(node, last);
      switch_node(node);
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // Delete a prefix of 13 bits or more. Returns 0 when it is not there.
  function bit delete_route(route_t route);
    int unsigned fam;
    int unsigned last;
    int unsigned entry;
    int unsigned at;
    bit full;
    mzp_trie_node path[$];
    mzp_trie_node node;
    fam   = route.v6;
    last  = fam ? 28 : 4;
    entry = int'(route.addr[127:116]);
    writes.delete();
    if (!top[fam].exists(entry)) return 1'b0;

    // Find the node that holds the prefix
    node = top[fam][entry];
    full = 1'b0;
    forever begin
      int unsigned depth;
      int unsigned value;
      path.push_back(node);
      depth = 12 + 4 * node.level;
      value = stride_of(route, node.level);
      if (route.len < depth + 4) begin
        int unsigned rel;
        int unsigned index;
        rel   = route.len - depth;
        index = (1 << rel) - 1 + (value >> (4 - rel));
        if (!node.internal[index]) return 1'b0;
        free_later(RESULT_MEM, node.result_base, $countones(node.internal));
        node.internal[index] = 1'b0;
        break;
      end
      if (node.level == last) begin
        if (!node.external[value]) return 1'b0;
        free_later(RESULT_MEM, node.child_base, $countones(node.external));
        node.external[value] = 1'b0;
        full = 1'b1;
        break;
      end
      if (!node.external[value]) return 1'b0;
      node = node.child[value];
    end

    // A node that keeps other prefixes switches to its new array
    if (!node.empty()) begin
      if (full) new_full_array(node);
      else new_internal_array(node);
      switch_node(node);
      return 1'b1;
    end

    // Otherwise unlink empty nodes upward, up to the first that keeps something
    at = path.size() - 1;
    while (at > 0) begin
      mzp_trie_node parent;
      int unsigned  value;
      parent = path[at-1];
      value  = stride_of(route, parent.level);
      free_later((parent.level + 1) % 6, parent.child_base, $countones(parent.external));
      parent.external[value] = 1'b0;
      parent.child[value] = null;
      if (!parent.empty()) begin
        new_child_block(parent, last);
        switch_node(parent);
        return 1'b1;
      end
      at--;
    end
    free_later(0, top[fam][entry].addr, 1);
    top[fam].delete(entry);
    begin
      logic [33:0] word;
      word = root[fam][entry];
      word[16:0] = '0;
      switch_root(fam, entry, word);
    end
    return 1'b1;
  endfunction
endclass

// One answer that a packet may leave with, and the table versions that give it
class mzp_update_answer;
  mzp_class_expect exp;
  int unsigned first;
  int unsigned last;
  bit consistent;
  mzp_class_copy left[$];
endclass

class mzp_update_entry;
  mzp_packet pkt;
  class_input_t in;
  longint unsigned start;
  longint unsigned left_at;
  bit complete;
  mzp_update_answer answers[$];
endclass

// Scoreboard that takes a packet's answer under any table version live while it was in the block
class mzp_update_sb extends mzp_fab_sink;
  mzp_top_env env;
  mzp_update_entry entries[int unsigned];
  longint unsigned pushed[$];
  longint unsigned settled_at[$];
  int unsigned last_id[string];
  int unsigned packets;
  int unsigned copies;
  int unsigned checked;
  int unsigned overlapped;
  int unsigned old_seen;
  int unsigned new_seen;
  int unsigned dropped;
  int unsigned errors;
  longint unsigned last_progress;

  function new(mzp_top_env env);
    this.env = env;
    pushed.push_back(0);
    settled_at.push_back(0);
    packets = 0;
    copies = 0;
    checked = 0;
    overlapped = 0;
    old_seen = 0;
    new_seen = 0;
    dropped = 0;
    errors = 0;
    last_progress = 0;
  endfunction

  function void error(string text);
    errors++;
    env.fail({"scoreboard: ", text});
  endfunction

  virtual function void fabric_error(string text);
    error({"fabric: ", text});
  endfunction

  function int unsigned version();
    return pushed.size() - 1;
  endfunction

  // A new version starts when its switching command is pushed, and the one before ends when the
  // queue is seen empty behind it
  function void open_version(longint unsigned at);
    pushed.push_back(at);
    settled_at.push_back('1);
  endfunction

  function void close_version(longint unsigned at);
    settled_at[$] = at;
  endfunction

  function string signature(mzp_class_expect exp);
    string text;
    text = exp.outcome;
    foreach (exp.copies[i]) begin
      text = {
        text,
        $sformatf(
            " %0d.%0d.%0d.%0d.%0d.%0d",
            exp.copies[i].dest,
            exp.copies[i].port,
            exp.copies[i].qindex,
            exp.copies[i].flags,
            exp.copies[i].cls,
            exp.copies[i].flow_id
        )
      };
    end
    return text;
  endfunction

  function mzp_update_answer new_answer(mzp_class_expect exp);
    mzp_update_answer answer;
    answer = new();
    answer.exp = exp;
    answer.first = version();
    answer.last = version();
    answer.consistent = 1'b1;
    foreach (exp.copies[i])
    if (exp.copies[i].dest != DEST_DROP) answer.left.push_back(exp.copies[i]);
    return answer;
  endfunction

  function void add(mzp_packet pkt, class_input_t in, mzp_class_expect exp);
    mzp_update_entry entry;
    entry = new();
    entry.pkt = pkt;
    entry.in = in;
    entry.start = env.cycle;
    entry.left_at = 0;
    entry.complete = 1'b0;
    entry.answers.push_back(new_answer(exp));
    if (entries.exists(pkt.id)) error($sformatf("packet %0d predicted twice", pkt.id));
    entries[pkt.id] = entry;
    packets++;
  endfunction

  // The answer of a packet under the version just opened
  function void revise(int unsigned id, mzp_class_expect exp);
    mzp_update_entry entry;
    entry = entries[id];
    if (signature(entry.answers[$].exp) == signature(exp)) entry.answers[$].last = version();
    else entry.answers.push_back(new_answer(exp));
  endfunction

  // The packet's first beat was taken
  function void started(int unsigned id, longint unsigned at);
    if (entries.exists(id)) entries[id].start = at;
  endfunction

  // Whether some version that gives this answer was live while the packet was in the block
  function bit eligible(mzp_update_answer answer, longint unsigned start, longint unsigned stop);
    if (pushed[answer.first] > stop) return 1'b0;
    if (answer.last + 1 < settled_at.size() && settled_at[answer.last+1] < start) return 1'b0;
    return 1'b1;
  endfunction

  function int find_copy(mzp_class_copy list[$], dest_e dest, int unsigned port, bit has_ih,
                         mzp_ih_t ih);
    foreach (list[i]) begin
      if (list[i].dest != dest || list[i].port != port) continue;
      if (has_ih && (ih.qkind != list[i].kind || ih.qindex != list[i].qindex ||
                     ih.flags != list[i].flags || ih.flow_id != list[i].flow_id ||
                     (list[i].check_cls && ih.cls != list[i].cls) ||
                     (list[i].kind == QK_VOQ && ih.out_port != list[i].out_port)))
        continue;
      return i;
    end
    return -1;
  endfunction

  function string answers_text(mzp_update_entry entry);
    string text;
    text = "";
    foreach (entry.answers[i]) begin
      mzp_update_answer answer;
      answer = entry.answers[i];
      text = {
        text,
        $sformatf(
            " [versions %0d-%0d%s%s: %s]",
            answer.first,
            answer.last,
            eligible(
                answer, entry.start, entry.left_at
            ) ? "" : ", not live",
            answer.consistent ? "" : ", ruled out",
            signature(
                answer.exp
            )
        )
      };
    end
    return text;
  endfunction

  function void observe(dest_e dest, int unsigned port, mzp_packet pkt, bit has_ih, mzp_ih_t ih,
                        bit bad, longint unsigned cycle);
    int unsigned id;
    mzp_update_entry entry;
    mzp_class_copy copy;
    int pick;
    id = pkt.read_stamp();
    last_progress = cycle;
    copies++;
    if (!entries.exists(id)) begin
      error($sformatf(
            "unexpected copy on %0d port %0d (stamp %0d, %0d bytes, queue %0d.%0d)",
            dest,
            port,
            id,
            pkt.size(),
            ih.qkind,
            ih.qindex
            ));
      return;
    end
    entry = entries[id];
    if (entry.left_at == 0) entry.left_at = cycle;

    // Keep the answers that are live and still hold this copy
    copy = null;
    foreach (entry.answers[i]) begin
      mzp_update_answer answer;
      answer = entry.answers[i];
      if (!answer.consistent) continue;
      if (!eligible(answer, entry.start, entry.left_at)) begin
        answer.consistent = 1'b0;
        continue;
      end
      pick = find_copy(answer.left, dest, port, has_ih, ih);
      if (pick < 0) begin
        answer.consistent = 1'b0;
        continue;
      end
      if (copy == null) copy = answer.left[pick];
      answer.left.delete(pick);
    end
    if (copy == null) begin
      error($sformatf(
            "%s in the block from cycle %0d left at %0d on %0d port %0d queue %0d.%0d flags %05b class %0d flow %0d, which no live answer gives:%s",
            entry.pkt.describe(),
            entry.start,
            cycle,
            dest,
            port,
            ih.qkind,
            ih.qindex,
            ih.flags,
            ih.cls,
            ih.flow_id,
            answers_text(
                entry
            )
            ));
      entries.delete(id);
      return;
    end
    if (pkt.data != entry.pkt.data)
      error($sformatf("%s left with different bytes", entry.pkt.describe()));
    if (bad) error($sformatf("%s left marked bad", entry.pkt.describe()));
    if (has_ih && (ih.len != LEN_W'(entry.pkt.size()) ||
                   ih.flow_hash != HASH_W'(entry.pkt.flow_hash()))) begin
      error($sformatf(
            "%s: IH length %0d hash %03x, expected %0d %03x",
            entry.pkt.describe(),
            ih.len,
            ih.flow_hash,
            entry.pkt.size(),
            HASH_W'(entry.pkt.flow_hash())
            ));
    end

    // Packets of one flow in one queue leave in the order they came
    if (last_id.exists(copy.order) && last_id[copy.order] > id) begin
      error($sformatf(
            "%s left after packet %0d in %s", entry.pkt.describe(), last_id[copy.order], copy.order
            ));
    end
    last_id[copy.order] = id;
    settle_entry(id, 1'b0);
  endfunction

  // A packet is done when a live answer has no copy left; count which answer it took
  function bit settle_entry(int unsigned id, bit at_end);
    mzp_update_entry entry;
    int unsigned live;
    int taken;
    bit more;
    longint unsigned stop;
    entry = entries[id];
    stop  = (entry.left_at != 0) ? entry.left_at : '1;
    live  = 0;
    taken = -1;
    more  = 1'b0;
    foreach (entry.answers[i]) begin
      if (!eligible(entry.answers[i], entry.start, stop)) continue;
      live++;
      if (!entry.answers[i].consistent) continue;
      if (entry.answers[i].left.size() == 0 && taken < 0) taken = i;
      else if (entry.answers[i].left.size() > 0) more = 1'b1;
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
    if (!more || at_end) entries.delete(id);
    return 1'b1;
  endfunction

  function int unsigned outstanding();
    int unsigned total;
    total = 0;
    foreach (entries[id]) begin
      bit done;
      done = entries[id].complete;
      if (!done) begin
        foreach (entries[id].answers[i]) begin
          if (entries[id].answers[i].consistent && entries[id].answers[i].left.size() == 0 &&
              eligible(
                  entries[id].answers[i], entries[id].start, '1
              ))
            done = 1'b1;
        end
      end
      if (!done) total++;
    end
    return total;
  endfunction

  // Open entries, for the versions that the test opens
  function void open_ids(ref int unsigned ids[$]);
    ids.delete();
    foreach (entries[id]) if (!entries[id].complete) ids.push_back(id);
  endfunction

  function void final_check();
    int unsigned ids[$];
    int unsigned shown;
    int unsigned missing;
    shown   = 0;
    missing = 0;
    foreach (entries[id]) ids.push_back(id);
    foreach (ids[i]) begin
      mzp_update_entry entry;
      entry = entries[ids[i]];
      if (entry.complete) continue;
      if (settle_entry(ids[i], 1'b1)) continue;
      missing++;
      if (shown++ < 8) begin
        error($sformatf("%s never finished leaving:%s", entry.pkt.describe(), answers_text(entry)));
      end
    end
    if (missing != 0) error($sformatf("%0d packets did not leave as predicted", missing));
  endfunction

  virtual function void take_cell_packet(int unsigned dst, mzp_ih_t ih, mzp_packet pkt, bit bad,
                                         longint unsigned cycle);
    observe(DEST_FABRIC, dst, pkt, 1'b1, ih, bad, cycle);
  endfunction
endclass

class mzp_update_line_sink extends mzp_pkt_sink;
  mzp_update_sb sb;
  function new(mzp_update_sb sb);
    this.sb = sb;
  endfunction
  virtual function void take(mzp_packet pkt, bit tuser, longint unsigned cycle);
    sb.observe(DEST_LINE, pkt.out_if, pkt, 1'b0, '0, tuser, cycle);
  endfunction
endclass

class mzp_update_proc_sink extends mzp_pkt_sink;
  mzp_update_sb sb;
  mzp_proc_sink credits;
  function new(mzp_update_sb sb, mzp_proc_sink credits);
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
