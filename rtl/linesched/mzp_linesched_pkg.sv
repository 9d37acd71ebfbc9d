// Line scheduler types

package mzp_linesched_pkg;

  // Finish tags and weights
  localparam int unsigned FTAG_W = 40;
  localparam int unsigned INVW_W = 24;
  localparam int unsigned SHIFT_W = 5;

  // Calendar geometry: three levels of 64 buckets over an 18-bit bucket number
  localparam int unsigned DIGIT_W = 6;
  localparam int unsigned BUCKETS = 64;
  localparam int unsigned LEVELS = 3;
  localparam int unsigned BNUM_W = LEVELS * DIGIT_W;

  // Shaper arithmetic
  localparam int unsigned RATE_W = 32;
  localparam int unsigned RATE_FRAC = 28;
  localparam int unsigned TOKEN_FRAC = 20;
  localparam int unsigned BURST_W = 16;
  localparam int unsigned TOKEN_W = BURST_W + 1 + TOKEN_FRAC;
  localparam int unsigned OVERHEAD_W = 8;
  localparam int unsigned QUANTUM_W = 16;

  // Stored quanta are XORed with this, so that a zeroed RAM gives one maximum packet
  localparam logic [QUANTUM_W-1:0] QUANTUM_DEFAULT = 16'd9216;

  // Table identifiers inside the owner's range
  localparam logic [5:0] TBL_FLOW = 6'd56;
  localparam logic [5:0] TBL_IFACE = 6'd57;
  localparam logic [5:0] TBL_SHAPER = 6'd58;

  // Calendar commands
  typedef enum logic [2:0] {
    CAL_POP      = 3'd0,
    CAL_ACTIVATE = 3'd1,
    CAL_REINSERT = 3'd2,
    CAL_RETIRE   = 3'd3,
    CAL_ADVANCE  = 3'd4,
    CAL_RESUME   = 3'd5,
    CAL_DROP     = 3'd6
  } cal_op_e;

  // Operations on the lengths held ahead of a reserved flow
  typedef enum logic [2:0] {
    LENS_APPEND = 3'd0,
    LENS_POP    = 3'd1,
    LENS_CLEAR  = 3'd2,
    LENS_SET    = 3'd3,
    LENS_PEEK   = 3'd4
  } lens_op_e;

  // Interface parameters read at the start of a turn
  typedef struct packed {
    logic [QUANTUM_W-1:0] be_quantum;
    logic [SHIFT_W-1:0] shift;
    logic [OVERHEAD_W-1:0] overhead;
    logic [QUANTUM_W-1:0] quantum_x;
  } iface_par_t;

  // Deficit round robin among the four best-effort queues of an interface, kept in its calendar
  // word. A deficit runs at most three packets in flight below zero.
  localparam int unsigned BE_QUEUES = 4;
  localparam int unsigned BE_DEFICIT_W = 18;
  typedef struct packed {
    logic [1:0] ptr;
    logic [BE_QUEUES-1:0][BE_DEFICIT_W-1:0] deficit;
  } be_drr_t;

  // Shaper parameters read by the refresh
  typedef struct packed {
    logic [BURST_W-1:0] burst;
    logic [RATE_W-1:0] rate;
    logic enable;
  } shaper_par_t;

  // Quantized position of a tag in the calendar
  typedef struct packed {
    logic [1:0] level;
    logic [DIGIT_W-1:0] bucket;
  } cal_slot_t;

  // Place a bucket number under the calendar cursor
  function automatic cal_slot_t cal_place(logic [BNUM_W-1:0] bnum, logic [BNUM_W-1:0] cursor);
    logic [BNUM_W-1:0] ahead;
    logic [BNUM_W-1:0] pos;
    cal_slot_t slot;
    ahead = bnum - cursor;

    // A tag behind the cursor goes to the bucket being served
    pos   = ahead[BNUM_W-1] ? cursor : bnum;
    if (pos[BNUM_W-1:DIGIT_W] == cursor[BNUM_W-1:DIGIT_W]) begin
      slot.level  = 2'd0;
      slot.bucket = pos[DIGIT_W-1:0];
    end else if (pos[BNUM_W-1:2*DIGIT_W] == cursor[BNUM_W-1:2*DIGIT_W]) begin
      slot.level  = 2'd1;
      slot.bucket = pos[2*DIGIT_W-1:DIGIT_W];
    end else begin
      slot.level  = 2'd2;
      slot.bucket = pos[BNUM_W-1:2*DIGIT_W];
    end
    return slot;
  endfunction

  // Lowest set bit of a bucket map
  function automatic logic [DIGIT_W-1:0] first_bucket(logic [BUCKETS-1:0] map);
    logic [DIGIT_W-1:0] index;
    index = '0;
    for (int i = BUCKETS - 1; i >= 0; i--) if (map[i]) index = DIGIT_W'(i);
    return index;
  endfunction

endpackage
