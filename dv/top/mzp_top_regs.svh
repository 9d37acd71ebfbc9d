// Register model from the register descriptions

typedef struct {
  string unit;
  string reg_name;
  string field;
  int unsigned msb;
  int unsigned lsb;
  string access;
  logic [31:0] reset;
} reg_field_t;

// First chunks that reassembly holds in its pools (eight line, eight fabric, four processor)
localparam int unsigned REASM_POOL_CHUNKS = 20;

class mzp_reg_model;
  reg_field_t fields[int unsigned][$];
  string names[int unsigned];
  string unit_list[$];
  mzp_cfg_t cfg;
  bit reasm_built;

  function int unsigned block_of(string unit);
    case (unit)
      "ctrl": return 0;
      "reasm": return 1;
      "bufmgr": return 2;
      "memport": return 3;
      "route": return 4;
      "exact": return 5;
      "gfilter": return 6;
      "resolve": return 7;
      "qm": return 8;
      "linesched": return 9;
      "fabsched": return 10;
      "oseg": return 11;
      "stats": return 12;
      default: return 15;
    endcase
  endfunction

  // Split one CSV line, keeping quoted commas
  function void split_csv(string line, ref string cells[$]);
    string item;
    bit quoted;
    cells.delete();
    item   = "";
    quoted = 1'b0;
    for (int i = 0; i < line.len(); i++) begin
      if (line[i] == "\"") quoted = !quoted;
      else if (line[i] == "," && !quoted) begin
        cells.push_back(item);
        item = "";
      end else if (line[i] != "\n" && line[i] != 8'd13) item = {item, string'(line[i])};
    end
    cells.push_back(item);
  endfunction

  function int unsigned parse_hex(string text);
    int unsigned value;
    if (text.len() > 2 && (text.substr(0, 1) == "0x" || text.substr(0, 1) == "0X")) begin
      text = text.substr(2, text.len() - 1);
    end
    void'($sscanf(text, "%h", value));
    return value;
  endfunction

  // Read doc/regs/<unit>.csv; a missing file is an error of the caller
  function bit load(string unit);
    int fd;
    string line;
    string cells[$];
    int unsigned base;
    int unsigned count;
    int unsigned offset;
    int unsigned bracket;
    string reg_name;
    fd = $fopen({"doc/regs/", unit, ".csv"}, "r");
    if (fd == 0) return 1'b0;
    unit_list.push_back(unit);
    base = block_of(unit) << 12;
    void'($fgets(line, fd));
    while (!$feof(
        fd
    )) begin
      reg_field_t field;
      line = "";
      void'($fgets(line, fd));
      if (line.len() < 4) continue;
      split_csv(line, cells);
      if (cells.size() < 6) continue;
      reg_name = cells[1];
      count = 1;
      bracket = 0;
      for (int i = 0; i < reg_name.len(); i++) if (reg_name[i] == "[") bracket = i;
      if (bracket != 0) begin
        void'($sscanf(reg_name.substr(bracket + 1, reg_name.len() - 2), "%d", count));
        reg_name = reg_name.substr(0, bracket - 1);
      end
      field.unit  = unit;
      field.field = cells[2];
      void'($sscanf(cells[3], "%d:%d", field.msb, field.lsb));
      field.access = cells[4];
      field.reset = parse_hex(cells[5]);
      offset = parse_hex(cells[0]);
      for (int n = 0; n < count; n++) begin
        field.reg_name = (count > 1) ? $sformatf("%s%0d", reg_name, n) : reg_name;
        fields[base+offset+4*n].push_back(field);
        names[base+offset+4*n] = field.reg_name;
      end
    end
    $fclose(fd);
    return 1'b1;
  endfunction

  function logic [31:0] mask(reg_field_t field);
    return ((64'd1 << (field.msb - field.lsb + 1)) - 1) << field.lsb;
  endfunction

  function logic [31:0] reset_value(int unsigned addr);
    logic [31:0] value;
    value = '0;
    foreach (fields[addr][i]) begin
      if (fields[addr][i].access != "WO") begin
        value |= (fields[addr][i].reset << fields[addr][i].lsb) & mask(fields[addr][i]);
      end
    end
    return value;
  endfunction

  function logic [31:0] access_mask(int unsigned addr, string access);
    logic [31:0] value;
    value = '0;
    foreach (fields[addr][i]) if (fields[addr][i].access == access) value |= mask(fields[addr][i]);
    return value;
  endfunction

  function logic [31:0] field_mask(int unsigned addr, string name);
    foreach (fields[addr][i]) if (fields[addr][i].field == name) return mask(fields[addr][i]);
    return '0;
  endfunction

  // Replace the reset value of one field, for values that depend on the build
  function void set_reset(string unit, string reg_name, string field, logic [31:0] value);
    int unsigned addr;
    addr = find(unit, reg_name);
    if (!fields.exists(addr)) return;
    foreach (fields[addr][i]) begin
      if (fields[addr][i].field == field) begin
        fields[addr][i].reset = value;
        return;
      end
    end
    $display("ERROR regs: no field %s in %s.%s", field, unit, reg_name);
  endfunction

  // The descriptions show the default build where a reset value depends on the build
  function void apply_build(mzp_cfg_t cfg, bit reasm_built);
    this.cfg = cfg;
    this.reasm_built = reasm_built;
    set_reset("ctrl", "BUILD", "IFS", cfg.num_if);
    set_reset("ctrl", "BUILD", "PORTS", cfg.num_fab_ports);
    set_reset("ctrl", "BUILD", "FLOWS", cfg.num_flows / 256);
    set_reset("ctrl", "BUILD", "RULES", cfg.num_rules / 16);
    set_reset("gfilter", "RULE_COUNT", "COUNT", cfg.num_rules);
    set_reset("bufmgr", "FILL_LOW", "entries", cfg.free_cache_depth / 4);
    set_reset("bufmgr", "SPILL_HIGH", "entries", cfg.free_cache_depth * 3 / 4);
    set_reset("bufmgr", "FREE0", "chunks", cfg.num_chunks / 2);
    set_reset("bufmgr", "FREE1", "chunks", cfg.num_chunks / 2);
    set_reset("fabsched", "CAPACITY", "rate", 32000 - 256 * (cfg.num_fab_ports - 1));
  endfunction

  // First chunks that reassembly takes for its pools once it runs, per channel. Each goes to
  // the channel with more free chunks, channel 0 on a tie, unless the reserve refuses it.
  function void pool_chunks(output int unsigned taken[2]);
    int unsigned free_count[2];
    int unsigned reserve[2];
    int unsigned channel;
    taken = '{0, 0};
    if (!reasm_built) return;
    free_count = '{cfg.num_chunks / 2, cfg.num_chunks / 2};
    reserve[0] = reset_value(find("bufmgr", "RESERVE0"));
    reserve[1] = reset_value(find("bufmgr", "RESERVE1"));
    for (int i = 0; i < REASM_POOL_CHUNKS; i++) begin
      channel = (free_count[1] > free_count[0]) ? 1 : 0;
      if (free_count[channel] > reserve[channel]) begin
        free_count[channel]--;
        taken[channel]++;
      end
    end
  endfunction

  // Value of a register once initialization has ended, with no traffic since
  function logic [31:0] settled_value(int unsigned addr);
    logic [31:0] value;
    string unit;
    string reg_name;
    int unsigned taken[2];
    int unsigned fill_low;
    int unsigned channel;
    value = reset_value(addr);
    unit = fields[addr][0].unit;
    reg_name = names[addr];
    foreach (fields[addr][i]) begin
      if (fields[addr][i].field == "INIT_DONE" && fields[addr][i].access == "RO") begin
        value |= mask(fields[addr][i]);
      end
    end
    if (unit == "ctrl" && reg_name == "STATUS") value |= field_mask(addr, "LINK_UP");
    if (unit == "ctrl" && reg_name == "IRQ_STATUS") value |= field_mask(addr, "INIT_DONE");
    if (unit == "qm" && reg_name == "FREE_DESC") value = cfg.num_desc;

    // Pools of first chunks, and caches topped up with fresh chunks to FILL_LOW
    if (unit == "bufmgr") begin
      pool_chunks(taken);
      fill_low = reset_value(find("bufmgr", "FILL_LOW"));
      channel  = (reg_name.len() > 0 && reg_name[reg_name.len()-1] == "1") ? 1 : 0;
      case (reg_name)
        "FREE0", "FREE1": value = cfg.num_chunks / 2 - taken[channel];
        "CACHED0", "CACHED1": begin
          value = cfg.num_chunks / 2 - taken[channel];
          if (value > fill_low) value = fill_low;
        end
        "CHAINED": value = taken[0] + taken[1];
        default: ;
      endcase
    end
    return value;
  endfunction

  function int unsigned find(string unit, string reg_name);
    foreach (names[addr]) begin
      if (names[addr] == reg_name && fields[addr][0].unit == unit) return addr;
    end
    $display("ERROR regs: no register %s in %s", reg_name, unit);
    return 32'hFFFF_FFFF;
  endfunction
endclass
