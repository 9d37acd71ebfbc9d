// Buffer manager channel chunk ownership check

module mzp_bufmgr_chan_check #(
    parameter int unsigned NUM_CHUNKS = 128,
    parameter int unsigned CACHE_DEPTH = 4,
    parameter int unsigned CHAN = 0,
    localparam mzp_pkg::mzp_cfg_t CFG = chan_cfg(NUM_CHUNKS, CACHE_DEPTH),
    localparam int unsigned CHUNK_W = mzp_pkg::CHUNK_W,
    localparam int unsigned FREE_W = mzp_pkg::CHUNK_W + 1,
    localparam int unsigned RING_BEATS = NUM_CHUNKS / 64,
    localparam int unsigned BEAT_W = $clog2(RING_BEATS),
    localparam int unsigned CACHE_W = $clog2(CACHE_DEPTH + 3),
    localparam int unsigned THRESH_W = (CACHE_W > 10) ? CACHE_W : 10,
    localparam int unsigned BATCH = mzp_pkg::MEM_DATA_W / CHUNK_W,
    localparam int unsigned POS_W = $clog2(BATCH),
    localparam int unsigned FRESH_TOTAL = NUM_CHUNKS / 2
) (
    input logic clk,
    input logic rst_n,
    input logic [CHUNK_W-1:0] sym,
    input logic take,
    input logic ret_valid,
    input logic [CHUNK_W-1:0] ret_chunk,
    input logic spill_ready,
    input logic spill_rsp_valid,
    input logic spill_rsp_err,
    input logic fill_ready,
    input logic fill_data_valid,
    input logic [mzp_pkg::MEM_DATA_W-1:0] fill_data,
    input logic fill_data_err,
    input logic [THRESH_W-1:0] fill_low,
    input logic [THRESH_W-1:0] spill_high,
    input logic [3:0] spill_retry
);

  import mzp_pkg::*;

  function automatic mzp_cfg_t chan_cfg(int unsigned chunks, int unsigned depth);
    mzp_cfg_t cfg;
    cfg = MZP_CFG_DEFAULT;
    cfg.num_chunks = chunks;
    cfg.free_cache_depth = depth;
    return cfg;
  endfunction

  typedef enum logic [2:0] {
    AT_INSIDE,
    AT_OUT,
    AT_SPILL,
    AT_RING,
    AT_LEAKED
  } where_e;

  mzp_ram_ctl_t ram_ctl;
  mzp_ram_err_t ram_err;
  logic init_done;
  logic run;
  logic take_valid;
  mzp_chunk_t take_chunk;
  logic ret_ready;
  logic spill_valid;
  logic [BEAT_W-1:0] spill_beat;
  logic [MEM_DATA_W-1:0] spill_data;
  logic fill_valid;
  logic [BEAT_W-1:0] fill_beat;
  logic [FREE_W-1:0] free_count;
  logic [CACHE_W-1:0] cached;
  logic [FREE_W-1:0] ring_entries;
  logic [BEAT_W:0] bad_beats;
  logic leak_event;
  logic [6:0] leak_amount;
  logic spill_event;
  logic fill_event;
  logic wr_err_event;
  logic rd_err_event;

  logic started = 1'b0;
  logic in_reset_q;
  where_e where;
  logic [BEAT_W-1:0] where_beat;
  logic [RING_BEATS-1:0] mem_has;
  logic [POS_W-1:0] mem_pos[RING_BEATS];
  logic wr_pending;
  logic rd_pending;
  logic [BEAT_W-1:0] rd_beat;
  logic [3:0] tries;
  logic [FREE_W-1:0] out_count;
  logic [FREE_W:0] leaked;
  logic [CHUNK_W-1:0] sym_q;
  logic [THRESH_W-1:0] fill_low_q;
  logic [THRESH_W-1:0] spill_high_q;
  logic [3:0] spill_retry_q;

  logic spill_fire;
  logic fill_fire;
  logic ret_fire;
  logic take_sym;
  logic ret_sym;
  logic [POS_W:0] spill_hits;
  logic [POS_W-1:0] spill_pos;
  logic [POS_W:0] fill_hits;
  logic spill_done_ok;
  logic spill_abandoned;
  logic fill_done_ok;
  logic fill_failed;

  always_comb begin
    ram_ctl = '0;
    ram_ctl.init_start = rst_n && in_reset_q;
  end

  mzp_bufmgr_chan #(
      .CFG   (CFG),
      .CHAN  (CHAN),
      .RAM_ID(3)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .run            (run),
      .ram_ctl        (ram_ctl),
      .ram_err        (ram_err),
      .init_done      (init_done),
      .fill_low       (fill_low),
      .spill_high     (spill_high),
      .spill_retry    (spill_retry),
      .take_valid     (take_valid),
      .take           (take),
      .take_chunk     (take_chunk),
      .ret_valid      (ret_valid),
      .ret_ready      (ret_ready),
      .ret_chunk      (ret_chunk),
      .spill_valid    (spill_valid),
      .spill_ready    (spill_ready),
      .spill_beat     (spill_beat),
      .spill_data     (spill_data),
      .spill_rsp_valid(spill_rsp_valid),
      .spill_rsp_err  (spill_rsp_err),
      .fill_valid     (fill_valid),
      .fill_ready     (fill_ready),
      .fill_beat      (fill_beat),
      .fill_data_valid(fill_data_valid),
      .fill_data      (fill_data),
      .fill_data_err  (fill_data_err),
      .free_count     (free_count),
      .cached         (cached),
      .ring_entries   (ring_entries),
      .bad_beats      (bad_beats),
      .leak_event     (leak_event),
      .leak_amount    (leak_amount),
      .spill_event    (spill_event),
      .fill_event     (fill_event),
      .wr_err_event   (wr_err_event),
      .rd_err_event   (rd_err_event)
  );

  // Find the tracked chunk in the beats that cross the ring port
  always_comb begin
    spill_hits = '0;
    spill_pos = '0;
    fill_hits = '0;
    for (int unsigned k = 0; k < BATCH; k++) begin
      if (spill_data[k*CHUNK_W+:CHUNK_W] == sym) begin
        spill_hits += 1'b1;
        spill_pos = POS_W'(k);
      end
      if (fill_data[k*CHUNK_W+:CHUNK_W] == sym) fill_hits += 1'b1;
    end
  end

  assign spill_fire = spill_valid && spill_ready;
  assign fill_fire = fill_valid && fill_ready;
  assign ret_fire = ret_valid && ret_ready;
  assign take_sym = take && (take_chunk == sym);
  assign ret_sym = ret_fire && (ret_chunk == sym);

  // Apply the retry rule of the specification to each spill response
  assign spill_done_ok = spill_rsp_valid && !spill_rsp_err;
  assign spill_abandoned = spill_rsp_valid && spill_rsp_err && (tries >= spill_retry);
  assign fill_done_ok = fill_data_valid && !fill_data_err;
  assign fill_failed = fill_data_valid && fill_data_err;

  // Track the chunk, the ring contents that concern it, and the chunks out and leaked
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_reset_q <= 1'b1;
      run <= 1'b0;
      where <= AT_INSIDE;
      where_beat <= '0;
      mem_has <= '0;
      for (int unsigned b = 0; b < RING_BEATS; b++) mem_pos[b] <= '0;
      wr_pending <= 1'b0;
      rd_pending <= 1'b0;
      rd_beat <= '0;
      tries <= '0;
      out_count <= '0;
      leaked <= '0;
    end else begin
      in_reset_q <= 1'b0;
      run <= init_done;
      out_count <= out_count + FREE_W'(take) - FREE_W'(ret_fire);
      leaked <= leaked + ((spill_abandoned) ? (FREE_W + 1)'(BATCH) : '0) +
          ((fill_failed) ? (FREE_W + 1)'(BATCH) : '0);
      if (spill_fire) begin
        wr_pending <= 1'b1;
        mem_has[spill_beat] <= (spill_hits != '0);
        mem_pos[spill_beat] <= spill_pos;
      end
      if (spill_rsp_valid) begin
        wr_pending <= 1'b0;
        tries <= (spill_done_ok || spill_abandoned) ? '0 : tries + 1'b1;
      end
      if (fill_fire) begin
        rd_pending <= 1'b1;
        rd_beat <= fill_beat;
      end
      if (fill_data_valid) rd_pending <= 1'b0;

      if (take_sym) where <= AT_OUT;
      if (ret_sym) where <= AT_INSIDE;
      if (spill_fire && (spill_hits != '0)) begin
        where <= AT_SPILL;
        where_beat <= spill_beat;
      end
      if (spill_done_ok && (where == AT_SPILL)) where <= AT_RING;
      if (spill_abandoned && (where == AT_SPILL)) where <= AT_LEAKED;
      if (fill_data_valid && (fill_hits != '0)) where <= fill_data_err ? AT_LEAKED : AT_INSIDE;
    end
  end

  always_ff @(posedge clk) begin
    started <= 1'b1;
    sym_q <= sym;
    fill_low_q <= fill_low;
    spill_high_q <= spill_high;
    spill_retry_q <= spill_retry;
  end

  // Environment: a chunk of this channel, returns of chunks out only, and a ring that answers
  // each access once and returns the tracked chunk where it was written. The thresholds are left
  // free, because ownership must hold for any of them, and a low spill threshold in a small cache
  // reaches spills and fills within few cycles.
`ifdef FORMAL
  always_comb begin
    if (!started) assume (!rst_n);
    if (started) assume (sym == sym_q);
    assume (sym[0] == 1'(CHAN));
    assume (32'(sym) < NUM_CHUNKS);
    assume (fill_low != '0);
    assume (!take || take_valid);
    assume (!ret_valid || (out_count != '0));
    assume (!ret_valid || (ret_chunk[0] == 1'(CHAN)));
    assume (!ret_valid || (32'(ret_chunk) < NUM_CHUNKS));
    assume (!ret_valid || (ret_chunk != sym) || (where == AT_OUT));
    assume (!spill_rsp_valid || wr_pending);
    assume (!fill_data_valid || rd_pending);
    assume (!fill_data_valid || (fill_hits == POS_W'(mem_has[rd_beat])));
    assume (!fill_data_valid || !mem_has[rd_beat] ||
            (fill_data[32'(mem_pos[rd_beat])*CHUNK_W+:CHUNK_W] == sym));
    if (started) begin
      assume (fill_low == fill_low_q);
      assume (spill_high == spill_high_q);
      assume (spill_retry == spill_retry_q);
    end
  end
`endif

  // Properties, in the one-expression form the proof tools take
  p_take_free :
  assert property (@(posedge clk) !(started && rst_n && take_sym) || (where == AT_INSIDE));
  p_spill_free :
  assert property (@(posedge clk) !(started && rst_n && spill_fire && (spill_hits != '0)) ||
      (where == AT_INSIDE) || ((where == AT_SPILL) && (where_beat == spill_beat)));
  p_spill_once :
  assert property (@(posedge clk) !(started && rst_n && spill_fire) || (spill_hits <= 1));
  p_retry_same :
  assert property (@(posedge clk) !(started && rst_n && spill_fire && (where == AT_SPILL)) ||
      (spill_hits != '0));
  p_fill_owned :
  assert property (@(posedge clk) !(started && rst_n && fill_data_valid && (fill_hits != '0)) ||
      ((where == AT_RING) && (where_beat == rd_beat)));
  p_free_count :
  assert property (@(posedge clk) !(started && rst_n) ||
      ((FREE_W + 1)'(free_count) + (FREE_W + 1)'(out_count) + leaked ==
          (FREE_W + 1)'(FRESH_TOTAL)));

  // The same properties as implications, for the simulator
`ifndef FORMAL
  a_take_free :
  assert property (@(posedge clk) disable iff (!rst_n) take_sym |-> where == AT_INSIDE);
  a_spill_free :
  assert property (@(posedge clk) disable iff (!rst_n) spill_fire && (spill_hits != '0) |->
      (where == AT_INSIDE) || ((where == AT_SPILL) && (where_beat == spill_beat)));
  a_spill_once :
  assert property (@(posedge clk) disable iff (!rst_n) spill_fire |-> spill_hits <= 1);
  a_retry_same :
  assert property (@(posedge clk) disable iff (!rst_n) spill_fire && (where == AT_SPILL) |->
      spill_hits != '0);
  a_fill_owned :
  assert property (@(posedge clk) disable iff (!rst_n) fill_data_valid && (fill_hits != '0) |->
      (where == AT_RING) && (where_beat == rd_beat));
  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      (FREE_W + 1)'(free_count) + (FREE_W + 1)'(out_count) + leaked ==
          (FREE_W + 1)'(FRESH_TOTAL));
`endif

endmodule
