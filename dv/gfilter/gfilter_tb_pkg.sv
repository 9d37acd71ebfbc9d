// General filter testbench classes

package gfilter_tb_pkg;

  import mzp_pkg::*;

  localparam int NUM_RANGE_FIELDS = 4;
  localparam int ACTION_W = $bits(mzp_action_t);
  localparam int PROTO_ROWS = 512;
  localparam int INPUT_SOURCE_ROWS = 290;
  localparam int INPUT_ROWS = 2 * INPUT_SOURCE_ROWS;

  // Table identifiers, as the specification numbers them
  localparam int TBL_BOUNDS = 32;
  localparam int TBL_MAP = 33;
  localparam int TBL_PROTO = 40;
  localparam int TBL_INPUT = 41;
  localparam int TBL_ACTION = 42;
  localparam int TBL_MASK = 43;
  localparam int TBL_SWAP = 47;

  typedef enum int {
    IN_ANY = 0,
    IN_LINE = 1,
    IN_FABRIC = 2,
    IN_PROC = 3
  } input_kind_e;

  typedef enum int {
    DIR_ANY = 0,
    DIR_INGRESS = 1,
    DIR_EGRESS = 2
  } direction_e;

  typedef struct {
    bit v6;
    bit [127:0] src_addr;
    bit [127:0] dst_addr;
    bit [7:0] proto;
    bit [15:0] src_port;
    bit [15:0] dst_port;
    bit egress;
    bit [1:0] src;
    bit [4:0] in_port;
    bit [7:0] in_if;
  } gf_key_t;

  typedef struct {
    bit excl_hit;
    int excl_rule;
    bit [ACTION_W-1:0] excl_action;
    bit mon_hit;
    int mon_rule;
    bit [ACTION_W-1:0] mon_action;
  } gf_result_t;

  typedef struct {
    int table_id;
    int addr;
    bit [511:0] data;
  } table_write_t;

  function automatic bit [127:0] prefix_mask(int len);
    bit [127:0] mask;
    mask = '0;
    for (int i = 0; i < len; i++) mask[127-i] = 1'b1;
    return mask;
  endfunction

  function automatic bit [127:0] random128();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  function automatic bit [ACTION_W-1:0] random_action();
    return ACTION_W'({$urandom, $urandom});
  endfunction

  // One filter rule
  class gf_rule;
    bit v6;
    bit [127:0] src_addr;
    int src_len;
    bit [127:0] dst_addr;
    int dst_len;
    bit [15:0] src_port_lo;
    bit [15:0] src_port_hi;
    bit [15:0] dst_port_lo;
    bit [15:0] dst_port_hi;
    bit proto_any;
    bit [7:0] proto;
    input_kind_e in_kind;
    bit in_any;
    bit [7:0] in_value;
    direction_e direction;
    bit excl;
    bit [ACTION_W-1:0] action;

    // Range of a field in the search key space: addresses, source port, destination port
    function void range_of(int field, output bit [127:0] lo, output bit [127:0] hi);
      case (field)
        0: begin
          lo = src_addr & prefix_mask(src_len);
          hi = lo | ~prefix_mask(src_len);
        end
        1: begin
          lo = dst_addr & prefix_mask(dst_len);
          hi = lo | ~prefix_mask(dst_len);
        end
        2: begin
          lo = 128'(src_port_lo);
          hi = 128'(src_port_hi);
        end
        default: begin
          lo = 128'(dst_port_lo);
          hi = 128'(dst_port_hi);
        end
      endcase
    endfunction

    function bit input_matches(bit [1:0] src, bit [4:0] in_port, bit [7:0] in_if);
      case (in_kind)
        IN_ANY: return 1'b1;
        IN_LINE: return src == SRC_LINE && (in_any || in_if == in_value);
        IN_FABRIC: return src == SRC_FABRIC && (in_any || in_port == in_value[4:0]);
        default: return src == SRC_PROC;
      endcase
    endfunction

    function bit direction_matches(bit egress);
      case (direction)
        DIR_ANY: return 1'b1;
        DIR_INGRESS: return !egress;
        default: return egress;
      endcase
    endfunction

    function bit covers(gf_key_t key);
      bit [127:0] lo;
      bit [127:0] hi;
      bit [127:0] value[4];
      if (key.v6 != v6) return 1'b0;
      value[0] = key.src_addr;
      value[1] = key.dst_addr;
      value[2] = 128'(key.src_port);
      value[3] = 128'(key.dst_port);
      for (int f = 0; f < NUM_RANGE_FIELDS; f++) begin
        range_of(f, lo, hi);
        if (value[f] < lo || value[f] > hi) return 1'b0;
      end
      if (!proto_any && key.proto != proto) return 1'b0;
      return input_matches(key.src, key.in_port, key.in_if) && direction_matches(key.egress);
    endfunction

    function string describe();
      return $sformatf(
          "%s src %h/%0d dst %h/%0d sport %0d-%0d dport %0d-%0d proto %s in %s%s dir %s %s",
          v6 ? "IPv6" : "IPv4",
          src_addr,
          src_len,
          dst_addr,
          dst_len,
          src_port_lo,
          src_port_hi,
          dst_port_lo,
          dst_port_hi,
          proto_any ? "any" : $sformatf(
              "%0d", proto
          ),
          in_kind.name(),
          in_any ? "" : $sformatf(
              " %0d", in_value
          ),
          direction.name(),
          excl ? "exclusive" : "monitor"
      );
    endfunction
  endclass

  // Random rules with every field kind, wildcards included
  function automatic gf_rule random_rule(bit [127:0] seeds[$]);
    gf_rule rule;
    rule = new();
    rule.v6 = $urandom_range(0, 1);
    for (int f = 0; f < 2; f++) begin
      bit [127:0] addr;
      int len;
      addr = random128();
      if ($urandom_range(0, 1)) addr = seeds[$urandom_range(0, seeds.size()-1)] ^ (addr >> 40);
      case ($urandom_range(
          0, 3
      ))
        0: len = 0;
        1: len = rule.v6 ? 128 : 32;
        default: len = $urandom_range(1, rule.v6 ? 128 : 32);
      endcase
      if (!rule.v6) addr[95:0] = '0;
      if (f == 0) begin
        rule.src_addr = addr;
        rule.src_len  = len;
      end else begin
        rule.dst_addr = addr;
        rule.dst_len  = len;
      end
    end
    for (int f = 0; f < 2; f++) begin
      bit [15:0] lo;
      bit [15:0] hi;
      case ($urandom_range(
          0, 4
      ))
        0: begin
          lo = 0;
          hi = 16'hFFFF;
        end
        1: begin
          lo = 16'($urandom_range(0, 1100));
          hi = lo;
        end
        2: begin
          lo = 16'($urandom_range(0, 1100));
          hi = lo + 16'($urandom_range(0, 300));
        end
        3: begin
          lo = 16'($urandom);
          hi = 16'hFFFF;
        end
        default: begin
          lo = 16'($urandom);
          hi = 16'($urandom);
          if (hi < lo) {lo, hi} = {hi, lo};
        end
      endcase
      if (f == 0) begin
        rule.src_port_lo = lo;
        rule.src_port_hi = hi;
      end else begin
        rule.dst_port_lo = lo;
        rule.dst_port_hi = hi;
      end
    end
    rule.proto_any = ($urandom_range(0, 2) == 0);
    rule.proto = ($urandom_range(0, 3) == 0) ? 8'($urandom) :
        8'(($urandom_range(0, 2) == 0) ? 1 : ($urandom_range(0, 1) ? 6 : 17));
    rule.in_kind = input_kind_e'($urandom_range(0, 3));
    rule.in_any = $urandom_range(0, 1);
    rule.in_value = 8'($urandom_range(0, 7));
    if (rule.in_kind == IN_FABRIC) rule.in_value = 8'($urandom_range(0, 31));
    rule.direction = direction_e'($urandom_range(0, 2));
    rule.excl = ($urandom_range(0, 3) != 0);
    rule.action = random_action();
    return rule;
  endfunction

  // Linear scan: the lowest matching rule of each kind wins
  class gf_ref_model;
    gf_rule rules[$];

    function gf_result_t lookup(gf_key_t key);
      gf_result_t result;
      result = '{default: 0};
      foreach (rules[r]) begin
        if (rules[r].covers(key)) begin
          if (rules[r].excl && !result.excl_hit) begin
            result.excl_hit = 1'b1;
            result.excl_rule = r;
            result.excl_action = rules[r].action;
          end
          if (!rules[r].excl && !result.mon_hit) begin
            result.mon_hit = 1'b1;
            result.mon_rule = r;
            result.mon_action = rules[r].action;
          end
        end
      end
      return result;
    endfunction
  endclass

  // Table image of one bank, built from a rule list as the specification describes
  class gf_table_builder;
    int num_rules;
    int num_bounds;
    int log_bounds;
    bit [511:0] image[int];
    bit [127:0] bounds[NUM_RANGE_FIELDS][$];

    function new(int num_rules);
      this.num_rules = num_rules;
      num_bounds = 2 * num_rules;
      log_bounds = $clog2(num_bounds);
    endfunction

    static function int key_of(int table_id, int addr);
      return table_id * 65536 + addr;
    endfunction

    function void set(int table_id, int addr, bit [511:0] data);
      if (data != '0) image[key_of(table_id, addr)] = data;
    endfunction

    function void build(gf_rule rules[$]);
      image.delete();
      foreach (bounds[f]) bounds[f].delete();
      if (rules.size() > num_rules) $fatal(1, "bench: %0d rules do not fit", rules.size());

      // Interval boundaries and one map row per interval
      for (int f = 0; f < NUM_RANGE_FIELDS; f++) begin
        bit [127:0] top;
        bit seen[bit [127:0]];
        bit [127:0] point;
        seen.delete();
        top = (f < 2) ? '1 : 128'(16'hFFFF);
        foreach (rules[r]) begin
          bit [127:0] lo;
          bit [127:0] hi;
          rules[r].range_of(f, lo, hi);
          if (lo != 0) seen[lo] = 1'b1;
          if (hi != top) seen[hi+1] = 1'b1;
        end
        if (seen.first(point)) begin
          do bounds[f].push_back(point); while (seen.next(point));
        end
        for (int j = 0; j < bounds[f].size(); j++) begin
          if (f < 2) set(TBL_BOUNDS + 2 * f, j, 512'({1'b1, bounds[f][j]}));
          else set(TBL_BOUNDS + 2 * f, j, 512'({1'b1, bounds[f][j][15:0]}));
        end
        for (int i = 0; i <= bounds[f].size(); i++) begin
          bit [127:0] value;
          bit [511:0] row;
          value = (i == 0) ? '0 : bounds[f][i-1];
          row   = '0;
          foreach (rules[r]) begin
            bit [127:0] lo;
            bit [127:0] hi;
            rules[r].range_of(f, lo, hi);
            if (value >= lo && value <= hi) row[r] = 1'b1;
          end
          set(TBL_MAP + 2 * f, i, row);
        end
      end

      // Protocol rows by IP version, input rows by direction and source
      for (int row = 0; row < PROTO_ROWS; row++) begin
        bit [511:0] bits;
        bits = '0;
        foreach (rules[r]) begin
          if (rules[r].v6 == row[8] && (rules[r].proto_any || rules[r].proto == row[7:0]))
            bits[r] = 1'b1;
        end
        set(TBL_PROTO, row, bits);
      end
      for (int row = 0; row < INPUT_ROWS; row++) begin
        bit [511:0] bits;
        bit egress;
        int source;
        bit [1:0] src;
        egress = (row >= INPUT_SOURCE_ROWS);
        source = row % INPUT_SOURCE_ROWS;
        src = (source < 256) ? SRC_LINE : (source < 288) ? SRC_FABRIC : (source == 288) ? SRC_PROC : 2'd3;
        bits = '0;
        foreach (rules[r]) begin
          if (rules[r].direction_matches(
                  egress
              ) && rules[r].input_matches(
                  src, 5'(source - 256), 8'(source)
              ))
            bits[r] = 1'b1;
        end
        set(TBL_INPUT, row, bits);
      end

      // Actions and the exclusive mask
      begin
        bit [511:0] mask;
        mask = '0;
        foreach (rules[r]) begin
          set(TBL_ACTION, r, 512'(rules[r].action));
          mask[r] = rules[r].excl;
        end
        set(TBL_MASK, 0, mask);
      end
    endfunction

    // Writes that turn the old image of a bank into this one
    function void diff(bit [511:0] old_image[int], ref table_write_t writes[$]);
      int key;
      writes.delete();
      if (image.first(key)) begin
        do begin
          if (!old_image.exists(key) || old_image[key] != image[key])
            writes.push_back('{key / 65536, key % 65536, image[key]});
        end while (image.next(
            key
        ));
      end
      if (old_image.first(key)) begin
        do begin if (!image.exists(key)) writes.push_back('{key / 65536, key % 65536, '0});
            end while (old_image.next(key));
      end
    endfunction

    // Interval of a key: the number of boundaries at or below it
    function int interval(int field, bit [127:0] value);
      int count;
      count = 0;
      for (int j = 0; j < bounds[field].size(); j++) if (bounds[field][j] <= value) count++;
      return count;
    endfunction

    // Boundary positions (1 to 2N) that the binary search reads for a key
    function void search_path(int field, bit [127:0] value, ref int positions[$]);
      int i;
      positions.delete();
      positions.push_back(num_bounds);
      i = (bounds[field].size() >= num_bounds && bounds[field][num_bounds-1] <= value) ?
          num_bounds : 0;
      for (int level = 1; level <= log_bounds; level++) begin
        int step;
        step = num_bounds >> level;
        if (i == num_bounds) break;
        positions.push_back(i + step);
        if (i + step <= bounds[field].size() && bounds[field][i+step-1] <= value) i += step;
      end
    endfunction
  endclass

  // Memory and word that hold a boundary position, for injection
  function automatic void bound_location(int num_bounds, int position, output int mem,
                                         output int word);
    int log_bounds;
    int zeros;
    log_bounds = $clog2(num_bounds);
    if (position == num_bounds) begin
      mem  = 1;
      word = 0;
      return;
    end
    zeros = 0;
    while (((position >> zeros) & 1) == 0) zeros++;
    mem  = 1 + log_bounds - zeros;
    word = position >> (zeros + 1);
  endfunction

endpackage
