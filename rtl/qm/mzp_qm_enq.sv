// Queue manager enqueue stages

module mzp_qm_enq
  import mzp_pkg::*;
  import mzp_qm_pkg::*;
#(
    parameter type eop_t = logic,
    parameter int unsigned NUM_IF = 16,
    parameter int unsigned NUM_DESC = 4096,
    parameter int unsigned BE_BASE = 0,
    parameter int unsigned QAW = 8,
    parameter int unsigned IFAW = 4,
    localparam int unsigned DAW = $clog2(NUM_DESC)
) (
    input logic clk,
    input logic rst_n,

    // Enqueue slot at B with the newest state of its queue and interface
    input eop_t         b_e,
    input logic         be_broken,
    input mzp_qm_erec_t be_er,
    // Only the counts and the head of the dequeue side are read
    /* verilator lint_off UNUSEDSIGNAL */
    input mzp_qm_drec_t be_dr,
    /* verilator lint_on UNUSEDSIGNAL */
    input mzp_qm_be_t   be_in,
    input mzp_qm_be_t   be_out,

    // Dequeue of the same slot at B
    input logic                      bd_valid,
    input logic        [    QAW-1:0] bd_q,
    input logic                      bd_be,
    input logic        [   IFAW-1:0] bd_ifc,
    input logic                      bd_nonempty,
    input mzp_qm_pkt_t               bd_head,
    input mzp_len_t                  bd_next_len,
    input mzp_nchunk_t               bd_next_nch,
    input logic        [CLASS_W-1:0] bd_aclass,
    input mzp_qm_be_t                bd_be_new,

    // Admission limits and free descriptors
    input logic [         7:0][QM_CNT_W-1:0] class_now,
    input logic [         7:0][QM_CNT_W-1:0] class_limit,
    input logic [QM_CNT_W-1:0]               be_limit,
    input logic [QM_CNT_W-1:0]               desc_reserve,
    input logic [QM_CNT_W-1:0]               free_now,
    input logic                              free_head_valid,
    input logic [     DAW-1:0]               free_head,

    // Outcome at B
    output logic                be_admit,
    output logic                free_pop,
    output logic                st_enq,
    output logic                st_drop_qlimit,
    output logic                st_drop_class,
    output logic                st_drop_desc,
    output logic                st_drop_chunk,
    output logic                st_drop_broken,
    output logic [ CLASS_W-1:0] st_drop_aclass,
    output logic [   LEN_W-1:0] st_drop_len,
    output logic [QM_CNT_W-1:0] occ_pkts,

    // Admitted arrival of this slot into a queue that the previous slot's bad link word flushes
    input logic be_flushed,

    // Writes at C
    output logic                    ce_wr,
    output logic         [ QAW-1:0] ce_q,
    output mzp_qm_erec_t            ce_erec,
    output logic                    ce_be_wr,
    output logic         [IFAW-1:0] ce_ifc,
    output mzp_qm_be_t              ce_be_in,
    output logic                    ce_desc_wr,
    output logic         [ DAW-1:0] ce_desc_addr,
    output mzp_desc_t               ce_desc,
    output logic                    ce_link_wr,
    output logic         [ DAW-1:0] ce_link_addr,
    output mzp_qm_pkt_t             ce_link,

    // Push-out drop for the dequeue slot
    output logic               drop_valid,
    output mzp_qid_t           drop_qid,
    output logic     [QAW-1:0] drop_q,

    // Event of an arrival into an empty queue or joining a short reserved flow, at E
    output logic        e_evt_valid,
    output logic        e_evt_fab,
    output mzp_qevent_t e_evt,

    // Joins from C to E, not yet in the event FIFO
    output logic     [2:0] join_pend,
    output mzp_qid_t [2:0] join_pend_qid,

    // Arrival into a VOQ at C, with the occupancy after it
    output logic                 ce_voq,
    output logic [QM_BYTE_W-1:0] ce_occ_bytes,

    // Releases of a dropped packet, given at D, and of a discarded arrival, the drop first
    input  logic         dd_rel_drop,
    input  mzp_release_t dd_rel,
    output logic         rel0_push,
    output mzp_release_t rel0,
    output logic         rel1_push,
    output mzp_release_t rel1,

    // Table response
    output logic         tbl_rsp_valid,
    output mzp_tbl_rsp_t tbl_rsp
);

  // Enqueue at C, registered from B
  // Only some fields of the slot are read at this stage
  /* verilator lint_off UNUSEDSIGNAL */
  eop_t c_e;
  /* verilator lint_on UNUSEDSIGNAL */
  logic c_e_admit;
  logic c_e_broken;
  logic c_e_discard;
  logic c_e_first;
  logic c_e_join;
  logic c_e_flushed;
  mzp_len_t c_e_head_len;
  mzp_nchunk_t c_e_head_nch;
  logic c_e_link;
  logic c_e_wr;
  mzp_qm_erec_t c_e_erec;
  logic [DESC_W-1:0] c_e_idx;
  logic [DESC_W-1:0] c_e_tail_prev;
  mzp_qm_be_t c_e_lens;
  mzp_qm_be_t c_e_be_in;
  logic [QM_CNT_W-1:0] c_e_occ_pkts;
  logic [QM_CNT_W-1:0] c_e_occ_chunks;
  logic [QM_BYTE_W-1:0] c_e_occ_bytes;

  // Drop queue of each interface
  logic [1:0] drop_idx[NUM_IF];

  // ---------------------------------------------------------------------------
  // Enqueue at B

  logic be_deq_hit;
  logic [QM_CNT_W-1:0] be_keep_pkts;
  logic [QM_CNT_W-1:0] be_keep_chunks;
  logic [QM_BYTE_W-1:0] be_keep_bytes;
  logic [QM_CNT_W-1:0] be_occ_chunks;
  logic [QM_BYTE_W-1:0] be_occ_bytes;
  logic be_first;
  logic be_second;
  logic be_third;
  logic be_join;
  mzp_len_t be_head_len;
  mzp_nchunk_t be_head_nch;
  logic be_limit_keep;
  logic be_limit_deq;
  logic be_limit_ok;
  logic [QM_CNT_W-1:0] be_class_base;
  logic [1:0] be_class_oks;
  logic be_class_ok;
  logic [QM_CNT_W:0] be_free_now;
  logic be_desc_ok;
  logic be_is_enq;
  logic be_tbl_wr;
  logic be_wr;
  mzp_qm_erec_t be_er_new;
  logic [DESC_W-1:0] be_idx;
  mzp_qm_pkt_t be_pkt;
  mzp_qm_be_t be_lens;
  mzp_qm_be_t be_in_new;

  // Measure the occupancy after the same slot's dequeue. The dequeue's outcome comes late, so
  // each check is made for both outcomes and the outcome only selects.
  always_comb begin
    be_deq_hit = bd_nonempty && bd_valid && (bd_q == b_e.q);
    be_keep_pkts = be_er.pkts - be_dr.pkts;
    be_keep_chunks = be_er.chunks - be_dr.chunks;
    be_keep_bytes = be_er.bytes - be_dr.bytes;
    occ_pkts = be_keep_pkts;
    be_occ_chunks = be_keep_chunks;
    be_occ_bytes = be_keep_bytes;
    if (be_deq_hit) begin
      occ_pkts = be_keep_pkts - 1'b1;
      be_occ_chunks = be_keep_chunks - QM_CNT_W'(bd_head.nch);
      be_occ_bytes = be_keep_bytes - QM_BYTE_W'(bd_head.len);
    end

    // Place the arrival as the head, as the packet behind it, as the third packet, or behind the
    // last but one
    be_first = be_deq_hit ? (be_keep_pkts == QM_CNT_W'(1)) : (be_keep_pkts == '0);
    be_second = be_deq_hit ? (be_keep_pkts == QM_CNT_W'(2)) : (be_keep_pkts == QM_CNT_W'(1));
    be_third = be_deq_hit ? (be_keep_pkts == QM_CNT_W'(3)) : (be_keep_pkts == QM_CNT_W'(2));

    // Join a short reserved flow behind the head that the same slot's dequeue leaves
    be_join = (b_e.qid.kind == QK_FLOW) && (be_second || be_third);
    be_head_len = be_dr.head_valid ? be_dr.head.len : be_er.first.len;
    be_head_nch = be_dr.head_valid ? be_dr.head.nch : be_er.first.nch;
    if (be_deq_hit) begin
      be_head_len = bd_next_len;
      be_head_nch = bd_next_nch;
    end

    // Check the packet limit
    be_limit_keep = (be_er.limit == '0) || (be_keep_pkts < be_er.limit);
    be_limit_deq = (be_er.limit == '0) || ((be_keep_pkts - 1'b1) < be_er.limit);
    be_limit_ok = be_deq_hit ? be_limit_deq : be_limit_keep;

    // Check the admission class, with and without the same slot's dequeue
    be_class_base = class_now[be_er.aclass];
    be_class_oks[0] = be_class_base < class_limit[be_er.aclass];
    be_class_oks[1] = (be_class_base - QM_CNT_W'(bd_head.nch)) < class_limit[be_er.aclass];
    be_class_ok = be_class_oks[bd_nonempty&&(bd_aclass==be_er.aclass)];

    // Check the descriptors, counting the one the same slot's dequeue returns
    be_free_now = {1'b0, free_now};
    be_desc_ok = bd_nonempty ? (be_free_now >= {1'b0, desc_reserve}) :
        (be_free_now > {1'b0, desc_reserve});

    // Admit when every check passes, and write the mark of a broken queue
    be_is_enq = b_e.valid && (b_e.op == OP_ENQ);
    be_admit = be_is_enq && !be_broken && be_limit_ok && be_class_ok && be_desc_ok && b_e.chunk_ok;
    be_tbl_wr = b_e.valid && (b_e.op == OP_TBL_WR) && !b_e.tbl_bad;
    be_wr = be_admit || be_tbl_wr || be_broken;

    // Take a free descriptor, or the one the same slot's dequeue returns
    be_idx = free_head_valid ? DESC_W'(free_head) : bd_head.idx;
    be_pkt = '{nch: b_e.desc.nchunks, len: b_e.desc.len, idx: be_idx};

    // Update the enqueue side
    be_er_new = be_er;
    be_er_new.broken = be_broken;
    if (be_admit) begin
      be_er_new.tail_prev = be_er.tail;
      be_er_new.tail = be_idx;
      be_er_new.pkts = be_er.pkts + 1'b1;
      be_er_new.chunks = be_er.chunks + QM_CNT_W'(b_e.desc.nchunks);
      be_er_new.bytes = be_er.bytes + QM_BYTE_W'(b_e.desc.len);
      if (be_first) be_er_new.first = be_pkt;
      if (be_second) be_er_new.second = be_pkt;
      if (be_third) be_er_new.third = be_pkt;
    end
    if (be_tbl_wr) begin
      be_er_new.limit  = b_e.cfg_limit;
      be_er_new.aclass = b_e.cfg_class;
    end

    // Measure the interface's best-effort lengths before the arrival
    be_lens = be_in;
    for (int k = 0; k < 4; k++) begin
      if (bd_nonempty && bd_be && (bd_ifc == b_e.ifc)) be_lens[k] = be_in[k] - bd_be_new[k];
      else be_lens[k] = be_in[k] - be_out[k];
    end
    be_in_new = be_in;
    be_in_new[b_e.sub] = be_in[b_e.sub] + QM_CNT_W'(b_e.desc.nchunks);
  end

  assign free_pop = be_admit && free_head_valid;

  assign st_enq = be_admit;
  assign st_drop_broken = be_is_enq && be_broken;
  assign st_drop_qlimit = be_is_enq && !be_broken && !be_limit_ok;
  assign st_drop_class = be_is_enq && !be_broken && be_limit_ok && !be_class_ok;
  assign st_drop_desc = be_is_enq && !be_broken && be_limit_ok && be_class_ok && !be_desc_ok;
  assign st_drop_chunk = be_is_enq && !be_broken && be_limit_ok && be_class_ok && be_desc_ok &&
      !b_e.chunk_ok;
  assign st_drop_aclass = be_er.aclass;
  assign st_drop_len = b_e.desc.len;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_e <= '0;
      c_e_admit <= 1'b0;
      c_e_broken <= 1'b0;
      c_e_discard <= 1'b0;
      c_e_first <= 1'b0;
      c_e_join <= 1'b0;
      c_e_flushed <= 1'b0;
      c_e_head_len <= '0;
      c_e_head_nch <= '0;
      c_e_link <= 1'b0;
      c_e_wr <= 1'b0;
      c_e_erec <= '0;
      c_e_idx <= '0;
      c_e_tail_prev <= '0;
      c_e_lens <= '0;
      c_e_be_in <= '0;
      c_e_occ_pkts <= '0;
      c_e_occ_chunks <= '0;
      c_e_occ_bytes <= '0;
    end else begin
      c_e <= b_e;
      c_e_admit <= be_admit;
      c_e_broken <= be_broken;
      c_e_discard <= be_is_enq && !be_admit;
      c_e_first <= be_first;
      c_e_join <= be_join;
      c_e_flushed <= be_flushed;
      c_e_head_len <= be_head_len;
      c_e_head_nch <= be_head_nch;
      c_e_link <= !be_first && !be_second;
      c_e_wr <= be_wr;
      c_e_erec <= be_er_new;
      c_e_idx <= be_idx;
      c_e_tail_prev <= be_er.tail_prev;
      c_e_lens <= be_lens;
      c_e_be_in <= be_in_new;
      c_e_occ_pkts <= occ_pkts;
      c_e_occ_chunks <= be_occ_chunks;
      c_e_occ_bytes <= be_occ_bytes;
    end
  end

  // ---------------------------------------------------------------------------
  // Enqueue at C

  assign ce_wr = c_e.valid && c_e_wr;
  assign ce_q = c_e.q;
  assign ce_erec = c_e_erec;
  assign ce_be_wr = c_e.valid && c_e_admit && c_e.be;
  assign ce_ifc = c_e.ifc;
  assign ce_be_in = c_e_be_in;
  assign ce_desc_wr = c_e.valid && c_e_admit;
  assign ce_desc_addr = DAW'(c_e_idx);
  assign ce_desc = c_e.desc;
  assign ce_link_wr = c_e.valid && c_e_admit && c_e_link;
  assign ce_link_addr = DAW'(c_e_tail_prev);
  assign ce_link = '{nch: c_e.desc.nchunks, len: c_e.desc.len, idx: c_e_idx};
  assign ce_voq = c_e.valid && (c_e_admit || c_e_broken) && (c_e.op == OP_ENQ) &&
      (c_e.qid.kind == QK_VOQ);
  assign ce_occ_bytes = c_e_broken ? '0 : c_e_occ_bytes + QM_BYTE_W'(c_e.desc.len);

  // Choose the queue to push out from
  logic [QM_CNT_W+1:0] ce_total;
  logic [1:0] ce_cur;
  logic ce_shortest;
  logic [1:0] ce_longest;
  logic [1:0] ce_pick;
  logic ce_pushout;

  always_comb begin
    ce_total = (QM_CNT_W + 2)'(c_e_lens[0]) + (QM_CNT_W + 2)'(c_e_lens[1]) +
        (QM_CNT_W + 2)'(c_e_lens[2]) + (QM_CNT_W + 2)'(c_e_lens[3]);
    ce_pushout = c_e.valid && c_e_admit && c_e.be && (ce_total >= (QM_CNT_W + 2)'(be_limit));
    ce_cur = drop_idx[c_e.ifc];

    // Keep the drop queue until it is a shortest one
    ce_shortest = 1'b1;
    for (int k = 0; k < 4; k++) begin
      if (c_e_lens[ce_cur] > c_e_lens[k]) ce_shortest = 1'b0;
    end

    // Find the longest queue, the lowest index on a tie
    ce_longest = 2'd0;
    for (int k = 1; k < 4; k++) begin
      if (c_e_lens[k] > c_e_lens[ce_longest]) ce_longest = 2'(k);
    end
    ce_pick = ce_shortest ? ce_longest : ce_cur;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < NUM_IF; i++) drop_idx[i] <= 2'd0;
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

  // Register the event of an arrival into an empty queue or of a join at D, and hold it to E
  // behind the dequeue's response. A join into a queue that the previous slot's bad link word
  // flushes is not sent, because the flush empties the queue at the end of this slot.
  logic d_evt_valid;
  logic d_evt_fab;
  mzp_qevent_t d_evt;
  logic c_e_join_sent;

  assign c_e_join_sent = c_e_join && !c_e_first && !c_e_flushed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d_evt_valid <= 1'b0;
      d_evt_fab <= 1'b0;
      d_evt <= '0;
      e_evt_valid <= 1'b0;
      e_evt_fab <= 1'b0;
      e_evt <= '0;
    end else begin
      d_evt_valid <= c_e.valid && c_e_admit && (c_e_first || c_e_join_sent);
      d_evt_fab <= (c_e.qid.kind == QK_VOQ);
      d_evt <= '{
          join_len: c_e_join_sent ? c_e.desc.len : '0,
          join_valid: c_e_join_sent,
          head_nchunks: c_e_first ? c_e.desc.nchunks : c_e_head_nch,
          head_len: c_e_first ? c_e.desc.len : c_e_head_len,
          nonempty: 1'b1,
          qid: c_e.qid
      };
      e_evt_valid <= d_evt_valid;
      e_evt_fab <= d_evt_fab;
      e_evt <= d_evt;
    end
  end

  // Report the joins still on their way to the event FIFO
  assign join_pend[0] = c_e.valid && c_e_admit && c_e_join;
  assign join_pend[1] = d_evt_valid && d_evt.join_valid;
  assign join_pend[2] = e_evt_valid && e_evt.join_valid;
  assign join_pend_qid[0] = c_e.qid;
  assign join_pend_qid[1] = d_evt.qid;
  assign join_pend_qid[2] = e_evt.qid;

  // Register the releases of a dropped packet and a discarded arrival
  // Both are registered as they come and packed behind the registers. The drop's release is
  // decided by the descriptor decoder, which leaves no time for the packing mux in its cycle.
  logic ce_rel_discard;
  mzp_release_t ce_rel;
  logic d_rel_discard;
  mzp_release_t d_discard_rel;
  logic e_rel_drop;
  logic e_rel_discard;
  mzp_release_t e_drop_rel;
  mzp_release_t e_discard_rel;

  assign ce_rel_discard = c_e.valid && c_e_discard;
  assign ce_rel = '{direct: 1'b0, nchunks: c_e.desc.nchunks, head: c_e.desc.head};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d_rel_discard <= 1'b0;
      d_discard_rel <= '0;
      e_rel_drop <= 1'b0;
      e_rel_discard <= 1'b0;
      e_drop_rel <= '0;
      e_discard_rel <= '0;
    end else begin
      d_rel_discard <= ce_rel_discard;
      d_discard_rel <= ce_rel;
      e_rel_drop <= dd_rel_drop;
      e_rel_discard <= d_rel_discard;
      e_drop_rel <= dd_rel;
      e_discard_rel <= d_discard_rel;
    end
  end

  // Push the drop's release first
  assign rel0_push = e_rel_drop || e_rel_discard;
  assign rel1_push = e_rel_drop && e_rel_discard;
  assign rel0 = e_rel_drop ? e_drop_rel : e_discard_rel;
  assign rel1 = e_discard_rel;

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

  // Assertions
  a_alloc_has_desc :
  assert property (@(posedge clk) disable iff (!rst_n) be_admit |-> free_head_valid || bd_nonempty)
  else $error("mzp_qm_enq: admitted without a free descriptor");
  a_place_one :
  assert property (@(posedge clk) disable iff (!rst_n) be_admit |-> $onehot0(
      {be_first, be_second, be_third}
  ));
  a_pushout_be :
  assert property (@(posedge clk) disable iff (!rst_n) drop_valid |-> drop_qid.kind == QK_BE);

endmodule
