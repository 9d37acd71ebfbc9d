// Queue manager enqueue and dequeue pipeline

module mzp_qm_pipe #(
    parameter mzp_pkg::mzp_cfg_t CFG = mzp_pkg::MZP_CFG_DEFAULT,
    parameter int unsigned RAM_ID_BASE = mzp_pkg::RAMID_QM_BASE,
    localparam int unsigned NUM_Q = CFG.num_fab_ports * 8 + CFG.num_flows + CFG.num_if * 4 +
        CFG.num_proc_queues,
    localparam int unsigned QAW = $clog2(NUM_Q),
    localparam int unsigned DAW = $clog2(CFG.num_desc),
    localparam int unsigned IFAW = $clog2(CFG.num_if),
    localparam int unsigned CNT_W = 17,
    localparam int unsigned BYTE_W = 30,
    localparam int unsigned NUM_RAMS = 6
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  mzp_pkg::mzp_ram_ctl_t                ram_ctl,
    output mzp_pkg::mzp_ram_err_t [NUM_RAMS-1:0] ram_err,
    output logic                                 init_done,

    // Dequeue slot
    input logic                        slot_d_valid,
    input logic              [    1:0] slot_d_src,
    input mzp_pkg::mzp_qid_t           slot_d_qid,
    input logic              [QAW-1:0] slot_d_q,

    // Enqueue slot, shared with table accesses
    input logic                           slot_e_valid,
    input logic               [      1:0] slot_e_op,
    input mzp_pkg::mzp_qid_t              slot_e_qid,
    input logic               [  QAW-1:0] slot_e_q,
    input mzp_pkg::mzp_desc_t             slot_e_desc,
    input logic                           slot_e_chunk_ok,
    input logic                           slot_e_tbl_bad,
    input logic               [      2:0] slot_e_cfg_class,
    input logic               [CNT_W-1:0] slot_e_cfg_limit,

    // Admission registers
    input logic [7:0][CNT_W-1:0] class_limit,
    input logic [CNT_W-1:0] be_limit,
    input logic [CNT_W-1:0] desc_reserve,

    // Push-out drop for the next dequeue slot
    output logic                        drop_valid,
    output mzp_pkg::mzp_qid_t           drop_qid,
    output logic              [QAW-1:0] drop_q,

    // Dequeue response
    output logic                  rsp_valid,
    output logic                  rsp_line,
    output mzp_pkg::mzp_deq_rsp_t rsp,

    // Events, dequeue side first
    output logic                 evt0_push,
    output logic                 evt0_fab,
    output mzp_pkg::mzp_qevent_t evt0,
    output logic                 evt1_push,
    output logic                 evt1_fab,
    output mzp_pkg::mzp_qevent_t evt1,

    // Releases, dequeue side first
    output logic                  rel0_push,
    output mzp_pkg::mzp_release_t rel0,
    output logic                  rel1_push,
    output mzp_pkg::mzp_release_t rel1,

    // Table response
    output logic                  tbl_rsp_valid,
    output mzp_pkg::mzp_tbl_rsp_t tbl_rsp,

    // Statistics and state
    output logic                        st_enq,
    output logic                        st_deq,
    output logic                        st_deq_empty,
    output logic                        st_drop_qlimit,
    output logic                        st_drop_class,
    output logic                        st_drop_desc,
    output logic                        st_drop_chunk,
    output logic                        st_pushout,
    output logic                        st_desc_err,
    output logic                        st_link_err,
    output logic [CNT_W-1:0]            st_leak_desc,
    output logic [CNT_W-1:0]            st_leak_chunk,
    output logic [      7:0][CNT_W-1:0] class_occ,
    output logic [CNT_W-1:0]            free_count,
    output logic [CNT_W-1:0]            queued_count,
    output logic [CNT_W-1:0]            leaked_count
);

  import mzp_pkg::*;

  localparam int unsigned FLOW_BASE = CFG.num_fab_ports * 8;
  localparam int unsigned BE_BASE = FLOW_BASE + CFG.num_flows;
  localparam int unsigned NUM_DESC = CFG.num_desc;

  localparam logic [1:0] SRC_LINE_DEQ = 2'd0;
  localparam logic [1:0] SRC_DROP = 2'd2;
  localparam logic [1:0] OP_ENQ = 2'd0;
  localparam logic [1:0] OP_TBL_RD = 2'd1;
  localparam logic [1:0] OP_TBL_WR = 2'd2;

  localparam int unsigned RAM_DESC = 0;
  localparam int unsigned RAM_LINK = 1;
  localparam int unsigned RAM_FREE = 2;
  localparam int unsigned RAM_EREC = 3;
  localparam int unsigned RAM_DREC = 4;
  localparam int unsigned RAM_BE = 5;

  // Enqueue side of a queue, with its configuration
  typedef struct packed {
    logic [CLASS_W-1:0] aclass;
    logic [CNT_W-1:0] limit;
    logic [BYTE_W-1:0] bytes;
    logic [CNT_W-1:0] chunks;
    logic [CNT_W-1:0] pkts;
    mzp_nchunk_t first_nch;
    mzp_len_t first_len;
    logic [DESC_W-1:0] first;
    logic [DESC_W-1:0] tail;
  } erec_t;

  // Dequeue side of a queue
  typedef struct packed {
    logic [BYTE_W-1:0] bytes;
    logic [CNT_W-1:0] chunks;
    logic [CNT_W-1:0] pkts;
    logic head_valid;
    mzp_nchunk_t head_nch;
    mzp_len_t head_len;
    logic [DESC_W-1:0] head;
  } drec_t;

  typedef logic [3:0][CNT_W-1:0] be_t;

  typedef struct packed {
    mzp_nchunk_t nch;
    mzp_len_t len;
    logic [DESC_W-1:0] next;
  } link_t;

  typedef struct packed {
    logic valid;
    logic [1:0] src;
    mzp_qid_t qid;
    logic [QAW-1:0] q;
    logic be;
    logic [IFAW-1:0] ifc;
    logic [1:0] sub;
  } dop_t;

  typedef struct packed {
    logic valid;
    logic [1:0] op;
    mzp_qid_t qid;
    logic [QAW-1:0] q;
    logic be;
    logic [IFAW-1:0] ifc;
    logic [1:0] sub;
    mzp_desc_t desc;
    logic chunk_ok;
    logic tbl_bad;
    logic [CLASS_W-1:0] cfg_class;
    logic [CNT_W-1:0] cfg_limit;
  } eop_t;

  localparam int unsigned EREC_W = $bits(erec_t);
  localparam int unsigned DREC_W = $bits(drec_t);
  localparam int unsigned BE_W = $bits(be_t);
  localparam int unsigned LINK_W = $bits(link_t);
  localparam int unsigned DESC_REC_W = $bits(mzp_desc_t);

  // Stage registers, with R covering the registered queue-state read
  dop_t a_d, r_d, b_d;
  eop_t a_e, r_e, b_e;

  // Dequeue at C
  dop_t c_d;
  logic c_d_nonempty;
  logic c_d_last;
  drec_t c_d_drec;
  logic [CNT_W-1:0] c_d_in_pkts;
  logic [CNT_W-1:0] c_d_in_chunks;
  logic [BYTE_W-1:0] c_d_in_bytes;
  logic [CLASS_W-1:0] c_d_aclass;
  be_t c_d_be;

  // Enqueue at C
  // Only some fields of these records are read at this stage
  /* verilator lint_off UNUSEDSIGNAL */
  eop_t c_e;
  /* verilator lint_on UNUSEDSIGNAL */
  logic c_e_admit;
  logic c_e_discard;
  logic c_e_empty;
  logic c_e_wr;
  erec_t c_e_erec;
  logic [DESC_W-1:0] c_e_desc_idx;
  logic [DESC_W-1:0] c_e_tail;
  be_t c_e_lens;
  be_t c_e_be_in;
  logic [CNT_W-1:0] c_e_occ_pkts;
  logic [CNT_W-1:0] c_e_occ_chunks;
  logic [BYTE_W-1:0] c_e_occ_bytes;

  // Dequeue write-back at D
  logic d_wr;
  logic [QAW-1:0] d_q;
  drec_t d_drec;
  logic d_be_wr;
  logic [IFAW-1:0] d_ifc;
  be_t d_be;

  // RAM read data
  erec_t erec_e_rdata, erec_d_rdata;
  drec_t drec_e_rdata, drec_d_rdata;
  be_t bee_rdata, bed_d_rdata, bed_e_rdata;
  mzp_desc_t desc_rdata;
  link_t link_rdata;
  logic desc_uncorr, link_uncorr;

  // Drop queue of each interface
  logic [1:0] drop_idx[CFG.num_if];

  // Free list
  logic free_push;
  logic [DAW-1:0] free_push_desc;
  logic free_pop;
  logic free_head_valid;
  logic [DAW-1:0] free_head;
  logic [DAW:0] free_module_count;
  logic free_leak;
  logic [CNT_W-1:0] free_now;

  // Class occupancy with the updates of the last cycle, which are applied a cycle late
  logic [7:0][CNT_W-1:0] class_now;

  // Map a queue identifier to its interface and position
  function automatic logic [IFAW+2:0] be_split(mzp_qid_t qid);
    return {qid.kind == QK_BE, IFAW'(qid.index[QIDX_W-1:2]), qid.index[1:0]};
  endfunction

  // Load the A stage from the slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_d <= '0;
      a_e <= '0;
    end else begin
      a_d.valid <= slot_d_valid;
      a_d.src <= slot_d_src;
      a_d.qid <= slot_d_qid;
      a_d.q <= slot_d_q;
      {a_d.be, a_d.ifc, a_d.sub} <= be_split(slot_d_qid);
      a_e.valid <= slot_e_valid;
      a_e.op <= slot_e_op;
      a_e.qid <= slot_e_qid;
      a_e.q <= slot_e_q;
      {a_e.be, a_e.ifc, a_e.sub} <= be_split(slot_e_qid);
      a_e.be <= (slot_e_op == OP_ENQ) && (slot_e_qid.kind == QK_BE);
      a_e.desc <= slot_e_desc;
      a_e.chunk_ok <= slot_e_chunk_ok;
      a_e.tbl_bad <= slot_e_tbl_bad;
      a_e.cfg_class <= slot_e_cfg_class;
      a_e.cfg_limit <= slot_e_cfg_limit;
    end
  end

  // Move A through R to B
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_d <= '0;
      r_e <= '0;
      b_d <= '0;
      b_e <= '0;
    end else begin
      r_d <= a_d;
      r_e <= a_e;
      b_d <= r_d;
      b_e <= r_e;
    end
  end

  // Keep last cycle's queue-state writes, which the registered reads miss
  logic e2_wr;
  logic [QAW-1:0] e2_q;
  erec_t e2_erec;
  logic e2_be_wr;
  logic [IFAW-1:0] e2_ifc;
  be_t e2_be_in;
  logic d2_wr;
  logic [QAW-1:0] d2_q;
  drec_t d2_drec;
  logic d2_be_wr;
  logic [IFAW-1:0] d2_ifc;
  be_t d2_be;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e2_wr <= 1'b0;
      e2_q <= '0;
      e2_erec <= '0;
      e2_be_wr <= 1'b0;
      e2_ifc <= '0;
      e2_be_in <= '0;
      d2_wr <= 1'b0;
      d2_q <= '0;
      d2_drec <= '0;
      d2_be_wr <= 1'b0;
      d2_ifc <= '0;
      d2_be <= '0;
    end else begin
      e2_wr <= c_e.valid && c_e_wr;
      e2_q <= c_e.q;
      e2_erec <= c_e_erec;
      e2_be_wr <= c_e.valid && c_e_admit && c_e.be;
      e2_ifc <= c_e.ifc;
      e2_be_in <= c_e_be_in;
      d2_wr <= d_wr;
      d2_q <= d_q;
      d2_drec <= d_drec;
      d2_be_wr <= d_be_wr;
      d2_ifc <= d_ifc;
      d2_be <= d_be;
    end
  end

  // ---------------------------------------------------------------------------
  // Dequeue at B

  /* verilator lint_off UNUSEDSIGNAL */
  erec_t bd_er;
  /* verilator lint_on UNUSEDSIGNAL */
  drec_t bd_dr;
  be_t bd_be;
  logic [CNT_W-1:0] bd_occ;
  logic bd_nonempty;
  logic bd_last;
  drec_t bd_drec;
  be_t bd_be_new;
  logic [DESC_W-1:0] bd_head;

  drec_t cd_drec_new;
  drec_t cd_drec_fwd;
  be_t cd_be_new;
  logic cd_flush;
  logic bd_flush_hit;
  logic [CNT_W-1:0] cd_rem_pkts;
  logic [CNT_W-1:0] cd_rem_chunks;

  always_comb begin
    // Pick the newest enqueue side
    bd_er = erec_d_rdata;
    if (e2_wr && (e2_q == b_d.q)) bd_er = e2_erec;
    if (c_e.valid && c_e_wr && (c_e.q == b_d.q)) bd_er = c_e_erec;

    // Pick the newest dequeue side
    bd_dr = drec_d_rdata;
    if (d2_wr && (d2_q == b_d.q)) bd_dr = d2_drec;
    if (d_wr && (d_q == b_d.q)) bd_dr = d_drec;
    if (c_d.valid && c_d_nonempty && (c_d.q == b_d.q)) bd_dr = cd_drec_fwd;

    bd_be = bed_d_rdata;
    if (d2_be_wr && (d2_ifc == b_d.ifc)) bd_be = d2_be;
    if (d_be_wr && (d_ifc == b_d.ifc)) bd_be = d_be;
    if (c_d.valid && c_d_nonempty && c_d.be && (c_d.ifc == b_d.ifc)) bd_be = cd_be_new;

    // Find the head. A flush at C of the same queue leaves it empty, which is applied last
    // because the flush comes from the link word read in this cycle.
    bd_flush_hit = cd_flush && (c_d.q == b_d.q);
    bd_occ = bd_er.pkts - bd_dr.pkts;
    bd_nonempty = b_d.valid && (bd_occ != '0) && !bd_flush_hit;
    bd_last = (bd_occ == CNT_W'(1));
    bd_drec = bd_dr;
    if (!bd_dr.head_valid) begin
      bd_drec.head = bd_er.first;
      bd_drec.head_len = bd_er.first_len;
      bd_drec.head_nch = bd_er.first_nch;
    end
    bd_head = bd_drec.head;

    // Count the packet out
    bd_drec.pkts = bd_dr.pkts + 1'b1;
    bd_drec.chunks = bd_dr.chunks + CNT_W'(bd_drec.head_nch);
    bd_drec.bytes = bd_dr.bytes + BYTE_W'(bd_drec.head_len);
    bd_be_new = bd_be;
    if (b_d.be) bd_be_new[b_d.sub] = bd_be[b_d.sub] + CNT_W'(bd_drec.head_nch);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_d <= '0;
      c_d_nonempty <= 1'b0;
      c_d_last <= 1'b0;
      c_d_drec <= '0;
      c_d_in_pkts <= '0;
      c_d_in_chunks <= '0;
      c_d_in_bytes <= '0;
      c_d_aclass <= '0;
      c_d_be <= '0;
    end else begin
      c_d <= b_d;
      c_d_nonempty <= bd_nonempty;
      c_d_last <= bd_last;
      c_d_drec <= bd_drec;
      c_d_in_pkts <= bd_er.pkts;
      c_d_in_chunks <= bd_er.chunks;
      c_d_in_bytes <= bd_er.bytes;
      c_d_aclass <= bd_er.aclass;
      c_d_be <= bd_be_new;
    end
  end

  // ---------------------------------------------------------------------------
  // Dequeue at C

  logic [CNT_W-1:0] cd_in_pkts;
  logic [CNT_W-1:0] cd_in_chunks;
  logic [BYTE_W-1:0] cd_in_bytes;
  logic cd_desc_bad;
  logic cd_same_enq;

  always_comb begin
    cd_desc_bad = c_d.valid && c_d_nonempty && desc_uncorr;
    cd_flush = c_d.valid && c_d_nonempty && !c_d_last && link_uncorr;

    // Count the enqueue of the same slot, which a flush takes too
    cd_same_enq = c_e.valid && c_e_admit && (c_e.q == c_d.q);
    cd_in_pkts = c_d_in_pkts + CNT_W'(cd_same_enq);
    cd_in_chunks = c_d_in_chunks + (cd_same_enq ? CNT_W'(c_e.desc.nchunks) : '0);
    cd_in_bytes = c_d_in_bytes + (cd_same_enq ? BYTE_W'(c_e.desc.len) : '0);
    cd_rem_pkts = cd_in_pkts - c_d_drec.pkts;
    cd_rem_chunks = cd_in_chunks - c_d_drec.chunks;

    // Advance the head
    cd_drec_new = c_d_drec;
    if (c_d_last || cd_flush) begin
      cd_drec_new.head_valid = 1'b0;
    end else begin
      cd_drec_new.head_valid = 1'b1;
      cd_drec_new.head = link_rdata.next;
      cd_drec_new.head_len = link_rdata.len;
      cd_drec_new.head_nch = link_rdata.nch;
    end
    if (cd_flush) begin
      cd_drec_new.pkts   = cd_in_pkts;
      cd_drec_new.chunks = cd_in_chunks;
      cd_drec_new.bytes  = cd_in_bytes;
    end

    cd_be_new = c_d_be;
    if (cd_flush && c_d.be) cd_be_new[c_d.sub] = c_d_be[c_d.sub] + cd_rem_chunks;

    // Forward the head without the flush, whose effect later stages apply on their own
    cd_drec_fwd = c_d_drec;
    cd_drec_fwd.head_valid = !c_d_last;
    cd_drec_fwd.head = link_rdata.next;
    cd_drec_fwd.head_len = link_rdata.len;
    cd_drec_fwd.head_nch = link_rdata.nch;
  end

  // Register the write-back, the response and the dequeue event
  logic d_evt_valid;
  logic d_evt_fab;
  mzp_qevent_t d_evt;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d_wr <= 1'b0;
      d_q <= '0;
      d_drec <= '0;
      d_be_wr <= 1'b0;
      d_ifc <= '0;
      d_be <= '0;
      rsp_valid <= 1'b0;
      rsp_line <= 1'b0;
      rsp <= '0;
      d_evt_valid <= 1'b0;
      d_evt_fab <= 1'b0;
      d_evt <= '0;
    end else begin
      d_wr <= c_d.valid && c_d_nonempty;
      d_q <= c_d.q;
      d_drec <= cd_drec_new;
      d_be_wr <= c_d.valid && c_d_nonempty && c_d.be;
      d_ifc <= c_d.ifc;
      d_be <= cd_be_new;

      rsp_valid <= c_d.valid && (c_d.src != SRC_DROP);
      rsp_line <= (c_d.src == SRC_LINE_DEQ);
      rsp.qid <= c_d.qid;
      rsp.desc <= (c_d_nonempty && !cd_desc_bad) ? desc_rdata : '0;
      rsp.err <= !c_d_nonempty || cd_desc_bad;
      rsp.next_valid <= c_d_nonempty && !c_d_last && !cd_flush;
      rsp.next_len <= (c_d_nonempty && !c_d_last && !cd_flush) ? link_rdata.len : '0;
      rsp.next_nchunks <= (c_d_nonempty && !c_d_last && !cd_flush) ? link_rdata.nch : '0;

      d_evt_valid <= c_d.valid && c_d_nonempty && (cd_flush || ((c_d.src == SRC_DROP) && c_d_last));
      d_evt_fab <= (c_d.qid.kind == QK_VOQ);
      d_evt <= '{head_nchunks: '0, head_len: '0, nonempty: 1'b0, qid: c_d.qid};
    end
  end

  // ---------------------------------------------------------------------------
  // Enqueue at B

  erec_t be_er;
  /* verilator lint_off UNUSEDSIGNAL */
  drec_t be_dr;
  /* verilator lint_on UNUSEDSIGNAL */
  be_t be_in;
  be_t be_out;
  be_t be_lens_keep;
  be_t be_lens_deq;
  be_t be_lens;
  logic be_same_q;
  logic be_deq_hit;
  logic be_flush_hit;
  logic [CNT_W-1:0] be_keep_pkts;
  logic [CNT_W-1:0] be_keep_chunks;
  logic [BYTE_W-1:0] be_keep_bytes;
  logic be_limit_keep;
  logic be_limit_deq;
  logic [CNT_W-1:0] be_class_base;
  logic [3:0][CNT_W-1:0] be_class_occs;
  logic [3:0] be_class_oks;
  logic [1:0] be_class_sel;
  be_t be_in_new;
  erec_t be_er_new;
  logic [CNT_W-1:0] be_occ_pkts;
  logic [CNT_W-1:0] be_occ_chunks;
  logic [BYTE_W-1:0] be_occ_bytes;
  logic be_empty;
  logic [CNT_W:0] be_free_now;
  logic be_is_enq;
  logic be_limit_ok;
  logic be_class_ok;
  logic be_desc_ok;
  logic be_admit;
  logic be_wr;
  logic [DESC_W-1:0] be_idx;
  logic ce_be_wr;

  assign ce_be_wr = c_e.valid && c_e_admit && c_e.be;

  always_comb begin
    // Pick the newest enqueue side
    be_er = erec_e_rdata;
    if (e2_wr && (e2_q == b_e.q)) be_er = e2_erec;
    if (c_e.valid && c_e_wr && (c_e.q == b_e.q)) be_er = c_e_erec;

    // Pick the newest dequeue counts, the same slot's dequeue last
    be_dr = drec_e_rdata;
    if (d2_wr && (d2_q == b_e.q)) be_dr = d2_drec;
    if (d_wr && (d_q == b_e.q)) be_dr = d_drec;
    if (c_d.valid && c_d_nonempty && (c_d.q == b_e.q)) be_dr = cd_drec_fwd;

    // Occupancy before the same slot's dequeue and before a flush at C. Both arrive late, so
    // every check is made for each outcome and the outcome only selects.
    be_same_q = b_d.valid && (b_d.q == b_e.q);
    be_deq_hit = bd_nonempty && be_same_q;
    be_flush_hit = cd_flush && (c_d.q == b_e.q);
    be_keep_pkts = be_er.pkts - be_dr.pkts;
    be_keep_chunks = be_er.chunks - be_dr.chunks;
    be_keep_bytes = be_er.bytes - be_dr.bytes;
    be_occ_pkts = be_keep_pkts;
    be_occ_chunks = be_keep_chunks;
    be_occ_bytes = be_keep_bytes;
    if (be_deq_hit) begin
      be_occ_pkts   = be_keep_pkts - 1'b1;
      be_occ_chunks = be_keep_chunks - CNT_W'(bd_drec.head_nch);
      be_occ_bytes  = be_keep_bytes - BYTE_W'(bd_drec.head_len);
    end
    if (be_flush_hit) begin
      be_occ_pkts   = '0;
      be_occ_chunks = '0;
      be_occ_bytes  = '0;
    end
    be_empty = be_flush_hit || (be_deq_hit ? (be_keep_pkts == CNT_W'(1)) : (be_keep_pkts == '0));

    // Packet limit
    be_limit_keep = (be_er.limit == '0) || (be_keep_pkts < be_er.limit);
    be_limit_deq = (be_er.limit == '0) || ((be_keep_pkts - 1'b1) < be_er.limit);
    be_limit_ok = be_flush_hit || (be_deq_hit ? be_limit_deq : be_limit_keep);

    // Occupancy of the admission class, for each of the dequeue and flush outcomes
    be_class_base = class_now[be_er.aclass];
    be_class_occs[0] = be_class_base;
    be_class_occs[1] = be_class_base - CNT_W'(bd_drec.head_nch);
    be_class_occs[2] = be_class_base - cd_rem_chunks;
    be_class_occs[3] = be_class_base - CNT_W'(bd_drec.head_nch) - cd_rem_chunks;
    for (int k = 0; k < 4; k++) be_class_oks[k] = be_class_occs[k] < class_limit[be_er.aclass];
    be_class_sel[0] = bd_nonempty && (bd_er.aclass == be_er.aclass);
    be_class_sel[1] = cd_flush && (c_d_aclass == be_er.aclass);
    be_class_ok = be_class_oks[be_class_sel];

    // Descriptors, counting the one the same slot's dequeue returns
    be_free_now = {1'b0, free_now};
    be_desc_ok = bd_nonempty ? (be_free_now >= {1'b0, desc_reserve}) :
        (be_free_now > {1'b0, desc_reserve});

    // Admission checks
    be_is_enq = b_e.valid && (b_e.op == OP_ENQ);
    be_admit = be_is_enq && be_limit_ok && be_class_ok && be_desc_ok && b_e.chunk_ok;

    // Take a free descriptor, or the one the same slot's dequeue returns
    be_idx = free_head_valid ? DESC_W'(free_head) : bd_head;

    // Update the enqueue side
    be_er_new = be_er;
    if (be_admit) begin
      be_er_new.tail   = be_idx;
      be_er_new.pkts   = be_er.pkts + 1'b1;
      be_er_new.chunks = be_er.chunks + CNT_W'(b_e.desc.nchunks);
      be_er_new.bytes  = be_er.bytes + BYTE_W'(b_e.desc.len);
      if (be_empty) begin
        be_er_new.first = be_idx;
        be_er_new.first_len = b_e.desc.len;
        be_er_new.first_nch = b_e.desc.nchunks;
      end
    end
    if (b_e.valid && (b_e.op == OP_TBL_WR) && !b_e.tbl_bad) begin
      be_er_new.limit  = b_e.cfg_limit;
      be_er_new.aclass = b_e.cfg_class;
    end
    be_wr = be_admit || (b_e.valid && (b_e.op == OP_TBL_WR) && !b_e.tbl_bad);

    // Best-effort lengths of the interface before the arrival
    be_in = bee_rdata;
    if (e2_be_wr && (e2_ifc == b_e.ifc)) be_in = e2_be_in;
    if (ce_be_wr && (c_e.ifc == b_e.ifc)) be_in = c_e_be_in;
    be_out = bed_e_rdata;
    if (d2_be_wr && (d2_ifc == b_e.ifc)) be_out = d2_be;
    if (d_be_wr && (d_ifc == b_e.ifc)) be_out = d_be;
    if (c_d.valid && c_d_nonempty && c_d.be && (c_d.ifc == b_e.ifc)) be_out = cd_be_new;
    for (int k = 0; k < 4; k++) begin
      be_lens_keep[k] = be_in[k] - be_out[k];
      be_lens_deq[k]  = be_in[k] - bd_be_new[k];
    end
    be_lens = (bd_nonempty && b_d.be && (b_d.ifc == b_e.ifc)) ? be_lens_deq : be_lens_keep;
    be_in_new = be_in;
    be_in_new[b_e.sub] = be_in[b_e.sub] + CNT_W'(b_e.desc.nchunks);
  end

  // Hand the descriptor over between the free list and the same slot
  assign free_pop = be_admit && free_head_valid;
  assign free_push = bd_nonempty && !(be_admit && !free_head_valid);
  assign free_push_desc = DAW'(bd_head);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_e <= '0;
      c_e_admit <= 1'b0;
      c_e_discard <= 1'b0;
      c_e_empty <= 1'b0;
      c_e_wr <= 1'b0;
      c_e_erec <= '0;
      c_e_desc_idx <= '0;
      c_e_tail <= '0;
      c_e_lens <= '0;
      c_e_be_in <= '0;
      c_e_occ_pkts <= '0;
      c_e_occ_chunks <= '0;
      c_e_occ_bytes <= '0;
    end else begin
      c_e <= b_e;
      c_e_admit <= be_admit;
      c_e_discard <= be_is_enq && !be_admit;
      c_e_empty <= be_empty;
      c_e_wr <= be_wr;
      c_e_erec <= be_er_new;
      c_e_desc_idx <= be_idx;
      c_e_tail <= be_er.tail;
      c_e_lens <= be_lens;
      c_e_be_in <= be_in_new;
      c_e_occ_pkts <= be_occ_pkts;
      c_e_occ_chunks <= be_occ_chunks;
      c_e_occ_bytes <= be_occ_bytes;
    end
  end

  // ---------------------------------------------------------------------------
  // Enqueue at C: push-out choice

  logic [CNT_W+1:0] ce_total;
  logic [1:0] ce_cur;
  logic ce_shortest;
  logic [1:0] ce_longest;
  logic [1:0] ce_pick;
  logic ce_pushout;

  always_comb begin
    ce_total = (CNT_W + 2)'(c_e_lens[0]) + (CNT_W + 2)'(c_e_lens[1]) +
        (CNT_W + 2)'(c_e_lens[2]) + (CNT_W + 2)'(c_e_lens[3]);
    ce_pushout = c_e.valid && c_e_admit && c_e.be && (ce_total >= (CNT_W + 2)'(be_limit));
    ce_cur = drop_idx[c_e.ifc];

    // Keep the drop queue until it is a shortest one
    ce_shortest = 1'b1;
    for (int k = 0; k < 4; k++) begin
      if (c_e_lens[ce_cur] > c_e_lens[k]) ce_shortest = 1'b0;
    end

    // Longest queue, the lowest index on a tie
    ce_longest = 2'd0;
    for (int k = 1; k < 4; k++) begin
      if (c_e_lens[k] > c_e_lens[ce_longest]) ce_longest = 2'(k);
    end
    ce_pick = ce_shortest ? ce_longest : ce_cur;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < CFG.num_if; i++) drop_idx[i] <= 2'd0;
      drop_valid <= 1'b0;
      drop_qid <= '0;
      drop_q <= '0;
    end else begin
      if (ce_pushout) drop_idx[c_e.ifc] <= ce_pick;
      drop_valid <= ce_pushout;
      drop_qid <= '{kind: QK_BE, index: QIDX_W'({c_e.ifc, ce_pick})};
      drop_q <= QAW'(BE_BASE) + QAW'({c_e.ifc, ce_pick});
    end
  end

  // Register the enqueue event after the dequeue event of the slot
  logic ce_evt_valid;
  logic d_evt1_valid;
  logic d_evt1_fab;
  mzp_qevent_t d_evt1;

  assign ce_evt_valid = c_e.valid && c_e_admit && c_e_empty;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d_evt1_valid <= 1'b0;
      d_evt1_fab <= 1'b0;
      d_evt1 <= '0;
    end else begin
      d_evt1_valid <= ce_evt_valid;
      d_evt1_fab <= (c_e.qid.kind == QK_VOQ);
      d_evt1 <= '{
          head_nchunks: c_e.desc.nchunks,
          head_len: c_e.desc.len,
          nonempty: 1'b1,
          qid: c_e.qid
      };
    end
  end

  // Push both events, the dequeue's first
  always_comb begin
    evt0_push = d_evt_valid;
    evt0_fab = d_evt_fab;
    evt0 = d_evt;
    evt1_push = d_evt1_valid;
    evt1_fab = d_evt1_fab;
    evt1 = d_evt1;
    if (!d_evt_valid) begin
      evt0_push = d_evt1_valid;
      evt0_fab = d_evt1_fab;
      evt0 = d_evt1;
      evt1_push = 1'b0;
    end
  end

  // Register the releases of a dropped packet and a discarded arrival, the drop first
  logic cd_rel_drop;
  logic ce_rel_discard;

  assign cd_rel_drop = c_d.valid && c_d_nonempty && (c_d.src == SRC_DROP) && !cd_desc_bad;
  assign ce_rel_discard = c_e.valid && c_e_discard;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel0_push <= 1'b0;
      rel0 <= '0;
      rel1_push <= 1'b0;
      rel1 <= '0;
    end else begin
      rel0_push <= cd_rel_drop || ce_rel_discard;
      rel1_push <= cd_rel_drop && ce_rel_discard;
      rel1 <= '{direct: 1'b0, nchunks: c_e.desc.nchunks, head: c_e.desc.head};
      if (cd_rel_drop)
        rel0 <= '{direct: 1'b0, nchunks: c_d_drec.head_nch, head: desc_rdata.head};
      else rel0 <= '{direct: 1'b0, nchunks: c_e.desc.nchunks, head: c_e.desc.head};
    end
  end

  // Answer table accesses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_rsp_valid <= 1'b0;
      tbl_rsp <= '0;
    end else begin
      tbl_rsp_valid <= c_e.valid && (c_e.op != OP_ENQ);
      tbl_rsp.err   <= c_e.tbl_bad;
      tbl_rsp.rdata <= '0;
      if (!c_e.tbl_bad && (c_e.op == OP_TBL_RD)) begin
        tbl_rsp.rdata[16:0]   <= c_e_erec.limit;
        tbl_rsp.rdata[26:24]  <= c_e_erec.aclass;
        tbl_rsp.rdata[48:32]  <= c_e_occ_pkts;
        tbl_rsp.rdata[80:64]  <= c_e_occ_chunks;
        tbl_rsp.rdata[125:96] <= c_e_occ_bytes;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Statistics and occupancy

  logic [CNT_W-1:0] queued_q;
  logic [CNT_W-1:0] leaked_q;
  logic [CNT_W-1:0] free_q;

  // Hold the updates of one cycle and apply them in the next, to keep admission off these adders
  logic pend_enq;
  logic [CLASS_W-1:0] pend_enq_class;
  logic [CNT_W-1:0] pend_enq_chunks;
  logic pend_deq;
  logic [CLASS_W-1:0] pend_deq_class;
  logic [CNT_W-1:0] pend_deq_chunks;
  logic pend_flush;
  logic [CLASS_W-1:0] pend_flush_class;
  logic [CNT_W-1:0] pend_flush_chunks;
  logic [CNT_W-1:0] pend_flush_pkts;
  logic pend_leak;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_enq <= 1'b0;
      pend_enq_class <= '0;
      pend_enq_chunks <= '0;
      pend_deq <= 1'b0;
      pend_deq_class <= '0;
      pend_deq_chunks <= '0;
      pend_flush <= 1'b0;
      pend_flush_class <= '0;
      pend_flush_chunks <= '0;
      pend_flush_pkts <= '0;
      pend_leak <= 1'b0;
    end else begin
      pend_enq <= be_admit;
      pend_enq_class <= be_er.aclass;
      pend_enq_chunks <= CNT_W'(b_e.desc.nchunks);
      pend_deq <= bd_nonempty;
      pend_deq_class <= bd_er.aclass;
      pend_deq_chunks <= CNT_W'(bd_drec.head_nch);
      pend_flush <= cd_flush;
      pend_flush_class <= c_d_aclass;
      pend_flush_chunks <= cd_rem_chunks;
      pend_flush_pkts <= cd_rem_pkts;
      pend_leak <= free_leak;
    end
  end

  always_comb begin
    for (int c = 0; c < 8; c++) begin
      class_now[c] = class_occ[c] +
          ((pend_enq && (pend_enq_class == 3'(c))) ? pend_enq_chunks : '0) -
          ((pend_deq && (pend_deq_class == 3'(c))) ? pend_deq_chunks : '0) -
          ((pend_flush && (pend_flush_class == 3'(c))) ? pend_flush_chunks : '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      class_occ <= '0;
      queued_q <= '0;
      leaked_q <= '0;
      free_q <= CNT_W'(NUM_DESC);
    end else begin
      class_occ <= class_now;
      queued_q <= queued_q + CNT_W'(pend_enq) - CNT_W'(pend_deq) -
          (pend_flush ? pend_flush_pkts : '0);
      leaked_q <= leaked_q + (pend_flush ? pend_flush_pkts : '0) + CNT_W'(pend_leak);
      free_q <= free_now;
    end
  end

  // Report the three descriptor counts as of the same cycle
  assign queued_count = queued_q;
  assign leaked_count = leaked_q;
  assign free_count = free_q;
  assign free_now = CNT_W'(free_module_count);

  assign st_enq = be_admit;
  assign st_drop_qlimit = be_is_enq && !be_limit_ok;
  assign st_drop_class = be_is_enq && be_limit_ok && !be_class_ok;
  assign st_drop_desc = be_is_enq && be_limit_ok && be_class_ok && !be_desc_ok;
  assign st_drop_chunk = be_is_enq && be_limit_ok && be_class_ok && be_desc_ok && !b_e.chunk_ok;
  assign st_deq = c_d.valid && (c_d.src != SRC_DROP) && c_d_nonempty && !cd_desc_bad;
  assign st_deq_empty = c_d.valid && (c_d.src != SRC_DROP) && !c_d_nonempty;
  assign st_pushout = c_d.valid && (c_d.src == SRC_DROP) && c_d_nonempty;
  assign st_desc_err = cd_desc_bad;
  assign st_link_err = cd_flush;
  assign st_leak_desc = (cd_flush ? cd_rem_pkts : '0) + CNT_W'(free_leak);
  assign st_leak_chunk = (cd_desc_bad ? CNT_W'(c_d_drec.head_nch) : '0) +
      (cd_flush ? cd_rem_chunks : '0);

  // ---------------------------------------------------------------------------
  // Memories

  mzp_ram_err_t [1:0] erec_err;
  mzp_ram_err_t [1:0] drec_err;
  mzp_ram_err_t [2:0] be_err;
  logic [10:0] ram_init;
  logic unused_rvalid;
  logic unused_corr;
  logic [10:0] rvalid_all;
  logic [10:0] corr_all;
  logic [10:0] uncorr_all;

  // Queue state, each record twice so both slots read it in one cycle
  mzp_ram_tp #(
      .DATA_W(EREC_W),
      .DEPTH(NUM_Q),
      .RAM_ID(RAM_ID_BASE + RAM_EREC),
      .READ_REG(1'b1)
  ) u_erec_e (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_en      (c_e.valid && c_e_wr),
      .wr_addr    (c_e.q),
      .wr_data    (c_e_erec),
      .rd_en      (a_e.valid),
      .rd_addr    (a_e.q),
      .rvalid     (rvalid_all[0]),
      .rdata      (erec_e_rdata),
      .rerr_corr  (corr_all[0]),
      .rerr_uncorr(uncorr_all[0]),
      .ctl        (ram_ctl),
      .err        (erec_err[0]),
      .init_done  (ram_init[0])
  );

  mzp_ram_tp #(
      .DATA_W(EREC_W),
      .DEPTH(NUM_Q),
      .RAM_ID(RAM_ID_BASE + RAM_EREC),
      .READ_REG(1'b1)
  ) u_erec_d (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_en      (c_e.valid && c_e_wr),
      .wr_addr    (c_e.q),
      .wr_data    (c_e_erec),
      .rd_en      (a_d.valid),
      .rd_addr    (a_d.q),
      .rvalid     (rvalid_all[1]),
      .rdata      (erec_d_rdata),
      .rerr_corr  (corr_all[1]),
      .rerr_uncorr(uncorr_all[1]),
      .ctl        (ram_ctl),
      .err        (erec_err[1]),
      .init_done  (ram_init[1])
  );

  mzp_ram_tp #(
      .DATA_W(DREC_W),
      .DEPTH(NUM_Q),
      .RAM_ID(RAM_ID_BASE + RAM_DREC),
      .READ_REG(1'b1)
  ) u_drec_d (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_en      (d_wr),
      .wr_addr    (d_q),
      .wr_data    (d_drec),
      .rd_en      (a_d.valid),
      .rd_addr    (a_d.q),
      .rvalid     (rvalid_all[2]),
      .rdata      (drec_d_rdata),
      .rerr_corr  (corr_all[2]),
      .rerr_uncorr(uncorr_all[2]),
      .ctl        (ram_ctl),
      .err        (drec_err[0]),
      .init_done  (ram_init[2])
  );

  mzp_ram_tp #(
      .DATA_W(DREC_W),
      .DEPTH(NUM_Q),
      .RAM_ID(RAM_ID_BASE + RAM_DREC),
      .READ_REG(1'b1)
  ) u_drec_e (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_en      (d_wr),
      .wr_addr    (d_q),
      .wr_data    (d_drec),
      .rd_en      (a_e.valid),
      .rd_addr    (a_e.q),
      .rvalid     (rvalid_all[3]),
      .rdata      (drec_e_rdata),
      .rerr_corr  (corr_all[3]),
      .rerr_uncorr(uncorr_all[3]),
      .ctl        (ram_ctl),
      .err        (drec_err[1]),
      .init_done  (ram_init[3])
  );

  // Best-effort chunk counts per interface
  mzp_ram_tp #(
      .DATA_W(BE_W),
      .DEPTH(CFG.num_if),
      .RAM_ID(RAM_ID_BASE + RAM_BE),
      .READ_REG(1'b1)
  ) u_be_in (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_en      (ce_be_wr),
      .wr_addr    (c_e.ifc),
      .wr_data    (c_e_be_in),
      .rd_en      (a_e.valid && a_e.be),
      .rd_addr    (a_e.ifc),
      .rvalid     (rvalid_all[4]),
      .rdata      (bee_rdata),
      .rerr_corr  (corr_all[4]),
      .rerr_uncorr(uncorr_all[4]),
      .ctl        (ram_ctl),
      .err        (be_err[0]),
      .init_done  (ram_init[4])
  );

  mzp_ram_tp #(
      .DATA_W(BE_W),
      .DEPTH(CFG.num_if),
      .RAM_ID(RAM_ID_BASE + RAM_BE),
      .READ_REG(1'b1)
  ) u_be_out_d (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_en      (d_be_wr),
      .wr_addr    (d_ifc),
      .wr_data    (d_be),
      .rd_en      (a_d.valid && a_d.be),
      .rd_addr    (a_d.ifc),
      .rvalid     (rvalid_all[5]),
      .rdata      (bed_d_rdata),
      .rerr_corr  (corr_all[5]),
      .rerr_uncorr(uncorr_all[5]),
      .ctl        (ram_ctl),
      .err        (be_err[1]),
      .init_done  (ram_init[5])
  );

  mzp_ram_tp #(
      .DATA_W(BE_W),
      .DEPTH(CFG.num_if),
      .RAM_ID(RAM_ID_BASE + RAM_BE),
      .READ_REG(1'b1)
  ) u_be_out_e (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_en      (d_be_wr),
      .wr_addr    (d_ifc),
      .wr_data    (d_be),
      .rd_en      (a_e.valid && a_e.be),
      .rd_addr    (a_e.ifc),
      .rvalid     (rvalid_all[6]),
      .rdata      (bed_e_rdata),
      .rerr_corr  (corr_all[6]),
      .rerr_uncorr(uncorr_all[6]),
      .ctl        (ram_ctl),
      .err        (be_err[2]),
      .init_done  (ram_init[6])
  );

  // Descriptors and links
  link_t link_wdata;

  assign link_wdata = '{nch: c_e.desc.nchunks, len: c_e.desc.len, next: c_e_desc_idx};

  mzp_ram_tp #(
      .DATA_W(DESC_REC_W),
      .DEPTH (NUM_DESC),
      .RAM_ID(RAM_ID_BASE + RAM_DESC)
  ) u_desc (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_en      (c_e.valid && c_e_admit),
      .wr_addr    (DAW'(c_e_desc_idx)),
      .wr_data    (c_e.desc),
      .rd_en      (bd_nonempty),
      .rd_addr    (DAW'(bd_head)),
      .rvalid     (rvalid_all[7]),
      .rdata      (desc_rdata),
      .rerr_corr  (corr_all[7]),
      .rerr_uncorr(desc_uncorr),
      .ctl        (ram_ctl),
      .err        (ram_err[RAM_DESC]),
      .init_done  (ram_init[7])
  );

  mzp_ram_tp #(
      .DATA_W(LINK_W),
      .DEPTH (NUM_DESC),
      .RAM_ID(RAM_ID_BASE + RAM_LINK)
  ) u_link (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_en      (c_e.valid && c_e_admit && !c_e_empty),
      .wr_addr    (DAW'(c_e_tail)),
      .wr_data    (link_wdata),
      .rd_en      (bd_nonempty),
      .rd_addr    (DAW'(bd_head)),
      .rvalid     (rvalid_all[8]),
      .rdata      (link_rdata),
      .rerr_corr  (corr_all[8]),
      .rerr_uncorr(link_uncorr),
      .ctl        (ram_ctl),
      .err        (ram_err[RAM_LINK]),
      .init_done  (ram_init[8])
  );

  mzp_qm_free #(
      .NUM_DESC(NUM_DESC),
      .RAM_ID  (RAM_ID_BASE + RAM_FREE)
  ) u_free (
      .clk       (clk),
      .rst_n     (rst_n),
      .ram_ctl   (ram_ctl),
      .ram_err   (ram_err[RAM_FREE]),
      .init_done (ram_init[9]),
      .push      (free_push),
      .push_desc (free_push_desc),
      .pop       (free_pop),
      .head_valid(free_head_valid),
      .head      (free_head),
      .count     (free_module_count),
      .leak      (free_leak)
  );

  assign ram_init[10] = 1'b1;
  assign rvalid_all[10:9] = '0;
  assign corr_all[10:9] = '0;
  assign uncorr_all[10:7] = '0;
  assign init_done = &ram_init;
  assign unused_rvalid = ^rvalid_all;
  assign unused_corr = ^{corr_all, uncorr_all};

  // Report one error per record kind
  assign ram_err[RAM_EREC] = erec_err[0].valid ? erec_err[0] : erec_err[1];
  assign ram_err[RAM_DREC] = drec_err[0].valid ? drec_err[0] : drec_err[1];
  assign ram_err[RAM_BE] = be_err[0].valid ? be_err[0] : (be_err[1].valid ? be_err[1] : be_err[2]);

  // Assertions
  a_alloc_has_desc :
  assert property (@(posedge clk) disable iff (!rst_n) be_admit |-> free_head_valid || bd_nonempty)
  else $error("mzp_qm_pipe: admitted without a free descriptor");
  a_conservation :
  assert property (@(posedge clk) disable iff (!rst_n)
      (32'(free_q) + 32'(queued_q) + 32'(leaked_q)) == NUM_DESC)
  else
    $error("mzp_qm_pipe: descriptors free %0d queued %0d leaked %0d", free_q, queued_q, leaked_q);
  a_drop_slot :
  assert property (@(posedge clk) disable iff (!rst_n) drop_valid |-> slot_d_valid &&
      (slot_d_src == SRC_DROP) && (slot_d_q == drop_q))
  else $error("mzp_qm_pipe: push-out drop lost its slot");
  a_queue_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (slot_d_valid |-> 32'(slot_d_q) < NUM_Q) and (slot_e_valid |-> 32'(slot_e_q) < NUM_Q));
  a_occupancy_bound :
  assert property (@(posedge clk) disable iff (!rst_n) be_is_enq |-> 32'(be_occ_pkts) <= NUM_DESC);

endmodule
