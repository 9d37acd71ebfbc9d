// Exact match definitions

package mzp_exact_pkg;

  import mzp_pkg::*;

  localparam int unsigned NUM_BANKS = 4;
  localparam int unsigned BANK_SEL_W = 2;
  localparam int unsigned WALK_LIMIT = 16;
  localparam int unsigned HOP_W = 5;
  // A walk spends four cycles on every entry, so a lookup at chain position 4 holds its slot for
  // 21 cycles. Sixteen slots keep half a lookup per cycle in flight at that depth.
  localparam int unsigned SLOTS = 16;
  localparam int unsigned SLOT_W = 4;
  localparam int unsigned COUNT_W = 64;

  // RAM order in ram_err and RAM identifiers
  localparam int unsigned RAM_BUCKET = 0;
  localparam int unsigned RAM_BANK0 = 1;
  localparam int unsigned RAM_COUNT = 5;

  // Bucket word: the head of the chain and one valid bit per direction
  typedef struct packed {
    logic egress_valid;
    logic ingress_valid;
    logic [FLOW_W-1:0] head;
  } mzp_exact_bucket_t;

  // Flow entry, whose flow identifier is its index
  typedef struct packed {
    logic next_valid;
    logic [FLOW_W-1:0] next;
    mzp_action_t action;
    logic egress;
    mzp_flow_key_t key;
  } mzp_exact_entry_t;

  // Counter pair of one flow
  typedef struct packed {
    logic [COUNT_W-1:0] bytes;
    logic [COUNT_W-1:0] packets;
  } mzp_exact_count_t;

  // Key as an entry holds it, with the direction
  typedef struct packed {
    logic egress;
    mzp_flow_key_t key;
  } mzp_exact_match_t;

  // Outcome of one entry read
  typedef enum logic [2:0] {
    STEP_NEXT  = 3'd0,
    STEP_HIT   = 3'd1,
    STEP_MISS  = 3'd2,
    STEP_LIMIT = 3'd3,
    STEP_ERR   = 3'd4
  } mzp_exact_step_e;

  // Counter operations
  typedef enum logic [1:0] {
    COUNT_ADD  = 2'd0,
    COUNT_READ = 2'd1,
    COUNT_SET  = 2'd2
  } mzp_exact_count_op_e;

endpackage
