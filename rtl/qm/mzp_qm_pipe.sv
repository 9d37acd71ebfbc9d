// Queue manager enqueue and dequeue pipeline

module mzp_qm_pipe
  import mzp_pkg::*;
  import mzp_qm_pkg::*;
#(
    parameter mzp_cfg_t CFG = MZP_CFG_DEFAULT,
    parameter int unsigned RAM_ID_BASE = RAMID_QM_BASE,
    localparam int unsigned NUM_Q = CFG.num_fab_ports * 8 + CFG.num_flows + CFG.num_if * 4 +
        CFG.num_proc_queues,
    localparam int unsigned QAW = $clog2(NUM_Q),
    localparam int unsigned DAW = $clog2(CFG.num_desc),
    localparam int unsigned IFAW = $clog2(CFG.num_if),
    localparam int unsigned CNT_W = QM_CNT_W,
    localparam int unsigned NUM_RAMS = 6,
    localparam int unsigned VOQ_W = $clog2(CFG.num_fab_ports * 8)
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  mzp_ram_ctl_t                ram_ctl,
    output mzp_ram_err_t [NUM_RAMS-1:0] ram_err,
    output logic                        init_done,

    // Dequeue slot
    input logic               slot_d_valid,
    input logic     [    1:0] slot_d_src,
    input mzp_qid_t           slot_d_qid,
    input logic     [QAW-1:0] slot_d_q,

    // Enqueue slot, shared with table accesses
    input logic                  slot_e_valid,
    input logic      [      1:0] slot_e_op,
    input mzp_qid_t              slot_e_qid,
    input logic      [  QAW-1:0] slot_e_q,
    input mzp_desc_t             slot_e_desc,
    input logic                  slot_e_chunk_ok,
    input logic                  slot_e_tbl_bad,
    input logic      [      2:0] slot_e_cfg_class,
    input logic      [CNT_W-1:0] slot_e_cfg_limit,

    // Admission registers
    input logic [      7:0][CNT_W-1:0] class_limit,
    input logic [CNT_W-1:0]            be_limit,
    input logic [CNT_W-1:0]            desc_reserve,

    // Push-out drop for the next dequeue slot
    output logic               drop_valid,
    output mzp_qid_t           drop_qid,
    output logic     [QAW-1:0] drop_q,

    // Arrivals to reserved flows in flight, which may still send a join event: any at A, R and B,
    // and the joins at C, D and E
    output logic     [5:0] join_pend,
    output mzp_qid_t [5:0] join_pend_qid,

    // Dequeue response
    output logic         rsp_valid,
    output logic         rsp_line,
    output mzp_deq_rsp_t rsp,

    // Events, dequeue side first
    output logic        evt0_push,
    output logic        evt0_fab,
    output mzp_qevent_t evt0,
    output logic        evt1_push,
    output logic        evt1_fab,
    output mzp_qevent_t evt1,

    // Releases, dequeue side first
    output logic         rel0_push,
    output mzp_release_t rel0,
    output logic         rel1_push,
    output mzp_release_t rel1,

    // Table response
    output logic         tbl_rsp_valid,
    output mzp_tbl_rsp_t tbl_rsp,

    // Statistics and state
    output logic                          st_enq,
    output logic                          st_deq,
    output logic                          st_deq_empty,
    output logic                          st_drop_qlimit,
    output logic                          st_drop_class,
    output logic                          st_drop_desc,
    output logic                          st_drop_chunk,
    output logic                          st_drop_broken,
    output logic [CLASS_W-1:0]            st_drop_aclass,
    output logic [  LEN_W-1:0]            st_drop_len,
    output logic                          st_pushout,
    output logic [  LEN_W-1:0]            st_pushout_len,
    output logic                          st_desc_err,
    output logic                          st_link_err,
    output logic [  CNT_W-1:0]            st_leak_desc,
    output logic [  CNT_W-1:0]            st_leak_chunk,
    output logic [        7:0][CNT_W-1:0] class_occ,
    output logic [  CNT_W-1:0]            free_count,
    output logic [  CNT_W-1:0]            queued_count,
    output logic [  CNT_W-1:0]            leaked_count,

    // Byte backlog of a VOQ after a change
    output logic [QM_BACKLOG_LANES-1:0]                   backlog_valid,
    output logic [QM_BACKLOG_LANES-1:0][       VOQ_W-1:0] backlog_voq,
    output logic [QM_BACKLOG_LANES-1:0][QM_BACKLOG_W-1:0] backlog_bytes
);

  localparam int unsigned FLOW_BASE = CFG.num_fab_ports * 8;
  localparam int unsigned BE_BASE = FLOW_BASE + CFG.num_flows;
  localparam int unsigned NUM_DESC = CFG.num_desc;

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

  // Stage registers, with R covering the registered queue-state read
  dop_t a_d, r_d, b_d;
  eop_t a_e, r_e, b_e;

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

  // ---------------------------------------------------------------------------
  // Newest queue state at B

  // Writes at C from the enqueue and at D from the dequeue
  logic ce_wr;
  logic [QAW-1:0] ce_q;
  mzp_qm_erec_t ce_erec;
  logic ce_be_wr;
  logic [IFAW-1:0] ce_ifc;
  mzp_qm_be_t ce_be_in;
  logic cd_fwd;
  logic [QAW-1:0] cd_q;
  mzp_qm_drec_t cd_drec_fwd;
  logic cd_be_fwd;
  logic [IFAW-1:0] cd_ifc;
  mzp_qm_be_t cd_be_base;
  logic d_wr;
  logic [QAW-1:0] d_q;
  mzp_qm_drec_t d_drec;
  logic d_be_wr;
  logic [IFAW-1:0] d_ifc;
  mzp_qm_be_t d_be;

  // The same writes a cycle later, which the registered reads miss
  logic e2_wr;
  logic [QAW-1:0] e2_q;
  mzp_qm_erec_t e2_erec;
  logic e2_be_wr;
  logic [IFAW-1:0] e2_ifc;
  mzp_qm_be_t e2_be_in;
  logic d2_wr;
  logic [QAW-1:0] d2_q;
  mzp_qm_drec_t d2_drec;
  logic d2_be_wr;
  logic [IFAW-1:0] d2_ifc;
  mzp_qm_be_t d2_be;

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
      e2_wr <= ce_wr;
      e2_q <= ce_q;
      e2_erec <= ce_erec;
      e2_be_wr <= ce_be_wr;
      e2_ifc <= ce_ifc;
      e2_be_in <= ce_be_in;
      d2_wr <= d_wr;
      d2_q <= d_q;
      d2_drec <= d_drec;
      d2_be_wr <= d_be_wr;
      d2_ifc <= d_ifc;
      d2_be <= d_be;
    end
  end

  // RAM read data
  mzp_qm_erec_t erec_e_rdata, erec_d_rdata;
  mzp_qm_drec_t drec_e_rdata, drec_d_rdata;
  mzp_qm_be_t be_in_rdata, be_out_d_rdata, be_out_e_rdata;
  logic erec_e_uncorr, erec_d_uncorr, drec_e_uncorr, drec_d_uncorr;
  logic be_in_uncorr, be_out_e_uncorr, be_out_d_uncorr;

  // Pick the newest state for each slot, the latest write last. An unreadable word marks its
  // queue broken unless a newer write replaces it.
  mzp_qm_erec_t              bd_er;
  mzp_qm_drec_t              bd_dr;
  logic                      bd_cd_hit;
  logic                      bd_far_next_valid;
  logic         [DESC_W-1:0] bd_far_next_idx;
  mzp_qm_be_t                bd_be;
  logic                      bd_be_bad;
  mzp_qm_erec_t              be_er;
  mzp_qm_drec_t              be_dr;
  mzp_qm_be_t                be_in;
  logic                      be_in_bad;
  mzp_qm_be_t                be_out;
  logic                      be_out_bad;

  always_comb begin
    bd_er = erec_d_rdata;
    bd_er.broken = erec_d_rdata.broken || erec_d_uncorr;
    if (e2_wr && (e2_q == b_d.q)) bd_er = e2_erec;
    if (ce_wr && (ce_q == b_d.q)) bd_er = ce_erec;

    bd_dr = drec_d_rdata;
    bd_dr.broken = drec_d_rdata.broken || drec_d_uncorr;
    if (d2_wr && (d2_q == b_d.q)) bd_dr = d2_drec;
    if (d_wr && (d_q == b_d.q)) bd_dr = d_drec;
    bd_far_next_valid = bd_dr.next_valid;
    bd_far_next_idx = bd_dr.next.idx;
    bd_cd_hit = cd_fwd && (cd_q == b_d.q);
    if (bd_cd_hit) bd_dr = cd_drec_fwd;

    bd_be = be_out_d_rdata;
    bd_be_bad = be_out_d_uncorr;
    if (d2_be_wr && (d2_ifc == b_d.ifc)) {bd_be, bd_be_bad} = {d2_be, 1'b0};
    if (d_be_wr && (d_ifc == b_d.ifc)) {bd_be, bd_be_bad} = {d_be, 1'b0};
    if (cd_be_fwd && (cd_ifc == b_d.ifc)) {bd_be, bd_be_bad} = {cd_be_base, 1'b0};
  end

  always_comb begin
    be_er = erec_e_rdata;
    be_er.broken = erec_e_rdata.broken || erec_e_uncorr;
    if (e2_wr && (e2_q == b_e.q)) be_er = e2_erec;
    if (ce_wr && (ce_q == b_e.q)) be_er = ce_erec;

    be_dr = drec_e_rdata;
    be_dr.broken = drec_e_rdata.broken || drec_e_uncorr;
    if (d2_wr && (d2_q == b_e.q)) be_dr = d2_drec;
    if (d_wr && (d_q == b_e.q)) be_dr = d_drec;
    if (cd_fwd && (cd_q == b_e.q)) be_dr = cd_drec_fwd;

    be_in = be_in_rdata;
    be_in_bad = be_in_uncorr;
    if (e2_be_wr && (e2_ifc == b_e.ifc)) {be_in, be_in_bad} = {e2_be_in, 1'b0};
    if (ce_be_wr && (ce_ifc == b_e.ifc)) {be_in, be_in_bad} = {ce_be_in, 1'b0};

    be_out = be_out_e_rdata;
    be_out_bad = be_out_e_uncorr;
    if (d2_be_wr && (d2_ifc == b_e.ifc)) {be_out, be_out_bad} = {d2_be, 1'b0};
    if (d_be_wr && (d_ifc == b_e.ifc)) {be_out, be_out_bad} = {d_be, 1'b0};
    if (cd_be_fwd && (cd_ifc == b_e.ifc)) {be_out, be_out_bad} = {cd_be_base, 1'b0};
  end

  // Broken interfaces, whose best-effort counts were unreadable
  logic [CFG.num_if-1:0] if_broken;
  logic bd_if_bad;
  logic be_if_bad;
  logic bd_broken;
  logic be_broken;

  assign bd_if_bad = b_d.valid && b_d.be && bd_be_bad;
  assign be_if_bad = b_e.valid && b_e.be && (be_in_bad || be_out_bad);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      if_broken <= '0;
    end else begin
      if (bd_if_bad) if_broken[b_d.ifc] <= 1'b1;
      if (be_if_bad) if_broken[b_e.ifc] <= 1'b1;
    end
  end

  // Mark a slot's queue broken. The dequeue comes first in a slot, so what it finds also
  // holds for the enqueue of the same slot.
  assign bd_broken = b_d.valid && (bd_er.broken || bd_dr.broken ||
      (b_d.be && (if_broken[b_d.ifc] || bd_be_bad)));
  assign be_broken = b_e.valid && (be_er.broken || be_dr.broken ||
      (b_e.be && (if_broken[b_e.ifc] || be_in_bad || be_out_bad)) ||
      (bd_broken && (b_d.q == b_e.q)) ||
      (b_e.be && bd_if_bad && (b_d.ifc == b_e.ifc)));

  // ---------------------------------------------------------------------------
  // Dequeue and enqueue

  logic bd_nonempty;
  logic bd_link_rd;
  logic [DESC_W-1:0] bd_link_addr;
  mzp_qm_pkt_t bd_head;
  mzp_len_t bd_next_len;
  mzp_nchunk_t bd_next_nch;
  logic be_flushed;
  mzp_qm_be_t bd_be_new;
  mzp_desc_t desc_rdata;
  logic desc_uncorr;
  mzp_qm_pkt_t link_rdata;
  logic link_uncorr;
  logic dd_rel_drop;
  mzp_release_t dd_rel;
  logic d_evt_valid;
  logic d_evt_fab;
  mzp_qevent_t d_evt;
  logic [CLASS_W-1:0] flush_class;
  logic [CNT_W-1:0] flush_pkts;
  logic [CNT_W-1:0] flush_chunks;
  logic be_admit;
  logic [CNT_W-1:0] be_occ_pkts;
  logic ce_desc_wr;
  logic [DAW-1:0] ce_desc_addr;
  mzp_desc_t ce_desc;
  logic ce_link_wr;
  logic [DAW-1:0] ce_link_addr;
  mzp_qm_pkt_t ce_link;
  logic e_evt_valid;
  logic e_evt_fab;
  mzp_qevent_t e_evt;
  logic free_push;
  logic free_pop;
  logic free_head_valid;
  logic [DAW-1:0] free_head;
  logic [DAW:0] free_module_count;
  logic free_leak;
  logic [CNT_W-1:0] free_now;
  logic [7:0][CNT_W-1:0] class_now;

  // VOQ changes at C
  logic ce_voq;
  logic [QM_BYTE_W-1:0] ce_occ_bytes;
  logic cd_voq;
  logic [QM_BYTE_W-1:0] cd_in_total;
  logic [QM_BYTE_W-1:0] cd_out_total;
  logic cd_flushed;

  mzp_qm_deq #(
      .dop_t(dop_t),
      .QAW  (QAW),
      .IFAW (IFAW)
  ) u_deq (
      .clk              (clk),
      .rst_n            (rst_n),
      .b_d              (b_d),
      .bd_broken        (bd_broken),
      .bd_er            (bd_er),
      .bd_dr            (bd_dr),
      .bd_cd_hit        (bd_cd_hit),
      .bd_far_next_valid(bd_far_next_valid),
      .bd_far_next_idx  (bd_far_next_idx),
      .bd_be            (bd_be),
      .bd_nonempty      (bd_nonempty),
      .bd_link_rd       (bd_link_rd),
      .bd_link_addr     (bd_link_addr),
      .bd_head          (bd_head),
      .bd_next_len      (bd_next_len),
      .bd_next_nch      (bd_next_nch),
      .bd_be_new        (bd_be_new),
      .ce_wr            (ce_wr),
      .ce_q             (ce_q),
      .ce_erec          (ce_erec),
      .be_enq           (be_admit),
      .be_q             (b_e.q),
      .be_nch           (b_e.desc.nchunks),
      .be_len           (b_e.desc.len),
      .be_flushed       (be_flushed),
      .cd_fwd           (cd_fwd),
      .cd_q             (cd_q),
      .cd_drec_fwd      (cd_drec_fwd),
      .cd_be_fwd        (cd_be_fwd),
      .cd_ifc           (cd_ifc),
      .cd_be_base       (cd_be_base),
      .cd_voq           (cd_voq),
      .cd_in_total      (cd_in_total),
      .cd_out_total     (cd_out_total),
      .cd_flushed       (cd_flushed),
      .free_leak        (free_leak),
      .desc_rdata       (desc_rdata),
      .desc_uncorr      (desc_uncorr),
      .link_rdata       (link_rdata),
      .link_uncorr      (link_uncorr),
      .d_wr             (d_wr),
      .d_q              (d_q),
      .d_drec           (d_drec),
      .d_be_wr          (d_be_wr),
      .d_ifc            (d_ifc),
      .d_be             (d_be),
      .rsp_valid        (rsp_valid),
      .rsp_line         (rsp_line),
      .rsp              (rsp),
      .d_evt_valid      (d_evt_valid),
      .d_evt_fab        (d_evt_fab),
      .d_evt            (d_evt),
      .dd_rel_drop      (dd_rel_drop),
      .dd_rel           (dd_rel),
      .st_deq           (st_deq),
      .st_deq_empty     (st_deq_empty),
      .st_pushout       (st_pushout),
      .st_pushout_len   (st_pushout_len),
      .st_desc_err      (st_desc_err),
      .st_link_err      (st_link_err),
      .st_leak_pkts     (st_leak_desc),
      .st_leak_chunks   (st_leak_chunk),
      .flush_class      (flush_class),
      .flush_pkts       (flush_pkts),
      .flush_chunks     (flush_chunks)
  );

  mzp_qm_enq #(
      .eop_t   (eop_t),
      .NUM_IF  (CFG.num_if),
      .NUM_DESC(NUM_DESC),
      .BE_BASE (BE_BASE),
      .QAW     (QAW),
      .IFAW    (IFAW)
  ) u_enq (
      .clk            (clk),
      .rst_n          (rst_n),
      .b_e            (b_e),
      .be_broken      (be_broken),
      .be_er          (be_er),
      .be_dr          (be_dr),
      .be_in          (be_in),
      .be_out         (be_out),
      .bd_valid       (b_d.valid),
      .bd_q           (b_d.q),
      .bd_be          (b_d.be),
      .bd_ifc         (b_d.ifc),
      .bd_nonempty    (bd_nonempty),
      .bd_head        (bd_head),
      .bd_next_len    (bd_next_len),
      .bd_next_nch    (bd_next_nch),
      .bd_aclass      (bd_er.aclass),
      .bd_be_new      (bd_be_new),
      .class_now      (class_now),
      .class_limit    (class_limit),
      .be_limit       (be_limit),
      .desc_reserve   (desc_reserve),
      .free_now       (free_now),
      .free_head_valid(free_head_valid),
      .free_head      (free_head),
      .be_admit       (be_admit),
      .free_pop       (free_pop),
      .st_enq         (st_enq),
      .st_drop_qlimit (st_drop_qlimit),
      .st_drop_class  (st_drop_class),
      .st_drop_desc   (st_drop_desc),
      .st_drop_chunk  (st_drop_chunk),
      .st_drop_broken (st_drop_broken),
      .st_drop_aclass (st_drop_aclass),
      .st_drop_len    (st_drop_len),
      .occ_pkts       (be_occ_pkts),
      .be_flushed     (be_flushed),
      .ce_wr          (ce_wr),
      .ce_q           (ce_q),
      .ce_erec        (ce_erec),
      .ce_be_wr       (ce_be_wr),
      .ce_ifc         (ce_ifc),
      .ce_be_in       (ce_be_in),
      .ce_desc_wr     (ce_desc_wr),
      .ce_desc_addr   (ce_desc_addr),
      .ce_desc        (ce_desc),
      .ce_link_wr     (ce_link_wr),
      .ce_link_addr   (ce_link_addr),
      .ce_link        (ce_link),
      .drop_valid     (drop_valid),
      .drop_qid       (drop_qid),
      .drop_q         (drop_q),
      .e_evt_valid    (e_evt_valid),
      .e_evt_fab      (e_evt_fab),
      .e_evt          (e_evt),
      .join_pend      (join_pend[5:3]),
      .join_pend_qid  (join_pend_qid[5:3]),
      .ce_voq         (ce_voq),
      .ce_occ_bytes   (ce_occ_bytes),
      .dd_rel_drop    (dd_rel_drop),
      .dd_rel         (dd_rel),
      .rel0_push      (rel0_push),
      .rel0           (rel0),
      .rel1_push      (rel1_push),
      .rel1           (rel1),
      .tbl_rsp_valid  (tbl_rsp_valid),
      .tbl_rsp        (tbl_rsp)
  );

  // Report VOQ byte backlogs
  mzp_qm_backlog #(
      .QAW  (QAW),
      .VOQ_W(VOQ_W)
  ) u_backlog (
      .clk          (clk),
      .rst_n        (rst_n),
      .ce_voq       (ce_voq),
      .ce_q         (ce_q),
      .ce_occ_bytes (ce_occ_bytes),
      .cd_voq       (cd_voq),
      .cd_q         (cd_q),
      .cd_in_bytes  (cd_in_total),
      .cd_out_bytes (cd_out_total),
      .cd_flush     (cd_flushed),
      .backlog_valid(backlog_valid),
      .backlog_voq  (backlog_voq),
      .backlog_bytes(backlog_bytes)
  );

  // Report arrivals to reserved flows before their outcome is known
  assign join_pend[0] = a_e.valid && (a_e.op == OP_ENQ) && (a_e.qid.kind == QK_FLOW);
  assign join_pend[1] = r_e.valid && (r_e.op == OP_ENQ) && (r_e.qid.kind == QK_FLOW);
  assign join_pend[2] = b_e.valid && (b_e.op == OP_ENQ) && (b_e.qid.kind == QK_FLOW);
  assign join_pend_qid[0] = a_e.qid;
  assign join_pend_qid[1] = r_e.qid;
  assign join_pend_qid[2] = b_e.qid;

  // Hand the descriptor over between the free list and the same slot
  assign free_push = bd_nonempty && !(be_admit && !free_head_valid);

  // Push both events, the dequeue's first
  always_comb begin
    evt0_push = d_evt_valid;
    evt0_fab = d_evt_fab;
    evt0 = d_evt;
    evt1_push = e_evt_valid;
    evt1_fab = e_evt_fab;
    evt1 = e_evt;
    if (!d_evt_valid) begin
      evt0_push = e_evt_valid;
      evt0_fab = e_evt_fab;
      evt0 = e_evt;
      evt1_push = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Occupancy and memories

  assign free_now = CNT_W'(free_module_count);

  mzp_qm_stats #(
      .NUM_DESC(NUM_DESC)
  ) u_stats (
      .clk         (clk),
      .rst_n       (rst_n),
      .enq         (be_admit),
      .enq_class   (be_er.aclass),
      .enq_chunks  (CNT_W'(b_e.desc.nchunks)),
      .deq         (bd_nonempty),
      .deq_class   (bd_er.aclass),
      .deq_chunks  (CNT_W'(bd_head.nch)),
      .flush       (st_link_err),
      .flush_class (flush_class),
      .flush_chunks(flush_chunks),
      .flush_pkts  (flush_pkts),
      .leak        (free_leak),
      .free_now    (free_now),
      .class_now   (class_now),
      .class_occ   (class_occ),
      .free_count  (free_count),
      .queued_count(queued_count),
      .leaked_count(leaked_count)
  );

  mzp_qm_mem #(
      .NUM_Q      (NUM_Q),
      .NUM_IF     (CFG.num_if),
      .NUM_DESC   (NUM_DESC),
      .RAM_ID_BASE(RAM_ID_BASE)
  ) u_mem (
      .clk            (clk),
      .rst_n          (rst_n),
      .ram_ctl        (ram_ctl),
      .ram_err        (ram_err),
      .init_done      (init_done),
      .ae_rd          (a_e.valid),
      .ae_q           (a_e.q),
      .ae_be_rd       (a_e.valid && a_e.be),
      .ae_ifc         (a_e.ifc),
      .ad_rd          (a_d.valid),
      .ad_q           (a_d.q),
      .ad_be_rd       (a_d.valid && a_d.be),
      .ad_ifc         (a_d.ifc),
      .erec_wr        (ce_wr),
      .erec_wr_q      (ce_q),
      .erec_wdata     (ce_erec),
      .drec_wr        (d_wr),
      .drec_wr_q      (d_q),
      .drec_wdata     (d_drec),
      .be_in_wr       (ce_be_wr),
      .be_in_wr_ifc   (ce_ifc),
      .be_in_wdata    (ce_be_in),
      .be_out_wr      (d_be_wr),
      .be_out_wr_ifc  (d_ifc),
      .be_out_wdata   (d_be),
      .erec_e_rdata   (erec_e_rdata),
      .erec_d_rdata   (erec_d_rdata),
      .drec_e_rdata   (drec_e_rdata),
      .drec_d_rdata   (drec_d_rdata),
      .be_in_rdata    (be_in_rdata),
      .be_out_e_rdata (be_out_e_rdata),
      .be_out_d_rdata (be_out_d_rdata),
      .erec_e_uncorr  (erec_e_uncorr),
      .erec_d_uncorr  (erec_d_uncorr),
      .drec_e_uncorr  (drec_e_uncorr),
      .drec_d_uncorr  (drec_d_uncorr),
      .be_in_uncorr   (be_in_uncorr),
      .be_out_e_uncorr(be_out_e_uncorr),
      .be_out_d_uncorr(be_out_d_uncorr),
      .desc_rd        (bd_nonempty),
      .desc_rd_addr   (DAW'(bd_head.idx)),
      .desc_wr        (ce_desc_wr),
      .desc_wr_addr   (ce_desc_addr),
      .desc_wdata     (ce_desc),
      .desc_rdata     (desc_rdata),
      .desc_uncorr    (desc_uncorr),
      .link_rd        (bd_link_rd),
      .link_rd_addr   (DAW'(bd_link_addr)),
      .link_wr        (ce_link_wr),
      .link_wr_addr   (ce_link_addr),
      .link_wdata     (ce_link),
      .link_rdata     (link_rdata),
      .link_uncorr    (link_uncorr),
      .free_push      (free_push),
      .free_push_desc (DAW'(bd_head.idx)),
      .free_pop       (free_pop),
      .free_head_valid(free_head_valid),
      .free_head      (free_head),
      .free_count     (free_module_count),
      .free_leak      (free_leak)
  );

  // Assertions
  a_drop_slot :
  assert property (@(posedge clk) disable iff (!rst_n) drop_valid |-> slot_d_valid &&
      (slot_d_src == SRC_DROP) && (slot_d_q == drop_q))
  else $error("mzp_qm_pipe: push-out drop lost its slot");
  a_queue_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (slot_d_valid |-> 32'(slot_d_q) < NUM_Q) and (slot_e_valid |-> 32'(slot_e_q) < NUM_Q));
  a_occupancy_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      b_e.valid && (b_e.op == OP_ENQ) && !be_broken |-> 32'(be_occ_pkts) <= NUM_DESC);

endmodule
