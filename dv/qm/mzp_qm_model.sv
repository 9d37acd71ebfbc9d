// Reference model of the queue manager

package mzp_qm_model_pkg;

  import mzp_pkg::*;

  localparam int SLOT_NONE = 0;
  localparam int SLOT_LINE = 1;
  localparam int SLOT_FAB = 2;
  localparam int SLOT_ENQ = 1;
  localparam int SLOT_TBL = 2;

  // Drop slot follows the arrival by this many cycles
  localparam int PUSHOUT_DELAY = 5;

  localparam int C_ENQ = 0;
  localparam int C_DEQ = 1;
  localparam int C_DEQ_EMPTY = 2;
  localparam int C_DROP_QLIMIT = 3;
  localparam int C_DROP_CLASS = 4;
  localparam int C_DROP_DESC = 5;
  localparam int C_DROP_CHUNK = 6;
  localparam int C_PUSHOUT = 7;
  localparam int C_DESC_ERR = 8;
  localparam int C_LINK_ERR = 9;
  localparam int C_LEAK_DESC = 10;
  localparam int C_LEAK_CHUNK = 11;
  localparam int C_DROP_BROKEN = 12;
  localparam int NUM_CNT = 13;

  // Lengths that a line scheduler holds for a reserved flow after taking a response or an event
  typedef struct {
    int n;
    int len[LEN_AHEAD];
  } qm_view_t;

  class qm_pkt;
    mzp_desc_t desc;
    int idx = -1;
    bit desc_bad;
    bit link_bad;
  endclass

  class qm_model;
    int num_q, flow_base, be_base, proc_base, num_desc, num_if;
    qm_pkt qs[][$];
    int qlimit[];
    int qclass[];
    int drop_idx[];
    bit broken[];
    int stuck_chunks[];
    int broken_deqs;
    int broken_drops;
    int class_occ[8];
    int class_limit[8];
    int be_limit;
    int desc_reserve;
    int queued;
    int leaked;
    int drop_at[longint];
    int flush_next;
    int after_flush_deq;
    int after_flush_enq;
    int drop_flushes;
    int both_bad_flushes;
    longint cnt[NUM_CNT];
    longint cnt_bytes[NUM_CNT];
    longint admit_pkts[8];
    longint admit_bytes[8];
    mzp_deq_rsp_t exp_rsp[2][$];
    mzp_qevent_t exp_evt[2][$];
    qm_view_t exp_rsp_view[2][$];
    qm_view_t exp_evt_view[2][$];
    qm_view_t view[int];
    int joins;
    int aheads;
    int suppressed_joins;
    mzp_release_t exp_rel[$];
    mzp_tbl_rsp_t exp_tbl[$];
    qm_pkt await_idx[$];
    qm_pkt by_idx[int];
    int errors;

    function new(mzp_cfg_t cfg);
      num_if = cfg.num_if;
      flow_base = cfg.num_fab_ports * 8;
      be_base = flow_base + cfg.num_flows;
      proc_base = be_base + cfg.num_if * 4;
      num_q = proc_base + cfg.num_proc_queues;
      num_desc = cfg.num_desc;
      qs = new[num_q];
      qlimit = new[num_q];
      qclass = new[num_q];
      drop_idx = new[num_if];
      broken = new[num_q];
      stuck_chunks = new[num_q];
      reset();
    endfunction

    // Return to the state after reset and initialization
    function void reset();
      foreach (qs[q]) begin
        qs[q].delete();
        qlimit[q] = 0;
        qclass[q] = 0;
        broken[q] = 0;
        stuck_chunks[q] = 0;
      end
      broken_deqs  = 0;
      broken_drops = 0;
      foreach (drop_idx[i]) drop_idx[i] = 0;
      foreach (class_occ[c]) begin
        class_occ[c]   = 0;
        class_limit[c] = 'h1FFFF;
      end
      be_limit = 'h1FFFF;
      desc_reserve = 0;
      queued = 0;
      leaked = 0;
      drop_at.delete();
      flush_next = -1;
      after_flush_deq = 0;
      after_flush_enq = 0;
      drop_flushes = 0;
      both_bad_flushes = 0;
      foreach (cnt[i]) cnt[i] = 0;
      foreach (cnt_bytes[i]) cnt_bytes[i] = 0;
      foreach (admit_pkts[c]) admit_pkts[c] = 0;
      foreach (admit_bytes[c]) admit_bytes[c] = 0;
      exp_rsp[0].delete();
      exp_rsp[1].delete();
      exp_evt[0].delete();
      exp_evt[1].delete();
      exp_rsp_view[0].delete();
      exp_rsp_view[1].delete();
      exp_evt_view[0].delete();
      exp_evt_view[1].delete();
      view.delete();
      joins = 0;
      aheads = 0;
      suppressed_joins = 0;
      exp_rel.delete();
      exp_tbl.delete();
      await_idx.delete();
      by_idx.delete();
    endfunction

    function int flat(mzp_qid_t qid);
      case (qid.kind)
        QK_VOQ:  return int'(qid.index);
        QK_FLOW: return flow_base + int'(qid.index);
        QK_BE:   return be_base + int'(qid.index);
        default: return proc_base + int'(qid.index);
      endcase
    endfunction

    function mzp_qid_t qid_of(int q);
      mzp_qid_t qid;
      if (q < flow_base) qid = '{kind: QK_VOQ, index: QIDX_W'(q)};
      else if (q < be_base) qid = '{kind: QK_FLOW, index: QIDX_W'(q - flow_base)};
      else if (q < proc_base) qid = '{kind: QK_BE, index: QIDX_W'(q - be_base)};
      else qid = '{kind: QK_PROC, index: QIDX_W'(q - proc_base)};
      return qid;
    endfunction

    function int port_of(mzp_qid_t qid);
      return (qid.kind == QK_VOQ) ? 1 : 0;
    endfunction

    function bit is_flow(int q);
      return q >= flow_base && q < be_base;
    endfunction

    // Lengths of the first packets of a queue, as many as a scheduler holds
    function qm_view_t first_lengths(int q);
      qm_view_t v;
      v.n = 0;
      foreach (v.len[i]) v.len[i] = 0;
      for (int i = 0; i < LEN_AHEAD && i < qs[q].size(); i++) begin
        v.len[i] = int'(qs[q][i].desc.len);
        v.n++;
      end
      return v;
    endfunction

    function qm_view_t no_lengths();
      qm_view_t v;
      v.n = 0;
      foreach (v.len[i]) v.len[i] = 0;
      return v;
    endfunction

    // Queue a scheduler's output with the lengths it then holds for a reserved flow
    function void expect_rsp(int port, int q, mzp_deq_rsp_t rsp);
      exp_rsp[port].push_back(rsp);
      if (is_flow(q)) begin
        if (rsp.next_valid) view[q] = first_lengths(q);
        else view[q] = no_lengths();
        exp_rsp_view[port].push_back(view[q]);
      end else begin
        exp_rsp_view[port].push_back(no_lengths());
      end
    endfunction

    function void expect_evt(int q, mzp_qevent_t evt);
      int port;
      port = port_of(evt.qid);
      exp_evt[port].push_back(evt);
      if (is_flow(q)) begin
        if (!view.exists(q)) view[q] = no_lengths();
        if (!evt.nonempty) begin
          view[q] = no_lengths();
        end else if (!evt.join_valid) begin
          view[q] = no_lengths();
          view[q].len[0] = int'(evt.head_len);
          view[q].n = 1;
        end else if (view[q].n < LEN_AHEAD) begin
          view[q].len[view[q].n] = int'(evt.join_len);
          view[q].n++;
        end
        exp_evt_view[port].push_back(view[q]);
      end else begin
        exp_evt_view[port].push_back(no_lengths());
      end
    endfunction

    function int chunks_of(int q);
      int sum = 0;
      for (int i = 0; i < qs[q].size(); i++) sum += qs[q][i].desc.nchunks;
      return sum;
    endfunction

    function int bytes_of(int q);
      int sum = 0;
      for (int i = 0; i < qs[q].size(); i++) sum += qs[q][i].desc.len;
      return sum;
    endfunction

    function int free_desc();
      return num_desc - queued - leaked;
    endfunction

    function mzp_release_t release_of(mzp_desc_t desc);
      return '{direct: 1'b0, nchunks: desc.nchunks, head: desc.head};
    endfunction

    // Take the head of a queue for a scheduler (port 0 or 1) or a drop (port -1). A queue that
    // is flushed at the end of this slot returns no next packet and is not flushed again.
    function bit dequeue(int q, int port, bit flushing, ref bit has_evt, ref mzp_qevent_t evt);
      qm_pkt p;
      mzp_deq_rsp_t rsp;
      bit flush;
      mzp_qid_t qid;
      qid = qid_of(q);
      rsp = '0;
      rsp.qid = qid;
      has_evt = 0;
      flush = 0;
      if (broken[q]) broken_deqs++;
      if (qs[q].size() == 0) begin
        rsp.err = 1'b1;
        if (port >= 0) begin
          expect_rsp(port, q, rsp);
          cnt[C_DEQ_EMPTY]++;
        end
        return 0;
      end
      p = qs[q].pop_front();
      queued--;
      class_occ[qclass[q]] -= p.desc.nchunks;

      // The head's link word is read only with two packets behind the head. A reserved flow
      // reads the link word of the packet behind the head instead, with two packets behind that.
      if (is_flow(q)) flush = (qs[q].size() >= 3) && qs[q][0].link_bad && !flushing;
      else flush = p.link_bad && (qs[q].size() >= 2) && !flushing;
      if (p.desc_bad) begin
        cnt[C_DESC_ERR]++;
        cnt[C_LEAK_CHUNK] += p.desc.nchunks;
        rsp.err = 1'b1;
      end else begin
        rsp.desc = p.desc;
      end
      if (qs[q].size() != 0 && !flush && !flushing) begin
        rsp.next_valid = 1'b1;
        rsp.next_len = qs[q][0].desc.len;
        rsp.next_nchunks = qs[q][0].desc.nchunks;
        if (is_flow(q) && qs[q].size() >= LEN_AHEAD) begin
          rsp.ahead_valid = 1'b1;
          rsp.ahead_len   = qs[q][LEN_AHEAD-1].desc.len;
          aheads++;
        end
      end
      if (port >= 0) begin
        expect_rsp(port, q, rsp);
        if (!p.desc_bad) cnt[C_DEQ]++;
      end else begin
        cnt[C_PUSHOUT]++;
        if (!p.desc_bad) begin
          cnt_bytes[C_PUSHOUT] += p.desc.len;
          exp_rel.push_back(release_of(p.desc));
        end
      end
      if (flush && port < 0) drop_flushes++;
      if (flush && p.desc_bad) both_bad_flushes++;
      if (flush || (port < 0 && qs[q].size() == 0)) begin
        has_evt = 1;
        evt = '{
            join_len: '0,
            join_valid: 1'b0,
            head_nchunks: '0,
            head_len: '0,
            nonempty: 1'b0,
            qid: qid
        };
      end
      return flush;
    endfunction

    // Empty the rest of a queue whose link word was bad
    function void flush_queue(int q);
      int n;
      n = qs[q].size();
      cnt[C_LINK_ERR]++;
      cnt[C_LEAK_DESC] += n;
      leaked += n;
      queued -= n;
      for (int i = 0; i < qs[q].size(); i++) begin
        cnt[C_LEAK_CHUNK] += qs[q][i].desc.nchunks;
        class_occ[qclass[q]] -= qs[q][i].desc.nchunks;
      end
      qs[q].delete();
    endfunction

    // Admit or discard one arrival. A queue that is flushed at the end of this slot takes no join.
    function void enqueue(longint cycle, mzp_enq_t enq, bit chunk_ok, bit flushing, ref bit has_evt,
                          ref mzp_qevent_t evt);
      int q, cls;
      qm_pkt p;
      q = flat(enq.qid);
      cls = qclass[q];
      has_evt = 0;
      if (broken[q]) begin
        cnt[C_DROP_BROKEN]++;
        cnt_bytes[C_DROP_BROKEN] += enq.desc.len;
        broken_drops++;
        exp_rel.push_back(release_of(enq.desc));
        return;
      end
      if (qlimit[q] != 0 && qs[q].size() >= qlimit[q]) begin
        cnt[C_DROP_QLIMIT]++;
        cnt_bytes[C_DROP_QLIMIT] += enq.desc.len;
        admit_pkts[cls]++;
        admit_bytes[cls] += enq.desc.len;
        exp_rel.push_back(release_of(enq.desc));
        return;
      end
      if (class_occ[cls] >= class_limit[cls]) begin
        cnt[C_DROP_CLASS]++;
        cnt_bytes[C_DROP_CLASS] += enq.desc.len;
        admit_pkts[cls]++;
        admit_bytes[cls] += enq.desc.len;
        exp_rel.push_back(release_of(enq.desc));
        return;
      end
      if (free_desc() <= desc_reserve) begin
        cnt[C_DROP_DESC]++;
        cnt_bytes[C_DROP_DESC] += enq.desc.len;
        admit_pkts[cls]++;
        admit_bytes[cls] += enq.desc.len;
        exp_rel.push_back(release_of(enq.desc));
        return;
      end
      if (!chunk_ok) begin
        cnt[C_DROP_CHUNK]++;
        cnt_bytes[C_DROP_CHUNK] += enq.desc.len;
        admit_pkts[cls]++;
        admit_bytes[cls] += enq.desc.len;
        exp_rel.push_back(release_of(enq.desc));
        return;
      end

      // Push out from the interface's drop queue
      if (enq.qid.kind == QK_BE) begin
        int ifc, lens[4], total, cur, longest;
        bit shortest;
        ifc   = int'(enq.qid.index) / 4;
        total = 0;
        for (int k = 0; k < 4; k++) begin
          lens[k] = broken[be_base+ifc*4+k] ? stuck_chunks[be_base+ifc*4+k] :
              chunks_of(be_base + ifc * 4 + k);
          total += lens[k];
        end
        if (total >= be_limit) begin
          cur = drop_idx[ifc];
          shortest = 1;
          for (int k = 0; k < 4; k++) if (lens[cur] > lens[k]) shortest = 0;
          longest = 0;
          for (int k = 1; k < 4; k++) if (lens[k] > lens[longest]) longest = k;
          if (shortest) cur = longest;
          drop_idx[ifc] = cur;
          drop_at[cycle+PUSHOUT_DELAY] = be_base + ifc * 4 + cur;
        end
      end

      p = new();
      p.desc = enq.desc;
      if (qs[q].size() == 0) begin
        has_evt = 1;
        evt = '{
            join_len: '0,
            join_valid: 1'b0,
            head_nchunks: enq.desc.nchunks,
            head_len: enq.desc.len,
            nonempty: 1'b1,
            qid: enq.qid
        };
      end else if (is_flow(q) && qs[q].size() < LEN_AHEAD && !flushing) begin
        has_evt = 1;
        evt = '{
            join_len: enq.desc.len,
            join_valid: 1'b1,
            head_nchunks: qs[q][0].desc.nchunks,
            head_len: qs[q][0].desc.len,
            nonempty: 1'b1,
            qid: enq.qid
        };
        joins++;
      end else if (is_flow(q) && qs[q].size() < LEN_AHEAD) begin
        suppressed_joins++;
      end
      qs[q].push_back(p);
      await_idx.push_back(p);
      queued++;
      class_occ[cls] += enq.desc.nchunks;
      cnt[C_ENQ]++;
    endfunction

    // Carry out one table access
    function void table_access(mzp_tbl_req_t req);
      mzp_tbl_rsp_t rsp;
      int q;
      rsp = '0;
      q   = int'(req.addr);
      if (req.table_id != TBL_QM_QCFG || q >= num_q) begin
        rsp.err = 1'b1;
      end else if (req.we) begin
        qlimit[q] = int'(req.wdata[16:0]);
        qclass[q] = int'(req.wdata[26:24]);
      end else begin
        rsp.rdata[16:0]   = 17'(qlimit[q]);
        rsp.rdata[26:24]  = 3'(qclass[q]);
        rsp.rdata[48:32]  = 17'(qs[q].size());
        rsp.rdata[80:64]  = 17'(chunks_of(q));
        rsp.rdata[125:96] = 30'(bytes_of(q));
      end
      exp_tbl.push_back(rsp);
    endfunction

    // One cycle: the dequeue slot, then the enqueue slot, then a flush found in the previous slot
    function void step(longint cycle, int d_kind, mzp_qid_t d_qid, int e_kind, mzp_enq_t enq,
                       bit chunk_ok, mzp_tbl_req_t tbl);
      bit flush, d_has, e_has;
      int flush_q, flush_due;
      mzp_qevent_t d_evt, e_evt;
      flush = 0;
      d_has = 0;
      e_has = 0;
      flush_q = -1;
      flush_due = flush_next;
      flush_next = -1;
      if (drop_at.exists(cycle)) begin
        if (d_kind != SLOT_NONE) begin
          $error("model: a scheduler dequeue was accepted in the push-out slot of cycle %0d",
                 cycle);
          errors++;
        end
        flush_q = drop_at[cycle];
        flush   = dequeue(flush_q, -1, flush_q == flush_due, d_has, d_evt);
        drop_at.delete(cycle);
      end else if (d_kind != SLOT_NONE) begin
        flush_q = flat(d_qid);
        flush   = dequeue(flush_q, d_kind - 1, flush_q == flush_due, d_has, d_evt);
      end
      if (e_kind == SLOT_ENQ)
        enqueue(cycle, enq, chunk_ok, flush_due >= 0 && flat(enq.qid) == flush_due, e_has, e_evt);
      if (e_kind == SLOT_TBL) table_access(tbl);
      if (flush_due >= 0 && flush_q == flush_due) after_flush_deq++;
      if (flush_due >= 0 && e_kind == SLOT_ENQ && flat(enq.qid) == flush_due) after_flush_enq++;

      // A bad link takes the rest of the queue at the end of the next slot
      if (flush) flush_next = flush_q;
      if (flush_due >= 0) flush_queue(flush_due);
      if (d_has) expect_evt(flat(d_evt.qid), d_evt);
      if (e_has) expect_evt(flat(e_evt.qid), e_evt);
    endfunction

    // Record where an admitted descriptor was stored
    function void stored(int idx, mzp_desc_t desc);
      qm_pkt p;
      if (await_idx.size() == 0) begin
        $error("model: descriptor stored at %0d with no admitted packet", idx);
        errors++;
        return;
      end
      p = await_idx.pop_front();
      if (p.desc != desc) begin
        $error("model: descriptor stored at %0d differs from the admitted one", idx);
        errors++;
      end
      p.idx = idx;
      p.desc_bad = 0;
      p.link_bad = 0;
      by_idx[idx] = p;
    endfunction

    // Mark a stored word bad, if it still belongs to a queued packet
    function void mark_bad(int idx, bit link);
      if (!by_idx.exists(idx)) return;
      if (link) by_idx[idx].link_bad = 1;
      else by_idx[idx].desc_bad = 1;
    endfunction

    // Break a queue whose state word was made unreadable. Its packets stay counted as queued and
    // in their class, and it takes and returns nothing until reset.
    function void mark_broken(int q);
      if (broken[q]) return;
      broken[q] = 1;
      stuck_chunks[q] = chunks_of(q);
      qs[q].delete();
    endfunction

    function int total_queued();
      int n = 0;
      foreach (qs[q]) n += qs[q].size();
      return n;
    endfunction

  endclass

endpackage
