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
