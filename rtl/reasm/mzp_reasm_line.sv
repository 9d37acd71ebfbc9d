// Line-format context engine

module mzp_reasm_line #(
    parameter int unsigned PATH = mzp_reasm_pkg::PATH_LINE,
    parameter int unsigned NUM_CTX = 256,
    parameter bit HAS_IH = 1'b0,
    parameter int unsigned IN_DEPTH = 4,
    parameter int unsigned POOL_DEPTH = 4,
    parameter int unsigned WR_DEPTH = 8,
    parameter int unsigned FIN_DEPTH = 8,
    parameter int unsigned RAM_ID_STATE = 0,
    parameter int unsigned RAM_ID_AUX = 1,
    localparam int unsigned AW = (NUM_CTX > 1) ? $clog2(NUM_CTX) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic run,
    input logic [mzp_pkg::TS_W-1:0] now,
    input logic [mzp_pkg::TS_W-1:0] timeout,

    // Beats
    input  logic                           in_valid,
    output logic                           in_ready,
    input  mzp_reasm_pkg::mzp_reasm_beat_t in_beat,

    // First-chunk pool
    output logic                    pool_want,
    output logic                    pool_refused,
    input  logic                    pool_req_sent,
    input  logic                    pool_rsp_valid,
    input  mzp_pkg::mzp_alloc_rsp_t pool_rsp,

    // Next-chunk requests and their results
    output logic                                                      areq_valid,
    input  logic                                                      areq_ready,
    output mzp_reasm_pkg::mzp_reasm_areq_t                            areq,
    input  logic                                                      slot_wr,
    input  logic                           [mzp_reasm_pkg::CTX_W-1:0] slot_wr_ctx,
    input  mzp_reasm_pkg::mzp_reasm_slot_t                            slot_wr_data,

    // Chunk writes, finished packets and releases
    output logic                                                     wr_valid,
    input  logic                                                     wr_ready,
    output mzp_reasm_pkg::mzp_reasm_wr_t                             wr,
    output logic                                                     wr_valid1,
    input  logic                                                     wr_ready1,
    output mzp_reasm_pkg::mzp_reasm_wr_t                             wr1,
    output logic                         [mzp_reasm_pkg::MARK_W-1:0] wr_popped,

    // Beat 0 of a committed packet, which follows the packet's writes
    input  logic                                                      beat0_push,
    input  mzp_reasm_pkg::mzp_reasm_wr_t                              beat0_wr,
    output logic                                                      beat0_room,
    output logic                                                      fin_valid,
    input  logic                                                      fin_ready,
    output mzp_reasm_pkg::mzp_reasm_fin_t                             fin,
    output logic                          [mzp_reasm_pkg::MARK_W-1:0] fin_head_mark,
    output logic                                                      rel_valid,
    input  logic                                                      rel_ready,
    output mzp_pkg::mzp_release_t                                     rel,

    // Failed writes
    input logic                          [1:0] err_valid,
    input mzp_reasm_pkg::mzp_reasm_tag_t       err_tag  [2],

    // Drop events, with the datagram bytes received
    output logic                                                         drop_valid,
    output mzp_reasm_pkg::mzp_reasm_reason_e                             drop_reason,
    output logic                             [mzp_reasm_pkg::DLEN_W-1:0] drop_bytes,

    // Time-out checks from the scan, and context activity for it
    input  logic                                      tmo_valid,
    input  logic                             [AW-1:0] tmo_ctx,
    output logic                                      tmo_done,
    output logic                                      shadow_wr,
    output logic                             [AW-1:0] shadow_ctx,
    output mzp_reasm_pkg::mzp_reasm_shadow_t          shadow,

    input  mzp_pkg::mzp_ram_ctl_t ram_ctl,
    output mzp_pkg::mzp_ram_err_t ram_err  [2],
    output logic                  init_done
);

  import mzp_pkg::*;
  import mzp_reasm_pkg::*;

  localparam int unsigned NUM_STG = 3;
  localparam int unsigned NUM_HDR = 9;
  localparam int unsigned SLOT_BITS = SLOT_BYTES * 8;
  localparam int unsigned FIFO_DEPTH = 4;
  localparam int unsigned FCW = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned WCW = $clog2(WR_DEPTH + 1);
  localparam int unsigned NCW = $clog2(FIN_DEPTH + 1);

  typedef struct packed {
    logic open;
    logic discard;
    logic [DLEN_W-1:0] dlen;
    logic [CLAIM_W-1:0] exp_len;
    mzp_chunk_t head;
    mzp_chunk_t cur;
    mzp_nchunk_t nchunks;
    logic req;
    logic toggle;
    logic [GEN_W-1:0] gen;
    logic [TS_W-1:0] timestamp;
    logic [TS_W-1:0] last_seen;
  } state_t;


  // ---------------------------------------------------------------------------
  // Input FIFO and issue stage

  logic issue;
  logic [AW-1:0] issue_ctx;
  logic stall;
  logic s1_done;
  logic s1_valid;
  logic s1_tmo;
  logic [AW-1:0] s1_ctx;
  mzp_reasm_beat_t s1_beat;

  mzp_reasm_line_in #(
      .NUM_CTX (NUM_CTX),
      .IN_DEPTH(IN_DEPTH)
  ) u_in (
      .clk      (clk),
      .rst_n    (rst_n),
      .run      (run),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_beat  (in_beat),
      .tmo_valid(tmo_valid),
      .tmo_ctx  (tmo_ctx),
      .tmo_done (tmo_done),
      .stall    (stall),
      .s1_done  (s1_done),
      .issue    (issue),
      .issue_ctx(issue_ctx),
      .s1_valid (s1_valid),
      .s1_tmo   (s1_tmo),
      .s1_ctx   (s1_ctx),
      .s1_beat  (s1_beat)
  );

  // ---------------------------------------------------------------------------
  // Context RAMs

  logic st_wr;
  state_t st_wdata;
  logic ctx_rvalid;
  state_t st_rdata;
  logic st_uncorr;
  mzp_reasm_slot_t slot_rdata;
  logic slot_uncorr;
  logic [NUM_STG-1:0] stg_wr;
  logic [NUM_STG-1:0][SLOT_BITS-1:0] stg_wdata;
  logic [NUM_STG-1:0][SLOT_BITS-1:0] stg_rdata;
  logic [NUM_STG-1:0] stg_uncorr;
  logic [NUM_HDR-1:0] hdr_wr;
  logic [NUM_HDR-1:0][SLOT_BITS-1:0] hdr_now;
  logic [NUM_HDR-1:0][SLOT_BITS-1:0] hdr_rdata;
  logic [NUM_HDR-1:0] hdr_uncorr;

  mzp_reasm_ctxram #(
      .state_t     (state_t),
      .NUM_CTX     (NUM_CTX),
      .NUM_STG     (NUM_STG),
      .NUM_HDR     (NUM_HDR),
      .HAS_BANK0   (HAS_IH),
      .RAM_ID_STATE(RAM_ID_STATE),
      .RAM_ID_AUX  (RAM_ID_AUX)
  ) u_ctx (
      .clk         (clk),
      .rst_n       (rst_n),
      .rd_en       (issue),
      .rd_ctx      (issue_ctx),
      .wr_ctx_valid(s1_valid),
      .wr_ctx      (s1_ctx),
      .st_wr       (st_wr),
      .st_wdata    (st_wdata),
      .stg_wr      (stg_wr),
      .stg_wdata   (stg_wdata),
      .hdr_wr      (hdr_wr),
      .hdr_wdata   (hdr_now),
      .slot_wr     (slot_wr),
      .slot_wr_ctx (slot_wr_ctx),
      .slot_wr_data(slot_wr_data),
      .rvalid      (ctx_rvalid),
      .st          (st_rdata),
      .st_uncorr   (st_uncorr),
      .slot        (slot_rdata),
      .slot_uncorr (slot_uncorr),
      .stg         (stg_rdata),
      .stg_uncorr  (stg_uncorr),
      .hdr         (hdr_rdata),
      .hdr_uncorr  (hdr_uncorr),
      .ram_ctl     (ram_ctl),
      .ram_err     (ram_err),
      .init_done   (init_done)
  );

  // ---------------------------------------------------------------------------
  // Output queues

  logic pool_pop;
  logic pool_out_valid;
  mzp_chunk_t pool_head;
  logic wr_push0;
  logic wr_push1;
  mzp_reasm_wr_t wr_data0;
  mzp_reasm_wr_t wr_data1;
  logic [WCW-1:0] wr_space;
  logic [MARK_W-1:0] wr_pushed;
  logic fin_push;
  mzp_reasm_fin_t fin_data;
  logic [MARK_W-1:0] fin_mark;
  logic [NCW-1:0] fin_space;
  logic rel_push;
  mzp_reasm_rel_t rel_data;
  logic [FCW-1:0] rel_space;
  logic areq_push;
  mzp_reasm_areq_t areq_data;
  logic [FCW-1:0] areq_space;

  mzp_reasm_outq #(
      .POOL_DEPTH(POOL_DEPTH),
      .WR_DEPTH  (WR_DEPTH),
      .FIN_DEPTH (FIN_DEPTH),
      .REQ_DEPTH (FIFO_DEPTH)
  ) u_outq (
      .clk           (clk),
      .rst_n         (rst_n),
      .run           (run),
      .pool_want     (pool_want),
      .pool_req_sent (pool_req_sent),
      .pool_rsp_valid(pool_rsp_valid),
      .pool_rsp      (pool_rsp),
      .pool_pop      (pool_pop),
      .pool_out_valid(pool_out_valid),
      .pool_head     (pool_head),
      .pool_refused  (pool_refused),
      .wr_push0      (wr_push0),
      .wr_data0      (wr_data0),
      .wr_push1      (wr_push1),
      .wr_data1      (wr_data1),
      .wr_push2      (beat0_push),
      .wr_data2      (beat0_wr),
      .wr_space      (wr_space),
      .wr_pushed     (wr_pushed),
      .wr_popped     (wr_popped),
      .wr_valid      (wr_valid),
      .wr_ready      (wr_ready),
      .wr            (wr),
      .wr_valid1     (wr_valid1),
      .wr_ready1     (wr_ready1),
      .wr1           (wr1),
      .fin_push0     (fin_push),
      .fin_data0     (fin_data),
      .fin_mark0     (fin_mark),
      .fin_push1     (1'b0),
      .fin_data1     (fin_data),
      .fin_mark1     (fin_mark),
      .fin_space     (fin_space),
      .fin_valid     (fin_valid),
      .fin_ready     (fin_ready),
      .fin           (fin),
      .fin_mark      (fin_head_mark),
      .err_valid     (err_valid),
      .err_tag       (err_tag),
      .rel_push      (rel_push),
      .rel_data      (rel_data),
      .rel_space     (rel_space),
      .rel_valid     (rel_valid),
      .rel_ready     (rel_ready),
      .rel           (rel),
      .areq_push     (areq_push),
      .areq_data     (areq_data),
      .areq_space    (areq_space),
      .areq_valid    (areq_valid),
      .areq_ready    (areq_ready),
      .areq          (areq)
  );

  // Leave room for the context stage's own two writes beside a beat 0
  assign beat0_room = (32'(wr_space) >= 3);

  // ---------------------------------------------------------------------------
  // Context stage


  state_t st;
  state_t st_next;
  mzp_reasm_beat_t beat;
  logic starting;
  logic [8:0] beat_index;
  logic [DLEN_W:0] dlen_new;
  logic [CLAIM_W-1:0] exp_len;
  logic hdr_bad;
  logic hdr_short;
  logic [3:0] version;
  logic [3:0] ihl;
  logic [CLAIM_W-1:0] ip_len;
  logic odd;
  logic [8:0] dram_beat0;
  logic [1:0] dram_beat1;
  logic want_wr0;
  logic want_wr1;
  logic new_chunk0;
  logic new_chunk1;
  logic need_slot;
  logic slot_ready;
  logic data_uncorr;
  mzp_reasm_reason_e reason;
  logic drop;
  logic done_pkt;
  logic need_pool;
  logic out_space_ok;
  logic [WCW-1:0] wr_need;
  logic tmo_expired;
  logic [NCHUNK_W-1:0] rel_nchunks;
  logic [NCHUNK_W-1:0] nchunks_after;
  logic [GEN_W-1:0] gen_cur;
  logic [HDR_BYTES*8-1:0] hdr_merged;
  logic [IH_BYTES*8-1:0] ih_now;
  mzp_reasm_tag_t tag_cur;
  logic werr_hit;
  mzp_chunk_t chunk0;
  mzp_chunk_t chunk1;
  logic [MEM_DATA_W-1:0] data0;
  logic [BEAT_BYTES_W-1:0] bytes0;
  logic want_areq;
  logic [CLAIM_W:0] need_bytes;

  assign st = st_rdata;
  assign beat = s1_beat;
  assign starting = !s1_tmo && !st.open && !st.discard;
  assign beat_index = starting ? 9'd0 : 9'(st.dlen >> 5);
  assign dlen_new = (starting ? '0 : (DLEN_W + 1)'(st.dlen)) + (DLEN_W + 1)'(beat.nbytes);
  assign odd = beat_index[0];
  assign gen_cur = starting ? st.gen + 1'b1 : st.gen;
  assign tag_cur = '{path: PATH_W'(PATH), ctx: CTX_W'(s1_ctx), gen: gen_cur};

  // Parse the length that the packet claims
  assign version = beat.data[7:4];
  assign ihl = beat.data[3:0];
  always_comb begin
    ip_len  = '0;
    hdr_bad = 1'b0;
    if (HAS_IH) begin
      ip_len = CLAIM_W'(beat.ih[LEN_W-1:0]);
    end else if (version == 4'd4) begin
      ip_len  = CLAIM_W'({beat.data[23:16], beat.data[31:24]});
      hdr_bad = (ihl < 4'd5);
    end else if (version == 4'd6) begin
      ip_len = CLAIM_W'({beat.data[39:32], beat.data[47:40]}) + CLAIM_W'(IPV6_HDR_BYTES);
    end else begin
      hdr_bad = 1'b1;
    end
  end
  assign exp_len = starting ? ip_len : st.exp_len;

  // Call a datagram that ends inside its fixed header truncated. Its length field may be cut
  // off or read as zero, which would otherwise count it as a length mismatch.
  assign hdr_short = !HAS_IH && starting && beat.last &&
      (dlen_new < (DLEN_W + 1)'((version == 4'd6) ? IPV6_HDR_BYTES : IPV4_HDR_BYTES));

  // Place the beat in DRAM beats: an odd beat completes DRAM beat (k-1)/2
  assign dram_beat0 = odd ? (beat_index - 9'd1) >> 1 : beat_index >> 1;
  assign dram_beat1 = dram_beat0[1:0] + 2'd1;
  assign want_wr0 = odd ? (beat_index >= 9'd3) : (beat.last && beat_index >= 9'd2);
  assign want_wr1 = odd && beat.last && (beat.nbytes > 6'd16);
  assign new_chunk0 = want_wr0 && (dram_beat0[1:0] == 2'd0);
  assign new_chunk1 = want_wr1 && (dram_beat1 == 2'd0);
  assign need_slot = !s1_tmo && (st.open || starting) && (new_chunk0 || new_chunk1);
  assign slot_ready = st.req && (slot_rdata.toggle != st.toggle);

  assign data_uncorr = (|stg_uncorr) || (|hdr_uncorr) || slot_uncorr;
  assign tmo_expired = (st.open || st.discard) && ((now - st.last_seen) >= timeout);

  // Pick the drop reason, first match wins
  always_comb begin
    reason = DROP_NONE;
    if (!s1_tmo && (st.open || starting)) begin
      if (beat.cut) reason = DROP_TIMEOUT;
      else if (beat.aborted) reason = DROP_ABORT;
      else if (starting && hdr_bad) reason = DROP_HDR;
      else if (hdr_short) reason = DROP_TRUNC;
      else if (dlen_new > (DLEN_W + 1)'(MAX_PKT_BYTES)) reason = DROP_OVERLEN;
      else if (CLAIM_W'(dlen_new) > exp_len) reason = DROP_MISMATCH;
      else if (beat.last && (CLAIM_W'(dlen_new) < exp_len)) reason = DROP_TRUNC;
      else if (data_uncorr) reason = DROP_ECC;
      else if (starting && !pool_out_valid && pool_refused) reason = DROP_NOBUF;
      else if (need_slot && slot_ready && !slot_rdata.ok) reason = DROP_NOBUF;
    end else if (s1_tmo && st.open && tmo_expired) begin
      reason = DROP_TIMEOUT;
    end
  end
  assign drop = (reason != DROP_NONE);

  // Chunks of the chain to release on a drop, with a linked chunk still in the slot
  assign rel_nchunks = (starting ? '0 : st.nchunks) +
      NCHUNK_W'(!starting && st.req && slot_ready && slot_rdata.ok);
  assign nchunks_after = st.nchunks + NCHUNK_W'(need_slot);

  assign need_pool = starting && !(beat.cut || beat.aborted || hdr_bad);
  // Only the writes this beat makes must fit
  assign wr_need = (!s1_tmo && (st.open || starting)) ? WCW'(want_wr0) + WCW'(want_wr1) : '0;
  assign out_space_ok = (wr_space >= wr_need) && (fin_space != '0) && (rel_space != '0) &&
      (areq_space != '0);

  // Stall and replay when something the beat needs is not there yet
  always_comb begin
    stall = 1'b0;
    if (s1_valid && !st_uncorr) begin
      if (!out_space_ok) stall = 1'b1;
      if (need_pool && !pool_out_valid && !pool_refused) stall = 1'b1;
      if (!s1_tmo && !drop && need_slot && !slot_ready) stall = 1'b1;
      if (drop && !starting && st.req && !slot_ready) stall = 1'b1;
    end
    if (s1_valid && st_uncorr && !out_space_ok) stall = 1'b1;
  end
  assign s1_done  = s1_valid && !stall;
  assign done_pkt = !s1_tmo && (st.open || starting) && beat.last && !drop;

  // Header bytes with this beat merged in
  always_comb begin
    hdr_now = hdr_rdata;
    if (HAS_IH && starting) hdr_now[0] = beat.ih;
    if (!s1_tmo && beat_index < 9'd4) begin
      hdr_now[1+2*beat_index[1:0]] = beat.data[SLOT_BITS-1:0];
      hdr_now[2+2*beat_index[1:0]] = beat.data[2*SLOT_BITS-1:SLOT_BITS];
    end
  end
  assign ih_now = hdr_now[0];

  // Clear header bytes past the datagram end
  always_comb begin
    for (int i = 0; i < HDR_BYTES; i++) begin
      hdr_merged[8*i+:8] = (17'(i) < 17'(dlen_new)) ? hdr_now[1+i/16][8*(i%16)+:8] : 8'h00;
    end
  end


  // Assemble the chunk writes
  assign chunk0 = new_chunk0 ? slot_rdata.chunk : st.cur;
  assign chunk1 = new_chunk1 ? slot_rdata.chunk : (new_chunk0 ? slot_rdata.chunk : st.cur);

  always_comb begin
    if (odd) begin
      data0  = {beat.data[SLOT_BITS-1:0], stg_rdata[2], stg_rdata[1], stg_rdata[0]};
      bytes0 = (beat.last && beat.nbytes < 6'd16) ? 7'd48 + 7'(beat.nbytes) : 7'(MEM_STRB_W);
    end else begin
      data0  = {{SLOT_BITS{1'b0}}, beat.data, stg_rdata[0]};
      bytes0 = 7'd16 + 7'(beat.nbytes);
    end
  end

  assign wr_data0 = '{
          wr: '{data: data0, nbytes: bytes0, beat: dram_beat0[1:0], chunk: chunk0},
          tag: tag_cur,
          beat0: 1'b0,
          slot: '0
      };
  assign wr_data1 = '{
          wr: '{
              data: MEM_DATA_W'(beat.data[LINE_DATA_W-1:SLOT_BITS]),
              nbytes: 7'(beat.nbytes) - 7'd16,
              beat: dram_beat1,
              chunk: chunk1
          },
          tag: tag_cur,
          beat0: 1'b0,
          slot: '0
      };

  // Request the next chunk while the packet still needs one. The second chunk is asked for
  // at the first write into the head, which spreads requests when many interfaces start at once.
  assign need_bytes = (CLAIM_W + 1)'(IH_BYTES) + (CLAIM_W + 1)'(exp_len);
  always_comb begin
    want_areq = 1'b0;
    if (!drop && !s1_tmo) begin
      if (!starting && !st.req && (st.nchunks == NCHUNK_W'(1)) && want_wr0 &&
          (dram_beat0 == 9'd1)) begin
        want_areq = need_bytes > (CLAIM_W + 1)'(CHUNK_BYTES);
      end else if (need_slot) begin
        want_areq = (32'(need_bytes) > 32'(nchunks_after) * CHUNK_BYTES) &&
            (32'(nchunks_after) < MAX_CHUNKS);
      end
    end
  end

  // Next state, queue pushes and RAM writes
  always_comb begin
    st_next = st;
    st_wr = 1'b0;
    wr_push0 = 1'b0;
    wr_push1 = 1'b0;
    fin_push = 1'b0;
    rel_push = 1'b0;
    areq_push = 1'b0;
    pool_pop = 1'b0;
    stg_wr = '0;
    hdr_wr = '0;
    shadow_wr = 1'b0;
    drop_valid = 1'b0;
    drop_reason = reason;
    drop_bytes = DLEN_W'(dlen_new);
    rel_data = '{head: st.head, nchunks: rel_nchunks, mark: wr_pushed};
    areq_data = '{ctx: CTX_W'(s1_ctx), toggle: 1'b0, prev: st.cur};
    fin_data = '0;
    for (int b = 0; b < NUM_STG; b++) stg_wdata[b] = '0;

    if (s1_done && st_uncorr) begin
      // An unreadable state word is dropped and its chain left as leaked. A time-out check that
      // finds one cannot tell whether a packet is still arriving, so the context discards up to
      // the next last beat, or until it times out again.
      st_wr = 1'b1;
      st_next = '0;
      st_next.discard = s1_tmo || !beat.last;
      st_next.last_seen = now;
      shadow_wr = 1'b1;
      drop_valid = 1'b1;
      drop_reason = DROP_ECC;
      drop_bytes = '0;
    end else if (s1_done && s1_tmo) begin
      drop_bytes = st.dlen;
      if (tmo_expired) begin
        st_wr = 1'b1;
        st_next.open = 1'b0;
        st_next.discard = 1'b0;
        st_next.req = 1'b0;
        if (st.req && slot_ready) st_next.toggle = !st.toggle;
        shadow_wr = 1'b1;
        if (st.open) begin
          drop_valid = 1'b1;
          rel_push   = (rel_nchunks != '0);
        end
      end
    end else if (s1_done) begin
      st_wr = 1'b1;
      shadow_wr = 1'b1;
      st_next.last_seen = now;
      if (st.discard) begin
        st_next.discard = !beat.last;
      end else if (drop) begin
        drop_valid = 1'b1;
        rel_push = (rel_nchunks != '0);
        st_next.open = 1'b0;
        st_next.discard = !beat.last;
        st_next.req = 1'b0;
        st_next.gen = gen_cur;
        if (!starting && st.req && slot_ready) st_next.toggle = !st.toggle;
      end else begin
        st_next.open = !beat.last;
        st_next.dlen = DLEN_W'(dlen_new);
        st_next.gen  = gen_cur;
        if (starting) begin
          pool_pop = 1'b1;
          st_next.exp_len = exp_len;
          st_next.head = pool_head;
          st_next.cur = pool_head;
          st_next.nchunks = NCHUNK_W'(1);
          st_next.req = 1'b0;
          st_next.timestamp = now;
          areq_data.prev = pool_head;
        end
        if (need_slot) begin
          st_next.cur = slot_rdata.chunk;
          st_next.nchunks = nchunks_after;
          st_next.toggle = !st.toggle;
          st_next.req = 1'b0;
          areq_data.prev = slot_rdata.chunk;
        end
        if (want_areq) begin
          areq_push = 1'b1;
          st_next.req = 1'b1;
          areq_data.toggle = !st_next.toggle;
        end
        wr_push0 = want_wr0;
        wr_push1 = want_wr1;

        // Stage the bytes of the DRAM beat still open
        if (odd) begin
          stg_wr[0] = 1'b1;
          stg_wdata[0] = beat.data[2*SLOT_BITS-1:SLOT_BITS];
        end else begin
          stg_wr[1] = 1'b1;
          stg_wr[2] = 1'b1;
          stg_wdata[1] = beat.data[SLOT_BITS-1:0];
          stg_wdata[2] = beat.data[2*SLOT_BITS-1:SLOT_BITS];
        end

        // Keep the first 128 datagram bytes
        if (beat_index < 9'd4) begin
          hdr_wr[1+2*beat_index[1:0]] = 1'b1;
          hdr_wr[2+2*beat_index[1:0]] = 1'b1;
        end
        if (HAS_IH && starting) hdr_wr[0] = 1'b1;

        if (beat.last) begin
          fin_push = 1'b1;
          fin_data = '{
              hdr: hdr_merged,
              ih_in: ih_now,
              tag: tag_cur,
              in_port: '0,
              len: DLEN_W'(dlen_new),
              timestamp: starting ? now : st.timestamp,
              head: starting ? pool_head : st.head,
              nchunks: starting ? NCHUNK_W'(1) : nchunks_after,
              failed: werr_hit
          };
        end
      end
    end
  end

  assign fin_mark = wr_pushed + MARK_W'(want_wr0) + MARK_W'(want_wr1);
  assign st_wdata = st_next;
  assign shadow = '{active: st_next.open || st_next.discard, last_seen: now};

  assign shadow_ctx = s1_ctx;

  // ---------------------------------------------------------------------------
  // Write-error flags of open packets, newest generation kept

  mzp_reasm_werr #(
      .PATH   (PATH),
      .NUM_CTX(NUM_CTX)
  ) u_werr (
      .clk        (clk),
      .rst_n      (rst_n),
      .err_valid  (err_valid),
      .err_tag    (err_tag),
      .check_valid(s1_done && !s1_tmo),
      .check_ctx  (s1_ctx),
      .check_gen  (gen_cur),
      .next_gen   (gen_cur),
      .hit        (werr_hit)
  );

  // Ignore context bits above the build's count
  if (AW < CTX_W) begin : g_ctx_high
    logic [CTX_W-AW-1:0] unused_ctx_high;
    assign unused_ctx_high = beat.ctx[CTX_W-1:AW] | slot_wr_ctx[CTX_W-1:AW];
  end

  // ---------------------------------------------------------------------------
  // Assertions

  a_ctx_read_back :
  assert property (@(posedge clk) disable iff (!rst_n) s1_valid |-> ctx_rvalid);
  a_beat_ctx :
  assert property (@(posedge clk) disable iff (!rst_n)
      s1_valid && !s1_tmo |-> AW'(beat.ctx) == s1_ctx);

  a_no_slot_left_at_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      s1_done && !st_uncorr && done_pkt |-> !st_next.req);
  a_chain_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      s1_done && st_wr |-> 32'(st_next.nchunks) <= MAX_CHUNKS);

endmodule
