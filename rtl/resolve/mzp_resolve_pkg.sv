// Resolution unit types

package mzp_resolve_pkg;

  import mzp_pkg::*;

  // Packet fields kept in the reorder table until the merge
  typedef struct packed {
    logic [HASH_W-1:0] flow_hash;
    logic [5:0] dscp;
    logic [PQ_W-1:0] credit_queue;
    logic [3:0] credit_count;
    mzp_qid_t qid;
    logic [CLASS_W-1:0] cls;
    logic [IF_W-1:0] out_if;
    logic [PORT_W-1:0] out_port;
    mzp_cmd_e cmd;
    mzp_src_e src;
    mzp_len_t len;
    mzp_nchunk_t nchunks;
    mzp_chunk_t head;
  } mzp_resolve_rec_t;

  // Route answer as stored per tag
  typedef struct packed {
    mzp_route_result_t result;
    logic err;
    logic hit;
  } mzp_resolve_route_t;

  // Best-effort queues per line interface, as index bits
  localparam int unsigned BE_SEL_W = 2;

  // Outcomes, each with its own counter
  localparam int unsigned OUT_VOQ = 0;
  localparam int unsigned OUT_BE = 1;
  localparam int unsigned OUT_DIRECT = 2;
  localparam int unsigned OUT_PROC_ROUTE = 3;
  localparam int unsigned OUT_PROC_NOROUTE = 4;
  localparam int unsigned OUT_PROC_EXC = 5;
  localparam int unsigned OUT_DROP_ROUTE = 6;
  localparam int unsigned OUT_DROP_NOROUTE = 7;
  localparam int unsigned OUT_DROP_EXC = 8;
  localparam int unsigned OUT_DROP_CMD = 9;
  localparam int unsigned OUT_REC_ERR = 10;
  localparam int unsigned OUT_CREDIT = 11;
  localparam int unsigned NUM_OUTCOMES = 12;

  // Packets that take the route lookup
  function automatic logic is_ingress(mzp_src_e src, mzp_cmd_e cmd);
    return (src == SRC_LINE) || ((src != SRC_FABRIC) && (cmd == CMD_INGRESS));
  endfunction

  function automatic logic is_egress(mzp_src_e src, mzp_cmd_e cmd);
    return (src == SRC_FABRIC) || ((src != SRC_LINE) && (cmd == CMD_EGRESS));
  endfunction

endpackage
