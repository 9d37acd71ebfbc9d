// Queue manager dequeue stages

module mzp_qm_deq
  import mzp_pkg::*;
  import mzp_qm_pkg::*;
#(
    parameter type dop_t = logic,
    parameter int unsigned QAW = 8,
    parameter int unsigned IFAW = 4
) (
    input logic clk,
    input logic rst_n,

    // Dequeue at B with the newest state of its queue and interface
    input  dop_t                      b_d,
    input  logic                      bd_broken,
    // Of the enqueue side only the counts, the class and the first three packets are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  mzp_qm_erec_t              bd_er,
    /* verilator lint_on UNUSEDSIGNAL */
    input  mzp_qm_drec_t              bd_dr,
    // Whether bd_dr comes from the dequeue at C, and its packet behind the head otherwise
    input  logic                      bd_cd_hit,
    input  logic                      bd_far_next_valid,
    input  logic         [DESC_W-1:0] bd_far_next_idx,
    input  mzp_qm_be_t                bd_be,
    output logic                      bd_nonempty,
    output logic                      bd_link_rd,
    output logic         [DESC_W-1:0] bd_link_addr,
    output mzp_qm_pkt_t               bd_head,
    output mzp_len_t                  bd_next_len,
    output mzp_nchunk_t               bd_next_nch,
    output mzp_qm_be_t                bd_be_new,

    // Enqueue write of this slot at C, of which a flush reads the counts
    input logic                   ce_wr,
    input logic         [QAW-1:0] ce_q,
    /* verilator lint_off UNUSEDSIGNAL */
    input mzp_qm_erec_t           ce_erec,
    /* verilator lint_on UNUSEDSIGNAL */

    // Admitted arrival of the next slot at B
    input  logic                  be_enq,
    input  logic        [QAW-1:0] be_q,
    input  mzp_nchunk_t           be_nch,
    input  mzp_len_t              be_len,
    output logic                  be_flushed,

    // Dequeue at C, forwarded to the views at B
    output logic                    cd_fwd,
    output logic         [ QAW-1:0] cd_q,
    output mzp_qm_drec_t            cd_drec_fwd,
    output logic                    cd_be_fwd,
    output logic         [IFAW-1:0] cd_ifc,
    output mzp_qm_be_t              cd_be_base,

    // Departure from a VOQ at C, with both byte totals after it
    output logic                 cd_voq,
    output logic [QM_BYTE_W-1:0] cd_in_total,
    output logic [QM_BYTE_W-1:0] cd_out_total,
    output logic                 cd_flushed,

    // Descriptor lost to a bad free-list word, counted with the leaks of a flush
    input logic free_leak,

    // Read data of the head's link word at C and descriptor word at D
    input mzp_desc_t   desc_rdata,
    input logic        desc_uncorr,
    input mzp_qm_pkt_t link_rdata,
    input logic        link_uncorr,

    // Write-back at D
    output logic                    d_wr,
    output logic         [ QAW-1:0] d_q,
    output mzp_qm_drec_t            d_drec,
    output logic                    d_be_wr,
    output logic         [IFAW-1:0] d_ifc,
    output mzp_qm_be_t              d_be,

    // Response and empty event at E
    output logic         rsp_valid,
    output logic         rsp_line,
    output mzp_deq_rsp_t rsp,
    output logic         d_evt_valid,
    output logic         d_evt_fab,
    output mzp_qevent_t  d_evt,

    // Release of a dropped packet at D, pushed with the enqueue's release
    output logic         dd_rel_drop,
    output mzp_release_t dd_rel,

    // Statistics of the slot at C, and of its descriptor word at D
    output logic                st_deq,
    output logic                st_deq_empty,
    output logic                st_pushout,
    output logic [   LEN_W-1:0] st_pushout_len,
    output logic                st_desc_err,
    output logic                st_link_err,
    output logic [QM_CNT_W-1:0] st_leak_pkts,
    output logic [QM_CNT_W-1:0] st_leak_chunks,

    // What a flush takes from its admission class
    output logic [ CLASS_W-1:0] flush_class,
    output logic [QM_CNT_W-1:0] flush_pkts,
    output logic [QM_CNT_W-1:0] flush_chunks
);

  // Dequeue at C, registered from B
  dop_t c_d;
  logic c_d_broken;
  logic c_d_nonempty;
  logic c_d_two;
  logic c_d_three;
  logic c_d_four;
  logic c_d_flow;
  logic c_d_link;
  logic c_d_after_flush;
  mzp_qm_drec_t c_d_drec;
  mzp_nchunk_t c_d_head_nch;
  mzp_qm_pkt_t c_d_next;
  mzp_qm_pkt_t c_d_third;
  logic [QM_CNT_W-1:0] c_d_in_pkts;
  logic [QM_CNT_W-1:0] c_d_in_chunks;
  logic [QM_BYTE_W-1:0] c_d_in_bytes;
  logic [CLASS_W-1:0] c_d_aclass;
  mzp_qm_be_t c_d_be;

  // Flush of the previous slot, still to be added to this slot's interface counts
  logic adj_valid;
  logic [IFAW-1:0] adj_ifc;
  logic [1:0] adj_sub;
  logic [QM_CNT_W-1:0] adj_chunks;

  // ---------------------------------------------------------------------------
  // Dequeue at B

  logic [QM_CNT_W-1:0] bd_occ;
  logic bd_two;
  logic bd_three;
  logic bd_four;
  logic bd_flow;
  mzp_qm_pkt_t bd_next;
  mzp_qm_pkt_t bd_third;
  mzp_qm_drec_t bd_drec;

  // The head's link word is read only when the queue holds a third packet, and for a reserved
  // flow, which keeps three packets in its state, the link word of the packet behind the head
  // only when it holds a fourth. The head never comes from the link word read at C, which
  // arrives too late to address the RAMs: a forwarded record carries that word only as the
  // packet behind the head, or two behind it for a flow.
  always_comb begin
    bd_occ = bd_er.pkts - bd_dr.pkts;
    bd_nonempty = b_d.valid && (bd_occ != '0) && !bd_broken;
    bd_two = (bd_occ > QM_CNT_W'(1));
    bd_three = (bd_occ > QM_CNT_W'(2));
    bd_four = (bd_occ > QM_CNT_W'(3));
    bd_flow = (b_d.qid.kind == QK_FLOW);
    bd_head = bd_dr.head_valid ? bd_dr.head : bd_er.first;
    bd_next = bd_dr.next_valid ? bd_dr.next : bd_er.second;
    bd_third = bd_dr.third_valid ? bd_dr.third : bd_er.third;

    // Count the packet out, and keep the mark of a broken queue
    bd_drec = bd_dr;
    bd_drec.broken = bd_broken;
    bd_drec.pkts = bd_dr.pkts + 1'b1;
    bd_drec.chunks = bd_dr.chunks + QM_CNT_W'(bd_head.nch);
    bd_drec.bytes = bd_dr.bytes + QM_BYTE_W'(bd_head.len);
    bd_be_new = bd_be;
    if (b_d.be) bd_be_new[b_d.sub] = bd_be[b_d.sub] + QM_CNT_W'(bd_head.nch);
  end

  // Address a flow's link word from registers alone. A record forwarded from C holds the link
  // word just read as the packet behind the head of other queues, so a flow takes that packet
  // from c_d_third instead, which is the same when the queues match.
  logic [DESC_W-1:0] bd_flow_addr;

  always_comb begin
    bd_flow_addr = bd_far_next_valid ? bd_far_next_idx : bd_er.second.idx;
    if (bd_cd_hit) bd_flow_addr = c_d_three ? c_d_third.idx : bd_er.second.idx;
  end

  assign bd_link_rd   = bd_nonempty && (bd_flow ? bd_four : bd_three);
  assign bd_link_addr = bd_flow ? bd_flow_addr : bd_head.idx;
  assign bd_next_len  = bd_next.len;
  assign bd_next_nch  = bd_next.nch;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_d <= '0;
      c_d_broken <= 1'b0;
      c_d_nonempty <= 1'b0;
      c_d_two <= 1'b0;
      c_d_three <= 1'b0;
      c_d_four <= 1'b0;
      c_d_flow <= 1'b0;
      c_d_link <= 1'b0;
      c_d_drec <= '0;
      c_d_head_nch <= '0;
      c_d_next <= '0;
      c_d_third <= '0;
      c_d_in_pkts <= '0;
      c_d_in_chunks <= '0;
      c_d_in_bytes <= '0;
      c_d_aclass <= '0;
      c_d_be <= '0;
    end else begin
      c_d <= b_d;
      c_d_broken <= bd_broken;
      c_d_nonempty <= bd_nonempty;
      c_d_two <= bd_two && !bd_broken;
      c_d_three <= bd_three && !bd_broken;
      c_d_four <= bd_four && !bd_broken;
      c_d_flow <= bd_flow;
      c_d_link <= bd_link_rd;
      c_d_drec <= bd_drec;
      c_d_head_nch <= bd_head.nch;
      c_d_next <= bd_next;
      c_d_third <= bd_third;
      c_d_in_pkts <= bd_er.pkts;
      c_d_in_chunks <= bd_er.chunks;
      c_d_in_bytes <= bd_er.bytes;
      c_d_aclass <= bd_er.aclass;
      c_d_be <= bd_be_new;
    end
  end

  // ---------------------------------------------------------------------------
  // Dequeue at C

  logic cd_flush;
  logic cd_deq_hit;
  logic cd_enq_hit;
  logic [QM_CNT_W-1:0] cd_in_pkts;
  logic [QM_CNT_W-1:0] cd_in_chunks;
  logic [QM_BYTE_W-1:0] cd_in_bytes;
  logic [QM_CNT_W-1:0] cd_keep_pkts;
  logic [QM_CNT_W-1:0] cd_keep_chunks;
  logic [QM_CNT_W-1:0] cd_rem_pkts;
  logic [QM_CNT_W-1:0] cd_rem_chunks;
  logic [QM_CNT_W-1:0] cd_leak_both;
  logic [QM_CNT_W-1:0] cd_leak_pkts;
  logic [QM_CNT_W-1:0] cd_be_keep;
  logic [QM_CNT_W-1:0] cd_be_add;
  logic cd_next_ok;
  logic cd_ahead_ok;
  mzp_qm_drec_t cd_drec_flushed;
  mzp_qm_drec_t cd_drec_new;
  mzp_qm_be_t cd_be_new;

  // A bad link word flushes the queue at the end of the next slot, so the packets counted out
  // include that slot's enqueue and dequeue of the queue. A queue that the previous slot flushes
  // is not flushed again.
  assign cd_flush = c_d.valid && c_d_link && !c_d_after_flush && link_uncorr;
  assign cd_deq_hit = bd_nonempty && (b_d.q == c_d.q);
  assign cd_enq_hit = be_enq && (be_q == c_d.q);
  assign cd_voq = c_d.valid && (c_d_nonempty || c_d_broken) && (c_d.qid.kind == QK_VOQ);
  assign cd_in_total = cd_in_bytes;
  assign cd_out_total = c_d_drec.bytes;
  assign cd_flushed = cd_flush || c_d_broken;
  assign be_flushed = cd_flush && cd_enq_hit;

  // Count what the flush takes. The next slot's admission is decided late, so the sums are
  // formed for both outcomes and the admission only selects.
  always_comb begin
    cd_in_pkts   = c_d_in_pkts;
    cd_in_chunks = c_d_in_chunks;
    cd_in_bytes  = c_d_in_bytes;
    if (ce_wr && (ce_q == c_d.q)) begin
      cd_in_pkts   = ce_erec.pkts;
      cd_in_chunks = ce_erec.chunks;
      cd_in_bytes  = ce_erec.bytes;
    end
    cd_keep_pkts = cd_in_pkts - c_d_drec.pkts - QM_CNT_W'(cd_deq_hit);
    cd_keep_chunks = cd_in_chunks - c_d_drec.chunks - (cd_deq_hit ? QM_CNT_W'(bd_head.nch) : '0);
    cd_rem_pkts = cd_enq_hit ? cd_keep_pkts + 1'b1 : cd_keep_pkts;
    cd_rem_chunks = cd_enq_hit ? cd_keep_chunks + QM_CNT_W'(be_nch) : cd_keep_chunks;

    // Empty the flushed queue, its dequeue side level with the enqueue side
    cd_drec_flushed = '0;
    cd_drec_flushed.pkts = cd_enq_hit ? cd_in_pkts + 1'b1 : cd_in_pkts;
    cd_drec_flushed.chunks = cd_enq_hit ? cd_in_chunks + QM_CNT_W'(be_nch) : cd_in_chunks;
    cd_drec_flushed.bytes = cd_enq_hit ? cd_in_bytes + QM_BYTE_W'(be_len) : cd_in_bytes;
  end

  // Advance the head: the packets behind it move up, and the link word gives the last one that
  // the state holds. The link word is zeroed when it was not read, so that no stale word
  // reaches the queue state.
  always_comb begin
    cd_drec_fwd = c_d_drec;
    cd_drec_fwd.head = c_d_next;
    cd_drec_fwd.head_valid = c_d_two;
    cd_drec_fwd.next_valid = c_d_three;
    if (c_d_flow) begin
      cd_drec_fwd.next = c_d_three ? c_d_third : '0;
      cd_drec_fwd.third = c_d_four ? link_rdata : '0;
      cd_drec_fwd.third_valid = c_d_four;
    end else begin
      cd_drec_fwd.next = c_d_three ? link_rdata : '0;
      cd_drec_fwd.third = '0;
      cd_drec_fwd.third_valid = 1'b0;
    end

    cd_drec_new = cd_flush ? cd_drec_flushed : cd_drec_fwd;
  end

  // Forward the record without this slot's flush, which the next slot must not see. The mark of
  // a broken queue is written even after a flush.
  assign cd_fwd = c_d.valid && ((c_d_nonempty && !c_d_after_flush) || c_d_broken);
  assign cd_q   = c_d.q;

  // Add the previous slot's flush to the interface counts that this slot overwrites
  always_comb begin
    cd_be_base = c_d_be;
    if (adj_valid && (adj_ifc == c_d.ifc)) cd_be_base[adj_sub] = c_d_be[adj_sub] + adj_chunks;
  end

  always_comb begin
    cd_be_keep = cd_be_base[c_d.sub] + cd_keep_chunks;
    cd_be_add  = cd_be_base[c_d.sub] + cd_keep_chunks + QM_CNT_W'(be_nch);
    cd_be_new  = cd_be_base;
    if (cd_flush && c_d.be) cd_be_new[c_d.sub] = cd_enq_hit ? cd_be_add : cd_be_keep;
  end

  assign cd_be_fwd = c_d.valid && c_d_nonempty && c_d.be;
  assign cd_ifc = c_d.ifc;

  // The write-back of a queue that the previous slot flushed is left out, because that flush
  // already wrote the queue as it stands after this slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_d_after_flush <= 1'b0;
      adj_valid <= 1'b0;
      adj_ifc <= '0;
      adj_sub <= '0;
      adj_chunks <= '0;
      d_wr <= 1'b0;
      d_q <= '0;
      d_drec <= '0;
      d_be_wr <= 1'b0;
      d_ifc <= '0;
      d_be <= '0;
    end else begin
      c_d_after_flush <= cd_flush && b_d.valid && (b_d.q == c_d.q);
      adj_valid <= cd_flush && c_d.be;
      adj_ifc <= c_d.ifc;
      adj_sub <= c_d.sub;
      adj_chunks <= cd_rem_chunks;
      d_wr <= cd_fwd;
      d_q <= c_d.q;
      d_drec <= cd_drec_new;
      d_be_wr <= cd_be_fwd;
      d_ifc <= c_d.ifc;
      d_be <= cd_be_new;
    end
  end

  // Carry the dequeue to D, where the descriptor word comes out of the decoder
  logic dd_rsp;
  logic dd_line;
  logic dd_nonempty;
  logic dd_drop;
  mzp_deq_rsp_t dd_rsp_base;
  mzp_nchunk_t dd_head_nch;
  logic dd_flush;
  logic [QM_CNT_W-1:0] dd_leak_both;
  logic [QM_CNT_W-1:0] dd_rem_chunks;
  logic dd_evt_valid;
  logic dd_evt_fab;
  mzp_qevent_t dd_evt;
  logic dd_desc_bad;

  assign cd_next_ok  = c_d_nonempty && c_d_two && !cd_flush && !c_d_after_flush;
  assign cd_ahead_ok = cd_next_ok && c_d_flow && c_d_four;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dd_rsp <= 1'b0;
      dd_line <= 1'b0;
      dd_nonempty <= 1'b0;
      dd_drop <= 1'b0;
      dd_rsp_base <= '0;
      dd_head_nch <= '0;
      dd_flush <= 1'b0;
      dd_leak_both <= '0;
      dd_rem_chunks <= '0;
      dd_evt_valid <= 1'b0;
      dd_evt_fab <= 1'b0;
      dd_evt <= '0;
    end else begin
      dd_rsp <= c_d.valid && (c_d.src != SRC_DROP);
      dd_line <= (c_d.src == SRC_LINE_DEQ);
      dd_nonempty <= c_d.valid && c_d_nonempty;
      dd_drop <= c_d.valid && c_d_nonempty && (c_d.src == SRC_DROP);
      dd_rsp_base.qid <= c_d.qid;
      dd_rsp_base.desc <= '0;
      dd_rsp_base.err <= !c_d_nonempty;
      dd_rsp_base.ahead_valid <= cd_ahead_ok;
      dd_rsp_base.ahead_len <= cd_ahead_ok ? link_rdata.len : '0;
      dd_rsp_base.next_valid <= cd_next_ok;
      dd_rsp_base.next_len <= cd_next_ok ? c_d_next.len : '0;
      dd_rsp_base.next_nchunks <= cd_next_ok ? c_d_next.nch : '0;
      dd_head_nch <= c_d_head_nch;
      dd_flush <= cd_flush;
      dd_leak_both <= cd_leak_both;
      dd_rem_chunks <= cd_rem_chunks;
      dd_evt_valid <= c_d.valid && c_d_nonempty &&
          (cd_flush || ((c_d.src == SRC_DROP) && !c_d_two));
      dd_evt_fab <= (c_d.qid.kind == QK_VOQ);
      dd_evt <= '{
          join_len: '0,
          join_valid: 1'b0,
          head_nchunks: '0,
          head_len: '0,
          nonempty: 1'b0,
          qid: c_d.qid
      };
    end
  end

  assign dd_desc_bad = dd_nonempty && desc_uncorr;

  // Register the response and the empty event at E
  // The descriptor is registered as it leaves the decoder and zeroed behind the register. The
  // decoder's error flag comes too late to gate every bit of the word in its own cycle.
  mzp_deq_rsp_t rsp_q;
  mzp_desc_t rsp_desc_q;
  logic rsp_desc_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_desc_q  <= '0;
      rsp_desc_ok <= 1'b0;
    end else begin
      rsp_desc_q  <= desc_rdata;
      rsp_desc_ok <= dd_nonempty && !dd_desc_bad;
    end
  end

  always_comb begin
    rsp = rsp_q;
    rsp.desc = rsp_desc_ok ? rsp_desc_q : '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid <= 1'b0;
      rsp_line <= 1'b0;
      rsp_q <= '0;
      d_evt_valid <= 1'b0;
      d_evt_fab <= 1'b0;
      d_evt <= '0;
    end else begin
      rsp_valid <= dd_rsp;
      rsp_line <= dd_line;
      rsp_q <= dd_rsp_base;
      rsp_q.err <= dd_rsp_base.err || dd_desc_bad;
      d_evt_valid <= dd_evt_valid;
      d_evt_fab <= dd_evt_fab;
      d_evt <= dd_evt;
    end
  end

  // Release a dropped packet unless its descriptor word is bad
  assign dd_rel_drop = dd_drop && !dd_desc_bad;
  assign dd_rel = '{direct: 1'b0, nchunks: dd_head_nch, head: desc_rdata.head};

  // Report the slot's statistics, those of the descriptor word at D
  assign st_deq = dd_rsp && dd_nonempty && !dd_desc_bad;
  assign st_deq_empty = c_d.valid && (c_d.src != SRC_DROP) && !c_d_nonempty;
  assign st_pushout = dd_drop;
  assign st_pushout_len = dd_desc_bad ? '0 : desc_rdata.len;
  assign st_desc_err = dd_desc_bad;
  assign st_link_err = cd_flush;

  // Form every sum of leaks before the late flags select one
  always_comb begin
    case ({
      cd_enq_hit, free_leak
    })
      2'b00:   cd_leak_pkts = cd_keep_pkts;
      2'b11:   cd_leak_pkts = cd_keep_pkts + QM_CNT_W'(2);
      default: cd_leak_pkts = cd_keep_pkts + 1'b1;
    endcase
    st_leak_pkts = cd_flush ? cd_leak_pkts : QM_CNT_W'(free_leak);
  end

  always_comb begin
    cd_leak_both = QM_CNT_W'(c_d_head_nch) + cd_keep_chunks;
    if (cd_enq_hit) cd_leak_both = QM_CNT_W'(c_d_head_nch) + cd_keep_chunks + QM_CNT_W'(be_nch);
    st_leak_chunks = dd_desc_bad ? (dd_flush ? dd_leak_both : QM_CNT_W'(dd_head_nch)) :
        (dd_flush ? dd_rem_chunks : '0);
  end

  assign flush_class  = c_d_aclass;
  assign flush_pkts   = cd_rem_pkts;
  assign flush_chunks = cd_rem_chunks;

  // Assertions
  a_flush_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) cd_flush |-> (cd_rem_pkts != '0))
  else $error("mzp_qm_deq: a flush found no packets behind the head");
  a_head_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      bd_nonempty |-> (bd_dr.head_valid || !bd_dr.next_valid))
  else $error("mzp_qm_deq: the packet behind the head is known but the head is not");
  a_flow_addr :
  assert property (@(posedge clk) disable iff (!rst_n)
      bd_link_rd && bd_flow |-> (bd_flow_addr == bd_next.idx))
  else $error("mzp_qm_deq: a flow's link address differs from the packet behind its head");
  a_third_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      bd_nonempty |-> (bd_dr.next_valid || !bd_dr.third_valid))
  else $error("mzp_qm_deq: the third packet is known but the one behind the head is not");
  a_after_flush_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      c_d.valid && c_d_after_flush |-> c_d_nonempty || c_d_broken)
  else $error("mzp_qm_deq: the slot after a flush found its queue empty");

endmodule
