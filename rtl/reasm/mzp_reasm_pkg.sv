// Reassembly internal types

package mzp_reasm_pkg;

  import mzp_pkg::*;

  // Input paths
  localparam int unsigned PATH_LINE = 0;
  localparam int unsigned PATH_FAB = 1;
  localparam int unsigned PATH_PROC = 2;
  localparam int unsigned NUM_PATHS = 3;
  localparam int unsigned PATH_W = 2;

  localparam int unsigned CTX_W = 8;
  localparam int unsigned GEN_W = 8;
  localparam int unsigned MARK_W = 16;
  localparam int unsigned NBYTES_W = 6;
  localparam int unsigned DLEN_W = 14;
  localparam int unsigned CQ_SLOT_W = 8;
  localparam int unsigned BEAT_BYTES_W = 7;

  // Fixed IP header sizes
  localparam int unsigned IPV4_HDR_BYTES = 20;
  localparam int unsigned IPV6_HDR_BYTES = 40;

  // Claimed datagram length, up to 40 + 65,535 for IPv6
  localparam int unsigned CLAIM_W = 17;

  // Largest chain: 16-byte IH and 9,216 datagram bytes in 256-byte chunks
  localparam int unsigned MAX_CHUNKS = (IH_BYTES + MAX_PKT_BYTES + CHUNK_BYTES - 1) / CHUNK_BYTES;

  // Drop reasons, one counter each
  typedef enum logic [3:0] {
    DROP_NONE     = 4'd0,
    DROP_ABORT    = 4'd1,
    DROP_OVERLEN  = 4'd2,
    DROP_TRUNC    = 4'd3,
    DROP_MISMATCH = 4'd4,
    DROP_HDR      = 4'd5,
    DROP_TIMEOUT  = 4'd6,
    DROP_NOBUF    = 4'd7,
    DROP_WRERR    = 4'd8,
    DROP_FABRIC   = 4'd9,
    DROP_ECC      = 4'd10
  } mzp_reasm_reason_e;
  localparam int unsigned NUM_REASONS = 11;

  // Packet instance that a DRAM write belongs to
  typedef struct packed {
    logic [PATH_W-1:0] path;
    logic [CTX_W-1:0]  ctx;
    logic [GEN_W-1:0]  gen;
  } mzp_reasm_tag_t;

  // Line-format beat: 32 bytes at packet offset 16 + 32k
  typedef struct packed {
    logic [LINE_DATA_W-1:0] data;
    logic [NBYTES_W-1:0] nbytes;
    logic last;
    logic aborted;
    logic cut;
    logic [CTX_W-1:0] ctx;
    logic [IH_BYTES*8-1:0] ih;
  } mzp_reasm_beat_t;

  // Last activity of a context, for the time-out scan
  typedef struct packed {
    logic active;
    logic [TS_W-1:0] last_seen;
  } mzp_reasm_shadow_t;

  // Chunk write whose strobes cover its first bytes
  typedef struct packed {
    logic [MEM_DATA_W-1:0] data;
    logic [BEAT_BYTES_W-1:0] nbytes;
    logic [1:0] beat;
    mzp_chunk_t chunk;
  } mzp_reasm_cw_t;

  // A chunk write, and for beat 0 the commit entry that waits for it
  typedef struct packed {
    mzp_reasm_cw_t wr;
    mzp_reasm_tag_t tag;
    logic beat0;
    logic [CQ_SLOT_W-1:0] slot;
  } mzp_reasm_wr_t;

  // Packet that passed the context checks, on its way to commit
  typedef struct packed {
    logic [HDR_BYTES*8-1:0] hdr;
    logic [IH_BYTES*8-1:0] ih_in;
    mzp_reasm_tag_t tag;
    logic [PORT_W-1:0] in_port;
    logic [DLEN_W-1:0] len;
    logic [TS_W-1:0] timestamp;
    mzp_chunk_t head;
    mzp_nchunk_t nchunks;
    logic failed;
  } mzp_reasm_fin_t;

  typedef struct packed {
    mzp_chunk_t head;
    mzp_nchunk_t nchunks;
    logic [MARK_W-1:0] mark;
  } mzp_reasm_rel_t;

  // Next-chunk request of one context
  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic toggle;
    mzp_chunk_t prev;
  } mzp_reasm_areq_t;

  // Allocated chunk waiting in a context's slot
  typedef struct packed {
    logic toggle;
    logic ok;
    mzp_chunk_t chunk;
  } mzp_reasm_slot_t;

  // Fabric stream context
  localparam int unsigned FAB_POS_W = 15;

  typedef struct packed {
    logic open;
    logic [SEQ_W-1:0] exp_seq;
    logic [1:0] start_slot;
    logic [FAB_POS_W-1:0] pos;
    logic [FAB_POS_W-1:0] plen;
    mzp_chunk_t head;
    mzp_chunk_t cur;
    mzp_nchunk_t nchunks;
    logic req;
    logic toggle;
    logic [GEN_W-1:0] gen;
    logic [TS_W-1:0] timestamp;
    logic [TS_W-1:0] last_seen;
  } mzp_reasm_fab_st_t;

  // Chunk write response tracking
  function automatic logic mark_reached(logic [MARK_W-1:0] count, logic [MARK_W-1:0] mark);
    logic [MARK_W-1:0] diff;
    diff = count - mark;
    return !diff[MARK_W-1];
  endfunction

  // Byte mask of the first n bytes
  function automatic logic [63:0] first_bytes(logic [6:0] n);
    logic [63:0] mask;
    for (int i = 0; i < 64; i++) mask[i] = (7'(i) < n);
    return mask;
  endfunction

endpackage
