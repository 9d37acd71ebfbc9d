// General filter definitions

package mzp_gfilter_pkg;

  import mzp_pkg::*;
  import mzp_sram_pkg::*;

  // Range fields, searched over their interval boundaries
  localparam int unsigned FIELD_SRC_ADDR = 0;
  localparam int unsigned FIELD_DST_ADDR = 1;
  localparam int unsigned FIELD_SRC_PORT = 2;
  localparam int unsigned FIELD_DST_PORT = 3;
  localparam int unsigned NUM_RANGE_FIELDS = 4;

  // Identifier offsets that hold several memories
  localparam int unsigned FIELD_DIRECT = 4;
  localparam int unsigned FIELD_ACTION = 5;

  // Memory numbers inside one identifier
  localparam int unsigned MEM_MAP = 0;
  localparam int unsigned MEM_LEVEL0 = 1;
  localparam int unsigned MEM_PROTO = 0;
  localparam int unsigned MEM_INPUT = 1;
  localparam int unsigned MEM_ACTION_EXCL = 0;
  localparam int unsigned MEM_ACTION_MON = 1;
  localparam int unsigned MEM_MASK = 2;

  // Injection and error addresses carry the memory number above the word address
  localparam int unsigned MEM_WORD_W = 12;
  localparam int unsigned MEM_NUM_W = 4;

  localparam int unsigned ADDR_KEY_W = 128;
  localparam int unsigned PORT_KEY_W = 16;

  // Direct-indexed rows: protocol by IP version, input by direction and source
  localparam int unsigned PROTO_ROWS = 512;
  localparam int unsigned INPUT_ROW_FABRIC = 256;
  localparam int unsigned INPUT_ROW_PROC = 288;
  localparam int unsigned INPUT_ROW_OTHER = 289;
  localparam int unsigned INPUT_SOURCE_ROWS = 290;
  localparam int unsigned INPUT_ROWS = 2 * INPUT_SOURCE_ROWS;

  // Table identifiers of the window, from TBL_GFILTER_BASE
  localparam int unsigned TBL_OFS_BOUNDS = 0;
  localparam int unsigned TBL_OFS_MAP = 1;
  localparam int unsigned TBL_OFS_PROTO = 8;
  localparam int unsigned TBL_OFS_INPUT = 9;
  localparam int unsigned TBL_OFS_ACTION = 10;
  localparam int unsigned TBL_OFS_MASK = 11;
  localparam int unsigned TBL_OFS_SWAP = 15;

  // Pipeline cycles, counted from the cycle in which a lookup is accepted
  localparam int unsigned SEARCH_START = 1;
  localparam int unsigned MAP_TO_AND = 2;
  localparam int unsigned AND_TO_ACTION = 3;
  localparam int unsigned ACTION_TO_PUSH = 2;

  function automatic int unsigned log2_of(int unsigned value);
    int unsigned bits;
    bits = 0;
    while ((1 << bits) < value) bits++;
    return bits;
  endfunction

  // Read latency of a wrapper: flops decode in their read cycle, macros need a codeword register
  function automatic bit needs_read_reg(int unsigned data_w, int unsigned depth);
    return !use_flops(depth, data_w + mzp_ecc_bits(data_w));
  endfunction

  function automatic int unsigned mem_latency(int unsigned data_w, int unsigned depth);
    return 1 + 32'(needs_read_reg(data_w, depth));
  endfunction

  // Boundaries per bank: level 0 holds the last one, level l holds 2^(l-1)
  function automatic int unsigned level_words(int unsigned level);
    return (level <= 1) ? 1 : (1 << (level - 1));
  endfunction

  function automatic int unsigned num_levels(int unsigned num_bounds);
    return log2_of(num_bounds) + 1;
  endfunction

  // A level reads, registers the corrected word, and decides in the next cycle
  function automatic int unsigned level_cost(int unsigned key_w, int unsigned level);
    return mem_latency(key_w + 1, 2 * level_words(level)) + 1;
  endfunction

  function automatic int unsigned level_start(int unsigned key_w, int unsigned level);
    int unsigned cycle;
    cycle = SEARCH_START;
    for (int unsigned l = 0; l < level; l++) cycle += level_cost(key_w, l);
    return cycle;
  endfunction

  // Cycle in which the registered interval number of a field is ready
  function automatic int unsigned search_done(int unsigned key_w, int unsigned num_bounds);
    return level_start(key_w, num_levels(num_bounds)) + 1;
  endfunction

  function automatic int unsigned map_start(int unsigned num_bounds);
    int unsigned addr_done;
    int unsigned port_done;
    addr_done = search_done(ADDR_KEY_W, num_bounds);
    port_done = search_done(PORT_KEY_W, num_bounds);
    return (addr_done > port_done) ? addr_done : port_done;
  endfunction

  function automatic int unsigned action_start(int unsigned num_bounds);
    return map_start(num_bounds) + MAP_TO_AND + AND_TO_ACTION;
  endfunction

  function automatic int unsigned push_cycle(int unsigned num_bounds);
    return action_start(num_bounds) + ACTION_TO_PUSH;
  endfunction

  // Window targets
  typedef enum logic [1:0] {
    WIN_NONE = 2'd0,
    WIN_MEM  = 2'd1,
    WIN_SWAP = 2'd2
  } win_kind_e;

  typedef struct packed {
    win_kind_e kind;
    logic [2:0] field;
    logic [MEM_NUM_W-1:0] mem;
  } win_target_t;

endpackage
