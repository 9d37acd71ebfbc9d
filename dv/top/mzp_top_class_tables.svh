// Classification table images and their window writes

localparam int unsigned TBL_EXACT_BUCKET = TBL_EXACT_BASE;
localparam int unsigned TBL_EXACT_ENTRY = TBL_EXACT_BASE + 1;
localparam int unsigned TBL_EXACT_COUNTER = TBL_EXACT_BASE + 2;
localparam int unsigned TBL_GF_SRC_BOUNDS = TBL_GFILTER_BASE;
localparam int unsigned TBL_GF_PROTO = TBL_GFILTER_BASE + 8;
localparam int unsigned TBL_GF_INPUT = TBL_GFILTER_BASE + 9;
localparam int unsigned TBL_GF_ACTIONS = TBL_GFILTER_BASE + 10;
localparam int unsigned TBL_GF_MASK = TBL_GFILTER_BASE + 11;
localparam int unsigned TBL_MC_GROUPS = TBL_RESOLVE_BASE;
localparam int unsigned TBL_MC_LISTS = TBL_RESOLVE_BASE + 1;

localparam int unsigned EXACT_BUCKET_W = 16;
localparam int unsigned EXACT_ENTRY_W = 340;
localparam int unsigned MC_LIST_W = 384;
localparam int unsigned ACTION_W = 27;
localparam int unsigned MAX_LEVELS = 12;

typedef logic [511:0] table_word_t;

