// Control block definitions

package mzp_ctrl_pkg;

  import mzp_pkg::*;

  // Table-update queue entry
  typedef enum logic [1:0] {
    SEQ_OP_WRITE   = 2'd0,
    SEQ_OP_BARRIER = 2'd1
  } mzp_seq_op_e;

  typedef struct packed {
    mzp_seq_op_e op;
    logic [TBL_ID_W-1:0] table_id;
    logic [TBL_ADDR_W-1:0] addr;
    logic [TBL_DATA_W-1:0] data;
  } mzp_seq_cmd_t;

endpackage
