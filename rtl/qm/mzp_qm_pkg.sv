// Queue manager types

package mzp_qm_pkg;

  import mzp_pkg::*;

  localparam int unsigned QM_CNT_W = 17;
  localparam int unsigned QM_BYTE_W = 30;
  localparam int unsigned QM_BACKLOG_W = 24;
  localparam int unsigned QM_BACKLOG_LANES = 2;

  // Sources of the dequeue slot
  localparam logic [1:0] SRC_LINE_DEQ = 2'd0;
  localparam logic [1:0] SRC_FAB_DEQ = 2'd1;
  localparam logic [1:0] SRC_DROP = 2'd2;

  // Operations of the enqueue slot
  localparam logic [1:0] OP_ENQ = 2'd0;
  localparam logic [1:0] OP_TBL_RD = 2'd1;
  localparam logic [1:0] OP_TBL_WR = 2'd2;

  // One queued packet, as the queue state and the link words hold it
  typedef struct packed {
    mzp_nchunk_t nch;
    mzp_len_t len;
    logic [DESC_W-1:0] idx;
  } mzp_qm_pkt_t;

  // Enqueue side of a queue, with its configuration
  typedef struct packed {
    logic broken;
    logic [CLASS_W-1:0] aclass;
    logic [QM_CNT_W-1:0] limit;
    logic [QM_BYTE_W-1:0] bytes;
    logic [QM_CNT_W-1:0] chunks;
    logic [QM_CNT_W-1:0] pkts;
    mzp_qm_pkt_t third;
    mzp_qm_pkt_t second;
    mzp_qm_pkt_t first;
    logic [DESC_W-1:0] tail_prev;
    logic [DESC_W-1:0] tail;
  } mzp_qm_erec_t;

  // Dequeue side of a queue
  typedef struct packed {
    logic broken;
    logic [QM_BYTE_W-1:0] bytes;
    logic [QM_CNT_W-1:0] chunks;
    logic [QM_CNT_W-1:0] pkts;
    logic third_valid;
    mzp_qm_pkt_t third;
    logic next_valid;
    mzp_qm_pkt_t next;
    logic head_valid;
    mzp_qm_pkt_t head;
  } mzp_qm_drec_t;

  // Chunk counts of the four best-effort queues of one interface
  typedef logic [3:0][QM_CNT_W-1:0] mzp_qm_be_t;

endpackage
