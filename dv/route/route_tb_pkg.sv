// Route lookup testbench classes

package route_tb_pkg;

  import mzp_pkg::*;

  localparam int ROOT_BITS = 12;
  localparam int STRIDE = 4;
  localparam int NUM_BANKS = 6;
  localparam int RESULT_W = $bits(mzp_route_result_t);

  typedef bit [RESULT_W-1:0] result_bits_t;

  typedef struct {
    bit v6;
    bit [127:0] addr;
    int len;
    result_bits_t result;
  } route_prefix_t;

  typedef struct {
    bit [TBL_ID_W-1:0] table_id;
    int addr;
    bit [63:0] data;
  } table_write_t;

  typedef struct {
    int ram;
    int addr;
  } word_ref_t;

  function automatic int full_len(bit v6);
    return v6 ? 128 : 32;
  endfunction

  function automatic int last_level(bit v6);
    return (full_len(v6) - ROOT_BITS) / STRIDE - 1;
  endfunction

  function automatic bit [127:0] prefix_mask(int len);
    bit [127:0] mask;
    mask = '0;
    for (int i = 0; i < len; i++) mask[127-i] = 1'b1;
    return mask;
  endfunction

  function automatic int root_index(bit [127:0] addr);
    return int'(addr[127-:ROOT_BITS]);
  endfunction

  function automatic int nibble_at(bit [127:0] addr, int level);
    return int'(addr[127-ROOT_BITS-STRIDE*level-:STRIDE]);
  endfunction

  function automatic int count_below(bit [15:0] bits, int index);
    int count;
    count = 0;
    for (int i = 0; i < index; i++) count += bits[i];
    return count;
  endfunction

  function automatic result_bits_t random_result();
    mzp_route_result_t result;
    result = '0;
    result.out_port = PORT_W'($urandom);
    result.out_if = IF_W'($urandom);
    result.cls_valid = 1'($urandom);
    result.cls = CLASS_W'($urandom);
    result.action = mzp_route_action_e'($urandom_range(0, 2));
    return result_bits_t'(result);
  endfunction

  // Linear longest-prefix match
  class route_ref_model;
    route_prefix_t prefixes[2][$];

    function void add(route_prefix_t prefix);
      prefixes[prefix.v6].push_back(prefix);
    endfunction

    function void remove(bit v6, bit [127:0] addr, int len);
      for (int i = 0; i < prefixes[v6].size(); i++) begin
        if (prefixes[v6][i].len == len && prefixes[v6][i].addr == addr) begin
          prefixes[v6].delete(i);
          return;
        end
      end
    endfunction

    function bit lookup(bit v6, bit [127:0] addr, output result_bits_t result);
      int best_len;
      best_len = -1;
      result   = '0;
      for (int i = 0; i < prefixes[v6].size(); i++) begin
        if (prefixes[v6][i].len > best_len && ((prefixes[v6][i].addr ^ addr) & prefix_mask(
                prefixes[v6][i].len
            )) == '0) begin
          best_len = prefixes[v6][i].len;
          result   = prefixes[v6][i].result;
        end
      end
      return best_len >= 0;
    endfunction
  endclass

  class route_node;
    int level;
    bit [14:0] internal;
    bit [15:0] external;
    route_node child[16];
    result_bits_t prefix_result[15];
    result_bits_t leaf_result[16];
    int addr;
    int child_base;
    int result_base;
  endclass

  // Tree Bitmap image builder
  class route_table_builder;
    int node_words;
    int result_words;
    route_node root_child[2][int];
    route_prefix_t root_prefixes[2][$];
    int root_result_addr[2][int];
    bit [63:0] root_word[2][int];
    int bank_next[NUM_BANKS];
    int result_next;
    table_write_t writes[$];
    int nodes_per_bank[NUM_BANKS];

    function new(int node_words);
      this.node_words   = node_words;
      this.result_words = node_words;
      foreach (bank_next[b]) bank_next[b] = 0;
      result_next = 0;
    endfunction

    function int alloc_bank(int bank, int count);
      int base;
      base = bank_next[bank];
      bank_next[bank] += count;
      nodes_per_bank[bank] += count;
      if (bank_next[bank] > node_words) $fatal(1, "node bank %0d overflows", bank);
      return base;
    endfunction

    function int alloc_result(int count);
      int base;
      base = result_next;
      result_next += count;
      if (result_next > result_words) $fatal(1, "result memory overflows");
      return base;
    endfunction

    function void write(bit [TBL_ID_W-1:0] table_id, int addr, bit [63:0] data);
      table_write_t w;
      w.table_id = table_id;
      w.addr = addr;
      w.data = data;
      writes.push_back(w);
    endfunction

    static function bit [63:0] node_word(route_node node);
      return {1'b0, 16'(node.result_base), 16'(node.child_base), node.external, node.internal};
    endfunction

    // Add a prefix to the logical trie
    function void add(route_prefix_t prefix);
      route_node node;
      int target;
      int index;
      bit leaf;
      if (prefix.len <= ROOT_BITS) begin
        root_prefixes[prefix.v6].push_back(prefix);
        return;
      end
      leaf   = (prefix.len == full_len(prefix.v6));
      target = leaf ? last_level(prefix.v6) : (prefix.len - ROOT_BITS) / STRIDE;
      index  = root_index(prefix.addr);
      if (!root_child[prefix.v6].exists(index)) begin
        root_child[prefix.v6][index] = new();
        root_child[prefix.v6][index].level = 0;
      end
      node = root_child[prefix.v6][index];
      for (int level = 0; level < target; level++) begin
        int n;
        n = nibble_at(prefix.addr, level);
        if (node.child[n] == null) begin
          node.child[n] = new();
          node.child[n].level = level + 1;
          node.external[n] = 1'b1;
        end
        node = node.child[n];
      end
      if (leaf) begin
        int n;
        n = nibble_at(prefix.addr, target);
        node.external[n] = 1'b1;
        node.leaf_result[n] = prefix.result;
      end else begin
        int r;
        int bit_index;
        r = (prefix.len - ROOT_BITS) % STRIDE;
        bit_index = (1 << r) - 1 + (nibble_at(prefix.addr, target) >> (STRIDE - r));
        node.internal[bit_index] = 1'b1;
        node.prefix_result[bit_index] = prefix.result;
      end
    endfunction

    // Place a subtree below an already placed node, children and results first
    function void place(route_node node, bit v6);
      int rank;
      int count;
      count = $countones(node.external);
      if (node.level == last_level(v6)) begin
        node.child_base = alloc_result(count);
        rank = 0;
        for (int n = 0; n < 16; n++) begin
          if (node.external[n]) begin
            write(TBL_ROUTE_RESULT, node.child_base + rank, 64'(node.leaf_result[n]));
            rank++;
          end
        end
      end else begin
        node.child_base = (count == 0) ? 0 : alloc_bank((node.level + 1) % NUM_BANKS, count);
        rank = 0;
        for (int n = 0; n < 16; n++) begin
          if (node.external[n]) begin
            node.child[n].addr = node.child_base + rank;
            place(node.child[n], v6);
            rank++;
          end
        end
      end
      place_results(node);
      write_node(node);
    endfunction

    function void place_results(route_node node);
      int rank;
      node.result_base = alloc_result($countones(node.internal));
      rank = 0;
      for (int i = 0; i < 15; i++) begin
        if (node.internal[i]) begin
          write(TBL_ROUTE_RESULT, node.result_base + rank, 64'(node.prefix_result[i]));
          rank++;
        end
      end
    endfunction

    function void write_node(route_node node);
      write(TBL_ID_W'(TBL_ROUTE_BANK0 + node.level % NUM_BANKS), node.addr, node_word(node));
    endfunction

    // Recompute the root words of one family
    function void build_roots(bit v6, bit emit_all);
      int best_len[int];
      int best_prefix[int];
      for (int p = 0; p < root_prefixes[v6].size(); p++) begin
        route_prefix_t prefix;
        int first;
        int span;
        prefix = root_prefixes[v6][p];
        if (!root_result_addr[v6].exists(p)) begin
          root_result_addr[v6][p] = alloc_result(1);
          write(TBL_ROUTE_RESULT, root_result_addr[v6][p], 64'(prefix.result));
        end
        span  = 1 << (ROOT_BITS - prefix.len);
        first = root_index(prefix.addr);
        for (int i = first; i < first + span; i++) begin
          if (!best_len.exists(i) || best_len[i] < prefix.len) begin
            best_len[i] = prefix.len;
            best_prefix[i] = p;
          end
        end
      end
      for (int i = 0; i < (1 << ROOT_BITS); i++) begin
        bit [63:0] word;
        word = '0;
        if (root_child[v6].exists(i)) begin
          word[15:0] = 16'(root_child[v6][i].addr);
          word[16]   = 1'b1;
        end
        if (best_len.exists(i)) begin
          word[32:17] = 16'(root_result_addr[v6][best_prefix[i]]);
          word[33] = 1'b1;
        end
        if (emit_all || (root_word[v6].exists(i) ? (root_word[v6][i] != word) : (word != 0))) begin
          write(v6 ? TBL_ROUTE_ROOT6 : TBL_ROUTE_ROOT4, i, word);
        end
        root_word[v6][i] = word;
      end
    endfunction

    // Lay out the whole table
    function void build();
      for (int v6 = 0; v6 < 2; v6++) begin
        int i;
        if (root_child[v6].first(i)) begin
          do begin
            root_child[v6][i].addr = alloc_bank(0, 1);
            place(root_child[v6][i], 1'(v6));
          end while (root_child[v6].next(
              i
          ));
        end
        build_roots(1'(v6), 1'b0);
      end
    endfunction

    // Insert a prefix into a live table: new words first, then one swap
    function void insert_live(route_prefix_t prefix);
      route_node node;
      route_node parent;
      int target;
      int index;
      bit leaf;
      if (prefix.len <= ROOT_BITS) begin
        root_prefixes[prefix.v6].push_back(prefix);
        build_roots(prefix.v6, 1'b0);
        return;
      end
      leaf   = (prefix.len == full_len(prefix.v6));
      target = leaf ? last_level(prefix.v6) : (prefix.len - ROOT_BITS) / STRIDE;
      index  = root_index(prefix.addr);
      if (!root_child[prefix.v6].exists(index)) begin
        add(prefix);
        root_child[prefix.v6][index].addr = alloc_bank(0, 1);
        place(root_child[prefix.v6][index], prefix.v6);
        build_roots(prefix.v6, 1'b0);
        return;
      end
      node = root_child[prefix.v6][index];
      while (node.level < target && node.child[nibble_at(
          prefix.addr, node.level
      )] != null) begin
        node = node.child[nibble_at(prefix.addr, node.level)];
      end
      if (node.level == target) begin
        add(prefix);
        if (leaf) begin
          int rank;
          node.child_base = alloc_result($countones(node.external));
          rank = 0;
          for (int n = 0; n < 16; n++) begin
            if (node.external[n]) begin
              write(TBL_ROUTE_RESULT, node.child_base + rank, 64'(node.leaf_result[n]));
              rank++;
            end
          end
        end else begin
          place_results(node);
        end
        write_node(node);
      end else begin
        route_node old_children[16];
        int rank;
        old_children = node.child;
        add(prefix);
        node.child_base = alloc_bank((node.level + 1) % NUM_BANKS, $countones(node.external));
        rank = 0;
        for (int n = 0; n < 16; n++) begin
          if (node.external[n]) begin
            node.child[n].addr = node.child_base + rank;
            if (old_children[n] == null) begin
              place(node.child[n], prefix.v6);
            end else begin
              write_node(node.child[n]);
            end
            rank++;
          end
        end
        write_node(node);
      end
    endfunction

    // Delete a prefix from a live table by rewriting the node that holds it
    function void delete_live(route_prefix_t prefix);
      route_node node;
      int target;
      bit leaf;
      if (prefix.len <= ROOT_BITS) begin
        $fatal(1, "deleting root prefixes is not modelled by this builder");
      end
      leaf   = (prefix.len == full_len(prefix.v6));
      target = leaf ? last_level(prefix.v6) : (prefix.len - ROOT_BITS) / STRIDE;
      node   = root_child[prefix.v6][root_index(prefix.addr)];
      while (node.level < target) node = node.child[nibble_at(prefix.addr, node.level)];
      if (leaf) begin
        int n;
        int rank;
        n = nibble_at(prefix.addr, target);
        node.external[n] = 1'b0;
        node.child_base = alloc_result($countones(node.external));
        rank = 0;
        for (int i = 0; i < 16; i++) begin
          if (node.external[i]) begin
            write(TBL_ROUTE_RESULT, node.child_base + rank, 64'(node.leaf_result[i]));
            rank++;
          end
        end
      end else begin
        int r;
        r = (prefix.len - ROOT_BITS) % STRIDE;
        node.internal[(1<<r)-1+(nibble_at(prefix.addr, target)>>(STRIDE-r))] = 1'b0;
        place_results(node);
      end
      write_node(node);
    endfunction

    // Words that a lookup of this address reads, for error injection
    function void path(bit v6, bit [127:0] addr, ref word_ref_t words[$], output int result_addr);
      route_node node;
      word_ref_t w;
      bit [63:0] root;
      words.delete();
      root = root_word[v6].exists(root_index(addr)) ? root_word[v6][root_index(addr)] : 64'd0;
      result_addr = root[33] ? int'(root[32:17]) : -1;
      w.ram = v6 ? 1 : 0;
      w.addr = root_index(addr);
      words.push_back(w);
      if (!root_child[v6].exists(root_index(addr))) return;
      node = root_child[v6][root_index(addr)];
      forever begin
        int n;
        int r;
        w.ram  = 2 + node.level % NUM_BANKS;
        w.addr = node.addr;
        words.push_back(w);
        n = nibble_at(addr, node.level);
        for (r = 0; r < STRIDE; r++) begin
          int bit_index;
          bit_index = (1 << r) - 1 + (n >> (STRIDE - r));
          if (node.internal[bit_index]) begin
            result_addr = node.result_base + count_below(16'(node.internal), bit_index);
          end
        end
        if (node.level == last_level(v6)) begin
          if (node.external[n]) result_addr = node.child_base + count_below(node.external, n);
          return;
        end
        if (!node.external[n]) return;
        node = node.child[n];
      end
    endfunction
  endclass

endpackage
