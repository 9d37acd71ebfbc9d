// Output segmentation definitions

package mzp_oseg_pkg;

  import mzp_pkg::*;

  // Packet positions count bytes or 16-byte quads from the first IH byte
  localparam int unsigned OFFSET_W = LEN_W;
  localparam int unsigned QUAD_W = 10;
  localparam int unsigned QUAD_BITS = 8 * SLOT_BYTES;
  localparam int unsigned VOQ_W = 8;
  localparam int unsigned CREDIT_W = 10;
  localparam int unsigned AVAIL_W = CREDIT_W + 2;

  typedef logic [QUAD_BITS-1:0] quad_t;

  // Chain walk of one stream
  typedef struct packed {
    logic [OFFSET_W-1:0] start;
    logic [OFFSET_W-1:0] stop;
    mzp_chunk_t chunk;
    logic [VOQ_W-1:0] voq;
    logic resume;
    logic spec;
  } rd_job_t;

  // Cell formatting of one fabric job
  typedef struct packed {
    logic close;
    logic pkt_start;
    logic resume;
    logic spec;
    logic [VOQ_W-1:0] voq;
    logic [QUAD_W-1:0] cells;
    logic [QUAD_W-1:0] start_quad;
    mzp_desc_t desc;
    mzp_qid_t qid;
  } fab_job_t;

  // Parked packet of one fabric stream
  typedef struct packed {
    logic [QUAD_W-1:0] quad;
    mzp_chunk_t chunk;
    mzp_desc_t desc;
    mzp_qid_t qid;
  } park_word_t;

  // Packet that waits behind a parked one
  typedef struct packed {
    mzp_desc_t desc;
    mzp_qid_t  qid;
  } follow_word_t;

  // Bytes in DRAM of a packet: the IH and the datagram
  function automatic logic [OFFSET_W-1:0] stored_bytes(mzp_len_t len);
    return OFFSET_W'(len) + OFFSET_W'(IH_BYTES);
  endfunction

  // Quads in DRAM of a packet
  function automatic logic [QUAD_W-1:0] stored_quads(mzp_len_t len);
    logic [OFFSET_W-1:0] bytes;
    bytes = stored_bytes(len) + OFFSET_W'(SLOT_BYTES - 1);
    return QUAD_W'(bytes >> 4);
  endfunction

  // Rebuild the IH from the descriptor, keeping what reassembly recorded
  function automatic quad_t rebuild_ih(quad_t stored, mzp_desc_t desc, mzp_qid_t qid, logic fabric);
    mzp_ih_t old_ih;
    mzp_ih_t new_ih;
    logic unused_fields;
    old_ih = mzp_ih_t'(stored);
    unused_fields = ^{old_ih, desc.head, desc.nchunks};
    new_ih = '0;
    new_ih.len = desc.len;
    new_ih.src = old_ih.src;
    new_ih.cmd = fabric ? CMD_EGRESS : old_ih.cmd;
    new_ih.in_port = old_ih.in_port;
    new_ih.in_if = old_ih.in_if;
    new_ih.out_port = desc.out_port;
    new_ih.out_if = desc.out_if;
    new_ih.cls = desc.cls;
    new_ih.flow_hash = desc.flow_hash;
    new_ih.flow_id = desc.flow_id;
    new_ih.qkind = qid.kind;
    new_ih.qindex = qid.index;
    new_ih.timestamp = old_ih.timestamp;
    new_ih.flags = desc.flags;
    return quad_t'(new_ih);
  endfunction

endpackage