class mzp_class_tables;
  mzp_top_env env;
  mzp_top_model model;
  int unsigned rules;

  // Data registers as last written, so that a write sends only those that changed
  logic [31:0] data_shadow[16];
  bit shadow_valid;
  int unsigned last_id;
  int unsigned writes;
  longint unsigned write_cycles;

  // Filter images per bank, and the bank that lookups read
  table_word_t filter_image[2][int unsigned][int unsigned];
  int unsigned active_bank;

  // Range field boundaries of the active rule set, for error targeting
  logic [128:0] bounds[4][$];

  function new(mzp_top_env env, mzp_top_model model);
    this.env = env;
    this.model = model;
    rules = env.cfg.num_rules;
    shadow_valid = 1'b0;
    last_id = '1;
    writes = 0;
    write_cycles = 0;
    active_bank = 0;
  endfunction

  // Window access, with a check of the status at its end
  task wait_window(string what, bit want_err = 1'b0, output bit err);
    logic [31:0] status;
    int unsigned polls;
    polls = 0;
    do env.read(env.regs.find("ctrl", "TBL_STATUS"), status); while (status[0] && ++polls < 400);
    err = status[1];
    env.checks++;
    if (status[0]) env.fail($sformatf("%s: the window stayed busy", what));
    else if (status[1] != want_err) begin
      env.fail($sformatf("%s: window ERR is %0d, expected %0d", what, status[1], want_err));
    end
  endtask

  task window_write(int unsigned id, int unsigned addr, table_word_t data, bit want_err = 1'b0);
    longint unsigned start;
    bit err;
    start = env.cycle;
    if (id != last_id) env.write(env.regs.find("ctrl", "TBL_ID"), id);
    last_id = id;
    env.write(env.regs.find("ctrl", "TBL_ADDR"), addr);
    for (int i = 0; i < 16; i++) begin
      if (!shadow_valid || data_shadow[i] != data[32*i+:32]) begin
        env.write(env.regs.find("ctrl", $sformatf("TBL_DATA%0d", i)), data[32*i+:32]);
        data_shadow[i] = data[32*i+:32];
      end
    end
    shadow_valid = 1'b1;
    env.write(env.regs.find("ctrl", "TBL_CMD"), 1);
    wait_window($sformatf("write of table %0d word %0d", id, addr), want_err, err);
    writes++;
    write_cycles += env.cycle - start;
  endtask

  task window_read(int unsigned id, int unsigned addr, output table_word_t data, output bit err,
                   input bit want_err = 1'b0);
    logic [31:0] value;
    if (id != last_id) env.write(env.regs.find("ctrl", "TBL_ID"), id);
    last_id = id;
    env.write(env.regs.find("ctrl", "TBL_ADDR"), addr);
    env.write(env.regs.find("ctrl", "TBL_CMD"), 0);
    wait_window($sformatf("read of table %0d word %0d", id, addr), want_err, err);
    data = '0;
    for (int i = 0; i < 16; i++) begin
      env.read(env.regs.find("ctrl", $sformatf("TBL_DATA%0d", i)), value);
      data[32*i+:32] = value;
      data_shadow[i] = value;
    end
  endtask

  // Exact match words
  function table_word_t bucket_word(int unsigned bucket);
    table_word_t word;
    word = '0;
    if (!model.chains.exists(bucket) || model.chains[bucket].size() == 0) return word;
    word[13:0] = 14'(model.chains[bucket][0]);
    foreach (model.chains[bucket][i]) begin
      if (model.flows[model.chains[bucket][i]].egress) word[15] = 1'b1;
      else word[14] = 1'b1;
    end
    return word;
  endfunction

  function table_word_t entry_word(int unsigned id, int next);
    table_word_t word;
    word = '0;
    word[296:0] = model.flows[id].key;
    word[297] = model.flows[id].egress;
    word[324:298] = model.flows[id].action;
    if (next >= 0) begin
      word[338:325] = 14'(next);
      word[339] = 1'b1;
    end
    return word;
  endfunction

  // Load every chain, entries first and then the bucket that links them
  task load_exact();
    int unsigned entries;
    entries = 0;
    foreach (model.chains[bucket]) begin
      for (int i = model.chains[bucket].size() - 1; i >= 0; i--) begin
        window_write(TBL_EXACT_ENTRY, model.chains[bucket][i],
                     entry_word(model.chains[bucket][i],
                                (i + 1 < model.chains[bucket].size()) ? model.chains[bucket][i+1] : -1));
        entries++;
      end
      window_write(TBL_EXACT_BUCKET, bucket, bucket_word(bucket));
    end
    env.note($sformatf("wrote %0d flow entries in %0d chains", entries, model.chains.num()));
  endtask

  // Range of a prefix in the 128-bit field
  function void prefix_range(logic [127:0] addr, int unsigned len, output logic [127:0] lo,
                             output logic [127:0] hi);
    logic [127:0] mask;
    mask = (len == 0) ? '0 : ~((128'd1 << (128 - len)) - 1);
    lo = addr & mask;
    hi = lo | ~mask;
  endfunction

  // Boundaries and map rows of one range field, as the filter chapter builds them
  function void range_field(int field, ref table_word_t image[int unsigned][int unsigned]);
    logic [128:0] lo[$];
    logic [128:0] hi[$];
    logic [128:0] top;
    logic [128:0] points[$];
    logic [128:0] unique_points[$];
    table_word_t row;
    int unsigned width;
    width = (field < 2) ? 128 : 16;
    top = (129'd1 << width) - 1;
    foreach (model.rules[r]) begin
      case (field)
        0: begin
          lo.push_back(model.rules[r].src_lo);
          hi.push_back(model.rules[r].src_hi);
        end
        1: begin
          lo.push_back(model.rules[r].dst_lo);
          hi.push_back(model.rules[r].dst_hi);
        end
        2: begin
          lo.push_back(model.rules[r].sport_lo);
          hi.push_back(model.rules[r].sport_hi);
        end
        default: begin
          lo.push_back(model.rules[r].dport_lo);
          hi.push_back(model.rules[r].dport_hi);
        end
      endcase
    end
    foreach (lo[r]) begin
      if (lo[r] > 0) points.push_back(lo[r]);
      if (hi[r] < top) points.push_back(hi[r] + 1);
    end
    points.sort();
    foreach (points[i]) begin
      if (unique_points.size() == 0 || unique_points[$] != points[i]) begin
        unique_points.push_back(points[i]);
      end
    end
    bounds[field] = unique_points;

    // Boundary words, then one map row per interval
    foreach (unique_points[k]) begin
      row = table_word_t'(unique_points[k]);
      row[width] = 1'b1;
      image[TBL_GF_SRC_BOUNDS+2*field][k] = row;
    end
    for (int k = 0; k <= unique_points.size(); k++) begin
      logic [128:0] value;
      value = (k == 0) ? '0 : unique_points[k-1];
      row   = '0;
      foreach (lo[r]) if (value >= lo[r] && value <= hi[r]) row[r] = 1'b1;
      if (row != '0) image[TBL_GF_SRC_BOUNDS+2*field+1][k] = row;
    end
  endfunction

  // Interval of a value in a range field of the active rule set
  function int unsigned interval_of(int field, logic [128:0] value);
    int unsigned count;
    count = 0;
    foreach (bounds[field][k]) if (bounds[field][k] <= value) count++;
    return count;
  endfunction

  function void build_filter(ref table_word_t image[int unsigned][int unsigned]);
    table_word_t row;
    image.delete();
    for (int field = 0; field < 4; field++) range_field(field, image);

    // Protocol map by {v6, protocol}
    for (int v6 = 0; v6 < 2; v6++) begin
      for (int proto = 0; proto < 256; proto++) begin
        row = '0;
        foreach (model.rules[r]) begin
          if (model.rules[r].v6 == v6 && (model.rules[r].proto < 0 || model.rules[r].proto == proto))
            row[r] = 1'b1;
        end
        if (row != '0) image[TBL_GF_PROTO][v6*256+proto] = row;
      end
    end

    // Input map by direction and input
    for (int egress = 0; egress < 2; egress++) begin
      for (int s = 0; s < 290; s++) begin
        class_input_t in;
        in.egress = egress;
        in.in_if = (s < 256) ? s : 0;
        in.in_port = (s >= 256 && s < 288) ? s - 256 : 0;
        in.src = (s < 256) ? SRC_LINE : (s < 288) ? SRC_FABRIC : SRC_PROC;
        row = '0;
        foreach (model.rules[r]) begin
          class_rule_t rule;
          rule = model.rules[r];
          if (rule.direction == DIR_INGRESS && egress) continue;
          if (rule.direction == DIR_EGRESS && !egress) continue;
          case (rule.input_kind)
            INPUT_ANY: row[r] = 1'b1;
            INPUT_LINE: row[r] = (s < 256) && (rule.input_value < 0 || rule.input_value == s);
            INPUT_FABRIC:
            row[r] = (s >= 256 && s < 288) && (rule.input_value < 0 || rule.input_value == s - 256);
            INPUT_PROC: row[r] = (s == 288);
            default: ;
          endcase
        end
        if (row != '0) image[TBL_GF_INPUT][290*egress+s] = row;
      end
    end

    // Actions and the exclusive mask
    row = '0;
    foreach (model.rules[r]) begin
      if (model.rules[r].action != '0) image[TBL_GF_ACTIONS][r] = table_word_t'(model.rules[r].action);
      row[r] = model.rules[r].exclusive;
    end
    if (row != '0) image[TBL_GF_MASK][0] = row;
  endfunction

  // Write the rule set into the shadow bank, clearing what the bank held before, then swap
  task load_filter(bit swap = 1'b1);
    table_word_t image[int unsigned][int unsigned];
    int unsigned shadow;
    int unsigned count;
    shadow = 1 - active_bank;
    build_filter(image);
    count = 0;
    foreach (filter_image[shadow][id]) begin
      foreach (filter_image[shadow][id][addr]) begin
        if (!image.exists(id) || !image[id].exists(addr)) begin
          window_write(id, addr, '0);
          count++;
        end
      end
    end
    foreach (image[id]) begin
      foreach (image[id][addr]) begin
        if (!filter_image[shadow].exists(id) || !filter_image[shadow][id].exists(addr) ||
            filter_image[shadow][id][addr] != image[id][addr]) begin
          window_write(id, addr, image[id][addr]);
          count++;
        end
      end
    end
    filter_image[shadow] = image;
    env.note($sformatf("wrote %0d filter words for %0d rules into bank %0d", count,
                       model.rules.size(), shadow));
    if (swap) swap_banks();
  endtask

  task swap_banks();
    logic [31:0] bank;
    window_write(TBL_GFILTER_SWAP, 0, '0);
    active_bank = 1 - active_bank;
    env.read(env.regs.find("gfilter", "BANK"), bank);
    env.expect_eq(bank, active_bank, "gfilter.BANK after a swap");
  endtask

  // Group words and list blocks
  task write_list(int unsigned block, mzp_mc_copy_t copies[$]);
    table_word_t word;
    word = '0;
    foreach (copies[k]) word[24*k+:24] = copies[k];
    window_write(TBL_MC_LISTS, block, word);
  endtask

  task write_group(int unsigned group, int unsigned block, int unsigned count);
    table_word_t word;
    word = '0;
    word[15:0] = 16'(block);
    word[20:16] = 5'(count);
    window_write(TBL_MC_GROUPS, group, word);
  endtask

  task load_groups();
    foreach (model.lists[group]) begin
      write_list(model.group_block[group], model.lists[group]);
      write_group(group, model.group_block[group], model.lists[group].size());
    end
    env.note($sformatf("wrote %0d multicast groups", model.lists.num()));
  endtask
  // Backdoor loads, which write the images into the macro models' arrays

  function void stage(string ram, int unsigned depth, int unsigned data_w, int unsigned addrs[$],
                      backdoor_word_t words[$]);
    string why;
    if (addrs.size() == 0) return;
    why = env.backdoor.stage(ram, depth, data_w, addrs, words);
    env.checks++;
    if (why != "") env.fail({"table backdoor: ", why});
  endfunction

  task load_staged(string what);
    string missed[$];
    env.backdoor.load(missed);
    env.checks++;
    if (missed.size() > 0) begin
      env.fail($sformatf("%s backdoor: %0d tile images found no macro model, first %s", what,
                         missed.size(), missed[0]));
    end
  endtask

  // Read words back through the window, which decodes and corrects them
  task read_back(string what, int unsigned ids[$], int unsigned addrs[$], table_word_t words[$],
                 int unsigned samples);
    int unsigned mismatches;
    mismatches = 0;
    for (int i = 0; i < samples && ids.size() > 0; i++) begin
      int unsigned k;
      table_word_t data;
      bit err;
      k = (i < ids.size() && samples >= ids.size()) ? i : $urandom_range(ids.size() - 1, 0);
      window_read(ids[k], addrs[k], data, err);
      env.checks++;
      if (data != words[k]) begin
        if (mismatches++ < 5) begin
          env.fail($sformatf("%s backdoor: table %0d word %0d reads %0h, written %0h", what,
                             ids[k], addrs[k], data, words[k]));
        end
      end
    end
    env.note($sformatf("%s: read back %0d sampled words through the window, %0d mismatches",
                       what, samples, mismatches));
  endtask

  // Bucket words and flow entries, each entry in bank id mod 4 at word id / 4
  task load_exact_backdoor(int unsigned samples = 48);
    int unsigned bucket_addrs[$];
    backdoor_word_t bucket_words[$];
    int unsigned entry_addrs[4][$];
    backdoor_word_t entry_words[4][$];
    int unsigned check_ids[$];
    int unsigned check_addrs[$];
    table_word_t check_words[$];
    int unsigned entries;
    entries = 0;
    foreach (model.chains[bucket]) begin
      if (model.chains[bucket].size() == 0) continue;
      bucket_addrs.push_back(bucket);
      bucket_words.push_back(backdoor_word_t'(bucket_word(bucket)));
      check_ids.push_back(TBL_EXACT_BUCKET);
      check_addrs.push_back(bucket);
      check_words.push_back(bucket_word(bucket));
      foreach (model.chains[bucket][i]) begin
        int unsigned id;
        table_word_t word;
        id = model.chains[bucket][i];
        word = entry_word(id, (i + 1 < model.chains[bucket].size()) ? model.chains[bucket][i+1] : -1);
        entry_addrs[id%4].push_back(id / 4);
        entry_words[id%4].push_back(backdoor_word_t'(word));
        check_ids.push_back(TBL_EXACT_ENTRY);
        check_addrs.push_back(id);
        check_words.push_back(word);
        entries++;
      end
    end
    stage("u_exact.u_bucket", 2 * env.cfg.num_flows, EXACT_BUCKET_W, bucket_addrs, bucket_words);
    for (int b = 0; b < 4; b++) begin
      stage($sformatf("u_exact.g_bank[%0d].u_bank.u_ram", b), env.cfg.num_flows / 4, EXACT_ENTRY_W,
            entry_addrs[b], entry_words[b]);
    end
    load_staged("flow table");
    env.note($sformatf("wrote %0d flow entries in %0d chains into the macro models", entries,
                       bucket_addrs.size()));
    read_back("flow table", check_ids, check_addrs, check_words, samples);
  endtask

  // Copy lists, one block to a word; the group words go through the window
  task load_groups_backdoor(int unsigned samples = 16);
    int unsigned addrs[$];
    backdoor_word_t words[$];
    int unsigned check_ids[$];
    table_word_t check_words[$];
    foreach (model.lists[group]) begin
      table_word_t word;
      word = '0;
      foreach (model.lists[group][k]) word[24*k+:24] = model.lists[group][k];
      addrs.push_back(model.group_block[group]);
      words.push_back(backdoor_word_t'(word));
      check_ids.push_back(TBL_MC_LISTS);
      check_words.push_back(word);
    end
    stage("u_resolve.u_mcast.u_list_ram", 2 * env.cfg.num_mc_groups, MC_LIST_W, addrs, words);
    load_staged("copy lists");
    read_back("copy lists", check_ids, addrs, check_words, samples);
    foreach (model.lists[group]) begin
      write_group(group, model.group_block[group], model.lists[group].size());
    end
    env.note($sformatf("wrote %0d copy lists into the macro models and %0d group words", addrs.size(),
                       model.lists.num()));
  endtask

  // The rule set into the shadow bank, then a swap. Boundary word j sits at position j + 1 of the
  // search, in level 0 for position 2N and otherwise in level L - t as word p >> (t + 1), where t
  // counts the trailing zeros of the position. A word of bank b is at b * W + w of its memory.
  // Memories that the wrapper keeps in flops go through the window.
  task load_filter_backdoor(int unsigned samples = 64);
    table_word_t image[int unsigned][int unsigned];
    int unsigned shadow;
    int unsigned levels;
    int unsigned bounds_n;
    int unsigned by_window;
    int unsigned by_backdoor;
    int unsigned check_ids[$];
    int unsigned check_addrs[$];
    table_word_t check_words[$];
    shadow = 1 - active_bank;
    build_filter(image);
    bounds_n = 2 * rules;
    levels = $clog2(bounds_n);
    if (levels >= MAX_LEVELS) begin
      env.fail($sformatf("filter backdoor: %0d search levels", levels + 1));
      return;
    end
    by_window = 0;
    by_backdoor = 0;

    // Boundary levels and the map of each range field
    for (int field = 0; field < 4; field++) begin
      int unsigned key_w;
      int unsigned id;
      int unsigned addrs[MAX_LEVELS][$];
      backdoor_word_t words[MAX_LEVELS][$];
      key_w = (field < 2) ? 128 : 16;
      id = TBL_GF_SRC_BOUNDS + 2 * field;
      if (image.exists(id)) begin
        foreach (image[id][j]) begin
          int unsigned position;
          int unsigned trailing;
          int unsigned level;
          int unsigned word;
          int unsigned per_bank;
          position = j + 1;
          if (position == bounds_n) begin
            level = 0;
            word = 0;
          end else begin
            trailing = 0;
            while (((position >> trailing) & 1) == 0) trailing++;
            level = levels - trailing;
            word = position >> (trailing + 1);
          end
          per_bank = (level == 0) ? 1 : (1 << (level - 1));
          check_ids.push_back(id);
          check_addrs.push_back(j);
          check_words.push_back(image[id][j]);
          if (env.backdoor.in_flops(2 * per_bank, key_w + 1)) begin
            window_write(id, j, image[id][j]);
            by_window++;
          end else begin
            addrs[level].push_back(shadow * per_bank + word);
            words[level].push_back(backdoor_word_t'(image[id][j]));
            by_backdoor++;
          end
        end
      end
      for (int level = 0; level <= levels; level++) begin
        int unsigned per_bank;
        per_bank = (level == 0) ? 1 : (1 << (level - 1));
        stage($sformatf("u_gfilter.g_field[%0d].u_search.g_level[%0d].u_level.u_mem.u_ram", field,
                        level), 2 * per_bank, key_w + 1, addrs[level], words[level]);
      end
      stage_map(image, id + 1, field, bounds_n + 1, shadow, check_ids, check_addrs, check_words,
                by_backdoor);
    end
    stage_map(image, TBL_GF_PROTO, 4, 512, shadow, check_ids, check_addrs, check_words,
              by_backdoor);
    stage_map(image, TBL_GF_INPUT, 5, 580, shadow, check_ids, check_addrs, check_words,
              by_backdoor);

    // Both copies of the actions
    begin
      int unsigned addrs[$];
      backdoor_word_t words[$];
      if (image.exists(TBL_GF_ACTIONS)) begin
        foreach (image[TBL_GF_ACTIONS][r]) begin
          addrs.push_back(shadow * rules + r);
          words.push_back(backdoor_word_t'(image[TBL_GF_ACTIONS][r]));
          check_ids.push_back(TBL_GF_ACTIONS);
          check_addrs.push_back(r);
          check_words.push_back(image[TBL_GF_ACTIONS][r]);
          by_backdoor++;
        end
      end
      stage("u_gfilter.u_excl_action.u_ram", 2 * rules, ACTION_W, addrs, words);
      stage("u_gfilter.u_mon_action.u_ram", 2 * rules, ACTION_W, addrs, words);
    end
    load_staged("filter");

    // The exclusive mask is one word a bank, held in flops
    if (image.exists(TBL_GF_MASK)) begin
      window_write(TBL_GF_MASK, 0, image[TBL_GF_MASK][0]);
      by_window++;
    end
    env.note($sformatf("filter rules: %0d words into the macro models of bank %0d, %0d through the window",
                       by_backdoor, shadow, by_window));
    read_back("filter", check_ids, check_addrs, check_words, samples);
    filter_image[shadow] = image;
    swap_banks();
  endtask

  function void stage_map(ref table_word_t image[int unsigned][int unsigned], input int unsigned id,
                          input int unsigned map, input int unsigned per_bank,
                          input int unsigned shadow, ref int unsigned check_ids[$],
                          ref int unsigned check_addrs[$], ref table_word_t check_words[$],
                          ref int unsigned count);
    int unsigned addrs[$];
    backdoor_word_t words[$];
    if (image.exists(id)) begin
      foreach (image[id][k]) begin
        addrs.push_back(shadow * per_bank + k);
        words.push_back(backdoor_word_t'(image[id][k]));
        check_ids.push_back(id);
        check_addrs.push_back(k);
        check_words.push_back(image[id][k]);
        count++;
      end
    end
    stage($sformatf("u_gfilter.g_map[%0d].u_map.u_ram", map), 2 * per_bank, rules, addrs, words);
  endfunction
endclass
