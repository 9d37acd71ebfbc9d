// Fabric cell stage

module mzp_reasm_fab_cell #(
    parameter mzp_pkg::mzp_cfg_t CFG = mzp_pkg::MZP_CFG_DEFAULT,
    parameter int unsigned WR_DEPTH = 4,
    parameter int unsigned FIN_DEPTH = 4,
    parameter int unsigned REQ_DEPTH = 4,
    parameter int unsigned REL_DEPTH = 4,
    localparam int unsigned NUM_CTX = CFG.num_fab_ports * 8,
    localparam int unsigned AW = $clog2(NUM_CTX),
    localparam int unsigned NUM_STG = 3,
    localparam int unsigned NUM_HDR = 9,
    localparam int unsigned SLOT_BITS = mzp_pkg::SLOT_BYTES * 8,
    localparam int unsigned WCW = $clog2(WR_DEPTH + 1),
    localparam int unsigned NCW = $clog2(FIN_DEPTH + 1),
    localparam int unsigned RCW = $clog2(REQ_DEPTH + 1),
    localparam int unsigned LCW = $clog2(REL_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic [mzp_pkg::TS_W-1:0] now,
    input logic [mzp_pkg::TS_W-1:0] timeout,

    // Cell at the context stage, with its context read back
    input  logic                                                                       s1_valid,
    input  logic                                                                       s1_tmo,
    input  logic                             [                  AW-1:0]                s1_ctx,
    input  mzp_pkg::mzp_cell_hdr_t                                                     s1_hdr,
    input  logic                             [mzp_pkg::CELL_DATA_W-1:0]                cd,
    input  logic                                                                       fifo_uncorr,
    input  logic                                                                       ctx_rvalid,
    input  mzp_reasm_pkg::mzp_reasm_fab_st_t                                           st,
    input  logic                                                                       st_uncorr,
    input  mzp_reasm_pkg::mzp_reasm_slot_t                                             slot_rdata,
    input  logic                                                                       slot_uncorr,
    input  logic                             [             NUM_STG-1:0][SLOT_BITS-1:0] stg_rdata,
    input  logic                             [             NUM_STG-1:0]                stg_uncorr,
    input  logic                             [             NUM_HDR-1:0][SLOT_BITS-1:0] hdr_rdata,
    input  logic                             [             NUM_HDR-1:0]                hdr_uncorr,
    output logic                                                                       stall,
    output logic                                                                       s1_done,
    output logic                                                                       ctrl_take,

    // Context writes
    output logic                                                          st_wr,
    output mzp_reasm_pkg::mzp_reasm_fab_st_t                              st_wdata,
    output logic                             [NUM_STG-1:0]                stg_wr,
    output logic                             [NUM_STG-1:0][SLOT_BITS-1:0] stg_wdata,
    output logic                             [NUM_HDR-1:0]                hdr_wr,
    output logic                             [NUM_HDR-1:0][SLOT_BITS-1:0] hdr_wdata,
    output logic                                                          shadow_wr,
    output logic                             [     AW-1:0]                shadow_ctx,
    output mzp_reasm_pkg::mzp_reasm_shadow_t                              shadow,

    // First-chunk pool and output queue room
    input  logic                                            pool_out_valid,
    input  mzp_pkg::mzp_chunk_t                             pool_head,
    input  logic                                            pool_refused,
    output logic                                            pool_pop,
    input  logic                [                  WCW-1:0] wr_space,
    input  logic                [                  NCW-1:0] fin_space,
    input  logic                [                  LCW-1:0] rel_space,
    input  logic                [                  RCW-1:0] areq_space,
    input  logic                [mzp_reasm_pkg::MARK_W-1:0] wr_pushed,

    // Queue pushes
    output logic                                                       wr_push0,
    output mzp_reasm_pkg::mzp_reasm_wr_t                               wr_data0,
    output logic                                                       wr_push1,
    output mzp_reasm_pkg::mzp_reasm_wr_t                               wr_data1,
    output logic                                                       fin_push0,
    output mzp_reasm_pkg::mzp_reasm_fin_t                              fin_data0,
    output logic                           [mzp_reasm_pkg::MARK_W-1:0] fin_mark0,
    output logic                                                       fin_push1,
    output mzp_reasm_pkg::mzp_reasm_fin_t                              fin_data1,
    output logic                           [mzp_reasm_pkg::MARK_W-1:0] fin_mark1,
    output logic                                                       rel_push,
    output mzp_reasm_pkg::mzp_reasm_rel_t                              rel_data,
    output logic                                                       areq_push,
    output mzp_reasm_pkg::mzp_reasm_areq_t                             areq_data,

    // Failed writes
    input logic                          [1:0] err_valid,
    input mzp_reasm_pkg::mzp_reasm_tag_t       err_tag  [2],

    // Drop events, the open packet and a packet starting in the cell
    output logic                             [                      1:0] drop_valid,
    output mzp_reasm_pkg::mzp_reasm_reason_e                             drop_reason[2],
    output logic                             [mzp_reasm_pkg::DLEN_W-1:0] drop_bytes [2]
);

  import mzp_pkg::*;
  import mzp_reasm_pkg::*;

  localparam int unsigned POS_W = FAB_POS_W;

  typedef mzp_reasm_fab_st_t state_t;

  // Only the fields of a data cell are read
  logic unused_hdr_fields;
  assign unused_hdr_fields = ^s1_hdr;

  state_t st_next;
  logic is_ctrl;
  logic port_ok;
  logic gap;
  logic old_open;
  logic [POS_W-1:0] old_rem;
  logic old_ends;
  logic sop_early;
  logic old_drop;
  logic old_ok;
  logic [7:0] cell_index;
  logic [1:0] beat_a;
  logic [1:0] beat_b;
  logic want_wr0;
  logic want_wr1;
  logic new_chunk0;
  logic new_chunk1;
  logic need_slot;
  logic slot_ready;
  logic [NCHUNK_W-1:0] nchunks_after;
  logic [NCHUNK_W-1:0] rel_nchunks;
  logic [POS_W-1:0] old_bytes_here;
  logic [POS_W-1:0] pos_new;
  logic [MEM_DATA_W-1:0] data0;
  logic [BEAT_BYTES_W-1:0] bytes0;
  logic [MEM_DATA_W-1:0] data1;
  logic [BEAT_BYTES_W-1:0] bytes1;
  mzp_chunk_t chunk0;
  mzp_chunk_t chunk1;
  logic old_want_areq;
  logic [NUM_HDR-1:0][9:0] hdr_cell_slot;
  logic [IH_BYTES*8-1:0] old_ih;
  logic [HDR_BYTES*8-1:0] old_hdr;
  logic [GEN_W-1:0] old_gen;
  mzp_reasm_tag_t old_tag;
  logic old_werr;

  logic new_sop;
  logic [1:0] ns;
  mzp_ih_t new_ih;
  logic [POS_W-1:0] new_plen;
  logic [6:0] new_room;
  logic new_ends;
  mzp_reasm_reason_e new_reason;
  logic new_drop;
  logic new_ok;
  logic new_want_areq;
  logic need_pool;
  logic [GEN_W-1:0] new_gen;
  mzp_reasm_tag_t new_tag;
  logic new_werr;
  logic [HDR_BYTES*8-1:0] new_hdr;
  logic data_uncorr;
  logic tmo_expired;
  logic out_space_ok;
  logic [WCW-1:0] wr_need;
  logic [NCW-1:0] fin_need;
  logic areq_need;
  mzp_reasm_reason_e old_reason;
  logic [DLEN_W-1:0] old_taken;

  assign is_ctrl = (s1_hdr.ctype == CELL_CTRL);
  assign port_ok = 32'(s1_hdr.src) < CFG.num_fab_ports;
  assign gap = (s1_hdr.seq != st.exp_seq);
  assign data_uncorr = (|stg_uncorr) || (|hdr_uncorr) || slot_uncorr || fifo_uncorr;
  assign tmo_expired = st.open && ((now - st.last_seen) >= timeout);

  // Place the open packet in this cell
  assign old_open = !s1_tmo && st.open;
  assign old_rem = st.plen - st.pos;
  assign old_ends = (old_rem <= POS_W'(CELL_BYTES));
  assign sop_early = s1_hdr.sop && (!old_ends || (POS_W'({s1_hdr.sop_slot, 4'h0}) < old_rem));
  assign old_bytes_here = old_ends ? old_rem : POS_W'(CELL_BYTES);
  assign pos_new = st.pos + old_bytes_here;
  assign cell_index = 8'((st.pos + POS_W'({st.start_slot, 4'h0})) >> 6);
  assign old_gen = st.gen;
  assign old_tag = '{path: PATH_W'(PATH_FAB), ctx: CTX_W'(s1_ctx), gen: old_gen};

  always_comb begin
    old_reason = DROP_NONE;
    if (old_open) begin
      if (gap || s1_hdr.err || sop_early) old_reason = DROP_FABRIC;
      else if (data_uncorr) old_reason = DROP_ECC;
      else if (need_slot && slot_ready && !slot_rdata.ok) old_reason = DROP_NOBUF;
    end else if (s1_tmo && st.open && tmo_expired) begin
      old_reason = DROP_TIMEOUT;
    end
  end
  assign old_drop = (old_reason != DROP_NONE);
  assign old_ok = old_open && !old_drop;

  // Count the datagram bytes of the cells taken before this one
  assign old_taken = (st.pos > POS_W'(IH_BYTES)) ? DLEN_W'(st.pos - POS_W'(IH_BYTES)) : '0;

  mzp_reasm_fab_place #(
      .NUM_STG(NUM_STG),
      .NUM_HDR(NUM_HDR),
      .POS_W  (POS_W)
  ) u_place (
      .start_slot   (st.start_slot),
      .plen         (st.plen),
      .cell_index   (cell_index),
      .old_rem      (old_rem),
      .old_ends     (old_ends),
      .cd           (cd),
      .stg          (stg_rdata),
      .hdr          (hdr_rdata),
      .new_slot     (ns),
      .new_plen     (new_plen),
      .beat_a       (beat_a),
      .beat_b       (beat_b),
      .want_wr0     (want_wr0),
      .want_wr1     (want_wr1),
      .data0        (data0),
      .bytes0       (bytes0),
      .data1        (data1),
      .bytes1       (bytes1),
      .hdr_cell_slot(hdr_cell_slot),
      .old_ih       (old_ih),
      .old_hdr      (old_hdr),
      .new_hdr      (new_hdr)
  );

  assign new_chunk0 = want_wr0 && (beat_a == 2'd0);
  assign new_chunk1 = want_wr1 && (beat_b == 2'd0);
  assign need_slot = old_open && (new_chunk0 || new_chunk1);
  assign slot_ready = st.req && (slot_rdata.toggle != st.toggle);
  assign nchunks_after = st.nchunks + NCHUNK_W'(need_slot);
  assign rel_nchunks = st.nchunks + NCHUNK_W'(st.req && slot_ready && slot_rdata.ok);
  assign chunk0 = new_chunk0 ? slot_rdata.chunk : st.cur;
  assign chunk1 = (new_chunk0 || new_chunk1) ? slot_rdata.chunk : st.cur;
  assign old_want_areq = old_ok && need_slot &&
      (32'(st.plen) > (32'(nchunks_after) << 8)) && (32'(nchunks_after) < MAX_CHUNKS);

  // A packet starting in this cell
  assign new_sop = !s1_tmo && s1_hdr.sop;
  assign ns = s1_hdr.sop_slot;
  assign new_ih = cd[ns*SLOT_BITS+:SLOT_BITS];
  assign new_plen = POS_W'(IH_BYTES) + POS_W'(new_ih.len);
  assign new_room = 7'(CELL_BYTES) - 7'({ns, 4'h0});
  assign new_ends = (new_plen <= POS_W'(new_room));
  assign new_gen = (old_open ? st.gen : st.gen) + 1'b1;
  assign new_tag = '{path: PATH_W'(PATH_FAB), ctx: CTX_W'(s1_ctx), gen: new_gen};

  always_comb begin
    new_reason = DROP_NONE;
    if (new_sop) begin
      if (s1_hdr.err) new_reason = DROP_FABRIC;
      else if (32'(new_ih.len) > MAX_PKT_BYTES) new_reason = DROP_OVERLEN;
      else if (fifo_uncorr) new_reason = DROP_ECC;
      else if (!pool_out_valid && pool_refused) new_reason = DROP_NOBUF;
    end
  end
  assign new_drop = (new_reason != DROP_NONE);
  assign new_ok = new_sop && !new_drop;
  assign need_pool = new_sop && !s1_hdr.err && (32'(new_ih.len) <= MAX_PKT_BYTES);
  assign new_want_areq = new_ok && (32'(new_plen) > CHUNK_BYTES);

  assign new_werr = (err_valid[0] && (err_tag[0] == new_tag)) ||
      (err_valid[1] && (err_tag[1] == new_tag));

  // Only the writes and finished packets that this cell can make must fit
  assign wr_need = old_open ? WCW'(want_wr0) + WCW'(want_wr1) : '0;
  assign fin_need = NCW'(old_open && old_ends) + NCW'(new_sop);
  assign areq_need = (old_open && need_slot) || new_sop;
  assign out_space_ok = (wr_space >= wr_need) && (fin_space >= fin_need) &&
      (rel_space != '0) && ((areq_space != '0) || !areq_need);

  // Stall and replay when something the cell needs is not there yet
  always_comb begin
    stall = 1'b0;
    if (s1_valid && !st_uncorr && !(is_ctrl && !s1_tmo)) begin
      if (!out_space_ok) stall = 1'b1;
      if (need_pool && !pool_out_valid && !pool_refused) stall = 1'b1;
      if (old_ok && need_slot && !slot_ready) stall = 1'b1;
      if (old_drop && st.req && !slot_ready) stall = 1'b1;
    end
    if (s1_valid && st_uncorr && !out_space_ok) stall = 1'b1;
  end
  assign s1_done = s1_valid && !stall;

  // Next state, queue pushes and RAM writes
  always_comb begin
    st_next = st;
    st_wr = 1'b0;
    shadow_wr = 1'b0;
    wr_push0 = 1'b0;
    wr_push1 = 1'b0;
    fin_push0 = 1'b0;
    fin_push1 = 1'b0;
    rel_push = 1'b0;
    areq_push = 1'b0;
    pool_pop = 1'b0;
    stg_wr = '0;
    hdr_wr = '0;
    drop_valid = '0;
    drop_reason[0] = old_reason;
    drop_reason[1] = new_reason;
    drop_bytes[0] = old_taken;
    drop_bytes[1] = '0;
    ctrl_take = 1'b0;
    rel_data = '{head: st.head, nchunks: rel_nchunks, mark: wr_pushed};
    areq_data = '{ctx: CTX_W'(s1_ctx), toggle: 1'b0, prev: slot_rdata.chunk};
    fin_data0 = '0;
    fin_data1 = '0;
    fin_mark0 = '0;
    fin_mark1 = '0;
    for (int b = 0; b < NUM_STG; b++) stg_wdata[b] = '0;
    for (int b = 0; b < NUM_HDR; b++) hdr_wdata[b] = '0;
    wr_data0 = '{
        wr: '{data: data0, nbytes: bytes0, beat: beat_a, chunk: chunk0},
        tag: old_tag,
        beat0: 1'b0,
        slot: '0
    };
    wr_data1 = '{
        wr: '{data: data1, nbytes: bytes1, beat: beat_b, chunk: chunk1},
        tag: old_tag,
        beat0: 1'b0,
        slot: '0
    };

    if (s1_done && !s1_tmo && is_ctrl) begin
      ctrl_take = 1'b1;
    end else if (s1_done && !s1_tmo && !port_ok) begin
      // Cells from a port outside the build are ignored
    end else if (s1_done && st_uncorr) begin
      st_wr = 1'b1;
      st_next = '0;
      st_next.exp_seq = s1_tmo ? '0 : s1_hdr.seq + 1'b1;
      shadow_wr = 1'b1;
      drop_valid[0] = 1'b1;
      drop_reason[0] = DROP_ECC;
      drop_bytes[0] = '0;
    end else if (s1_done && s1_tmo) begin
      if (tmo_expired) begin
        st_wr = 1'b1;
        shadow_wr = 1'b1;
        st_next.open = 1'b0;
        st_next.req = 1'b0;
        if (st.req && slot_ready) st_next.toggle = !st.toggle;
        drop_valid[0] = 1'b1;
        rel_push = (rel_nchunks != '0);
      end
    end else if (s1_done) begin
      st_wr = 1'b1;
      shadow_wr = 1'b1;
      st_next.exp_seq = s1_hdr.seq + 1'b1;
      st_next.last_seen = now;

      // Close, continue or drop the open packet
      if (old_drop) begin
        drop_valid[0] = 1'b1;
        rel_push = (rel_nchunks != '0);
        st_next.open = 1'b0;
        st_next.req = 1'b0;
        if (st.req && slot_ready) st_next.toggle = !st.toggle;
      end else if (old_ok) begin
        wr_push0 = want_wr0;
        wr_push1 = want_wr1;
        st_next.pos = pos_new;
        if (need_slot) begin
          st_next.cur = slot_rdata.chunk;
          st_next.nchunks = nchunks_after;
          st_next.toggle = !st.toggle;
          st_next.req = 1'b0;
        end
        if (old_want_areq) begin
          areq_push = 1'b1;
          st_next.req = 1'b1;
          areq_data.prev = slot_rdata.chunk;
          areq_data.toggle = !st_next.toggle;
        end
        if (old_ends) begin
          st_next.open = 1'b0;
          fin_push0 = 1'b1;
          fin_mark0 = wr_pushed + MARK_W'(want_wr0) + MARK_W'(want_wr1);
          fin_data0 = '{
              hdr: old_hdr,
              ih_in: old_ih,
              tag: old_tag,
              in_port: PORT_W'(s1_hdr.src),
              len: DLEN_W'(st.plen - POS_W'(IH_BYTES)),
              timestamp: st.timestamp,
              head: st.head,
              nchunks: nchunks_after,
              failed: old_werr
          };
        end else begin
          // Stage the slots that belong to the next DRAM beat
          for (int i = 0; i < NUM_STG; i++) begin
            if (st.start_slot != 2'd0 && 2'(i) < 2'(4 - st.start_slot)) begin
              stg_wr[i] = 1'b1;
              stg_wdata[i] = cd[(i+32'(st.start_slot))*SLOT_BITS+:SLOT_BITS];
            end
          end
          for (int b = 0; b < NUM_HDR; b++) begin
            if (hdr_cell_slot[b] < 10'd4) begin
              hdr_wr[b] = 1'b1;
              hdr_wdata[b] = cd[hdr_cell_slot[b][1:0]*SLOT_BITS+:SLOT_BITS];
            end
          end
        end
      end

      // Start a packet at the start slot
      if (new_sop) begin
        st_next.gen = new_gen;
        if (new_drop) begin
          drop_valid[1] = 1'b1;
          st_next.open  = 1'b0;
        end else begin
          pool_pop = 1'b1;
          st_next.open = !new_ends;
          st_next.start_slot = ns;
          st_next.pos = POS_W'(new_room);
          st_next.plen = new_plen;
          st_next.head = pool_head;
          st_next.cur = pool_head;
          st_next.nchunks = NCHUNK_W'(1);
          st_next.req = 1'b0;
          st_next.timestamp = now;
          if (new_want_areq) begin
            areq_push = 1'b1;
            st_next.req = 1'b1;
            areq_data.prev = pool_head;
            areq_data.toggle = !st_next.toggle;
          end
          for (int b = 0; b < 4; b++) begin
            if (2'(b) <= 2'(3 - ns)) begin
              hdr_wr[b] = 1'b1;
              hdr_wdata[b] = cd[(32'(ns)+b)*SLOT_BITS+:SLOT_BITS];
            end
          end
          if (new_ends) begin
            fin_push1 = 1'b1;
            fin_mark1 = wr_pushed + MARK_W'(wr_push0) + MARK_W'(wr_push1);
            fin_data1 = '{
                hdr: new_hdr,
                ih_in: new_ih,
                tag: new_tag,
                in_port: PORT_W'(s1_hdr.src),
                len: DLEN_W'(new_ih.len),
                timestamp: now,
                head: pool_head,
                nchunks: NCHUNK_W'(1),
                failed: new_werr
            };
          end
        end
      end
    end
  end

  assign st_wdata = st_next;
  assign shadow = '{active: st_next.open, last_seen: now};

  assign shadow_ctx = s1_ctx;

  // Write-error flags of open packets, newest generation kept
  mzp_reasm_werr #(
      .PATH   (PATH_FAB),
      .NUM_CTX(NUM_CTX)
  ) u_werr (
      .clk        (clk),
      .rst_n      (rst_n),
      .err_valid  (err_valid),
      .err_tag    (err_tag),
      .check_valid(s1_done && !s1_tmo),
      .check_ctx  (s1_ctx),
      .check_gen  (old_gen),
      .next_gen   (st_next.gen),
      .hit        (old_werr)
  );

  // ---------------------------------------------------------------------------
  // Assertions

  a_one_start_per_cell :
  assert property (@(posedge clk) disable iff (!rst_n) s1_done && old_ok && !old_ends |-> !new_sop);
  a_no_slot_left_at_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      s1_done && !s1_tmo && old_ok && old_ends |-> !st.req || need_slot);
  a_ctx_read_back :
  assert property (@(posedge clk) disable iff (!rst_n) s1_valid |-> ctx_rvalid);

endmodule
