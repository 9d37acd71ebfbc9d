// Buffer manager free list of one channel

module mzp_bufmgr_chan #(
    parameter mzp_pkg::mzp_cfg_t CFG = mzp_pkg::MZP_CFG_DEFAULT,
    parameter int unsigned CHAN = 0,
    parameter int unsigned RAM_ID = 0,
    localparam int unsigned CHUNK_W = mzp_pkg::CHUNK_W,
    localparam int unsigned FREE_W = mzp_pkg::CHUNK_W + 1,
    localparam int unsigned RING_BEATS = CFG.num_chunks / 64,
    localparam int unsigned BEAT_W = $clog2(RING_BEATS),
    localparam int unsigned CACHE_W = $clog2(CFG.free_cache_depth + 3),
    localparam int unsigned THRESH_W = (CACHE_W > 10) ? CACHE_W : 10
) (
    input logic clk,
    input logic rst_n,
    input logic run,
    input mzp_pkg::mzp_ram_ctl_t ram_ctl,
    output mzp_pkg::mzp_ram_err_t ram_err,
    output logic init_done,

    // Settings
    input logic [THRESH_W-1:0] fill_low,
    input logic [THRESH_W-1:0] spill_high,
    input logic [3:0] spill_retry,

    // Allocation
    output logic take_valid,
    input logic take,
    output mzp_pkg::mzp_chunk_t take_chunk,

    // Chunks returned by the chain walk
    input logic ret_valid,
    output logic ret_ready,
    input mzp_pkg::mzp_chunk_t ret_chunk,

    // Spill writes to the ring
    output logic spill_valid,
    input logic spill_ready,
    output logic [BEAT_W-1:0] spill_beat,
    output logic [mzp_pkg::MEM_DATA_W-1:0] spill_data,
    input logic spill_rsp_valid,
    input logic spill_rsp_err,

    // Fill reads from the ring
    output logic fill_valid,
    input logic fill_ready,
    output logic [BEAT_W-1:0] fill_beat,
    input logic fill_data_valid,
    input logic [mzp_pkg::MEM_DATA_W-1:0] fill_data,
    input logic fill_data_err,

    // Status and events
    output logic [FREE_W-1:0] free_count,
    output logic [CACHE_W-1:0] cached,
    output logic [FREE_W-1:0] ring_entries,
    output logic [BEAT_W:0] bad_beats,
    output logic leak_event,
    output logic [6:0] leak_amount,
    output logic spill_event,
    output logic fill_event,
    output logic wr_err_event,
    output logic rd_err_event
);

  import mzp_pkg::*;

  localparam int unsigned BATCH = MEM_DATA_W / CHUNK_W;
  localparam int unsigned BATCH_W = $clog2(BATCH + 1);
  localparam int unsigned FRESH_TOTAL = CFG.num_chunks / 2;
  localparam int unsigned FRESH_W = $clog2(FRESH_TOTAL + 1);

  typedef enum logic [1:0] {
    SPILL_IDLE,
    SPILL_GATHER,
    SPILL_SEND,
    SPILL_WAIT
  } spill_state_e;

  typedef enum logic [1:0] {
    FILL_IDLE,
    FILL_SEND,
    FILL_WAIT,
    FILL_UNPACK
  } fill_state_e;

  logic cache_in_valid;
  logic cache_in_ready;
  mzp_chunk_t cache_in_data;
  logic cache_out_valid;
  logic cache_out_ready;
  mzp_chunk_t cache_out_data;
  logic cache_out_err;
  logic [CACHE_W-1:0] cache_count;

  logic [FRESH_W-1:0] fresh_left;
  logic [FRESH_W-1:0] fresh_index;
  logic fresh_push;
  logic fill_push;

  spill_state_e spill_state;
  logic [BATCH_W-1:0] gather_left;
  logic [MEM_DATA_W-1:0] spill_buf;
  logic [3:0] spill_tries;
  logic gather_pop;

  fill_state_e fill_state;
  logic [MEM_DATA_W-1:0] fill_buf;
  logic [BATCH_W-1:0] unpack_left;

  logic [BEAT_W-1:0] ring_head;
  logic [BEAT_W-1:0] ring_tail;
  logic [BEAT_W:0] ring_beats;
  logic [RING_BEATS-1:0] bad;
  logic head_on_bad;
  logic tail_on_bad;
  logic ring_room;

  logic spill_ok;
  logic spill_fail;
  logic spill_abandon;
  logic fill_ok;
  logic fill_err;
  logic cache_drop;

  // Cache of free chunks
  mzp_fifo_ram #(
      .T     (mzp_chunk_t),
      .DEPTH (CFG.free_cache_depth),
      .RAM_ID(RAM_ID)
  ) u_cache (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cache_in_valid),
      .in_ready (cache_in_ready),
      .in_data  (cache_in_data),
      .out_valid(cache_out_valid),
      .out_ready(cache_out_ready),
      .out_data (cache_out_data),
      .out_err  (cache_out_err),
      .count    (cache_count),
      .ctl      (ram_ctl),
      .err      (ram_err),
      .init_done(init_done)
  );

  // Feed the cache: returns first, then fill data, then fresh chunks
  assign ret_ready = cache_in_ready;
  assign fill_push = !ret_valid && (fill_state == FILL_UNPACK) && cache_in_ready;
  assign fresh_push = !ret_valid && (fill_state != FILL_UNPACK) && run &&
      (fresh_left != '0) && (THRESH_W'(cache_count) < fill_low) && cache_in_ready;
  assign cache_in_valid = ret_valid || (fill_state == FILL_UNPACK) || fresh_push;

  always_comb begin
    cache_in_data = ret_chunk;
    if (!ret_valid && (fill_state == FILL_UNPACK)) begin
      cache_in_data = fill_buf[CHUNK_W-1:0];
    end else if (!ret_valid) begin
      cache_in_data = CHUNK_W'({fresh_index, 1'(CHAN)});
    end
  end

  // Hand out chunks, keeping back those a started spill still has to gather
  assign take_valid = cache_out_valid && !cache_out_err && run &&
      (32'(cache_count) > 32'(gather_left));
  assign take_chunk = cache_out_data;
  assign gather_pop = (spill_state == SPILL_GATHER) && cache_out_valid && !take;
  // A word that failed its check is dropped and counted as leaked
  assign cache_drop = cache_out_valid && cache_out_err;
  assign cache_out_ready = take || gather_pop || cache_drop;

  // Count fresh chunks
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_left  <= FRESH_W'(FRESH_TOTAL);
      fresh_index <= '0;
    end else if (fresh_push) begin
      fresh_left  <= fresh_left - 1'b1;
      fresh_index <= fresh_index + 1'b1;
    end
  end

  // Ring pointers skip bad beats one step per cycle
  assign head_on_bad = bad[ring_head] && (ring_beats != '0);
  assign tail_on_bad = bad[ring_tail] && (32'(bad_beats) < RING_BEATS);
  assign ring_room = (32'(ring_beats) + 32'(bad_beats) < RING_BEATS) && !tail_on_bad;

  assign spill_ok = (spill_state == SPILL_WAIT) && spill_rsp_valid && !spill_rsp_err;
  assign spill_fail = (spill_state == SPILL_WAIT) && spill_rsp_valid && spill_rsp_err;
  assign spill_abandon = spill_fail && (spill_tries >= spill_retry);
  assign fill_ok = (fill_state == FILL_WAIT) && fill_data_valid && !fill_data_err;
  assign fill_err = (fill_state == FILL_WAIT) && fill_data_valid && fill_data_err;

  // Spill a batch above the high threshold
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spill_state <= SPILL_IDLE;
      gather_left <= '0;
      spill_buf   <= '0;
      spill_tries <= '0;
    end else begin
      case (spill_state)
        SPILL_IDLE: begin
          if (run && (THRESH_W'(cache_count) > spill_high) && ring_room) begin
            spill_state <= SPILL_GATHER;
            gather_left <= BATCH_W'(BATCH);
            spill_tries <= '0;
          end
        end
        SPILL_GATHER: begin
          if (gather_pop) begin
            spill_buf   <= {cache_out_data, spill_buf[MEM_DATA_W-1:CHUNK_W]};
            gather_left <= gather_left - 1'b1;
            if (gather_left == BATCH_W'(1)) spill_state <= SPILL_SEND;
          end
        end
        SPILL_SEND: begin
          if (spill_ready) spill_state <= SPILL_WAIT;
        end
        SPILL_WAIT: begin
          if (spill_ok || spill_abandon) begin
            spill_state <= SPILL_IDLE;
          end else if (spill_fail) begin
            spill_state <= SPILL_SEND;
            spill_tries <= spill_tries + 1'b1;
          end
        end
        default: spill_state <= SPILL_IDLE;
      endcase
    end
  end

  assign spill_valid = (spill_state == SPILL_SEND);
  assign spill_beat  = ring_tail;
  assign spill_data  = spill_buf;

  // Fill a batch below the low threshold once the fresh chunks are gone
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_state  <= FILL_IDLE;
      fill_buf    <= '0;
      unpack_left <= '0;
    end else begin
      case (fill_state)
        FILL_IDLE: begin
          if (run && (fresh_left == '0) && (THRESH_W'(cache_count) < fill_low) && (ring_beats != '0) &&
              !head_on_bad) begin
            fill_state <= FILL_SEND;
          end
        end
        FILL_SEND: begin
          if (fill_ready) fill_state <= FILL_WAIT;
        end
        FILL_WAIT: begin
          if (fill_ok) begin
            fill_state  <= FILL_UNPACK;
            fill_buf    <= fill_data;
            unpack_left <= BATCH_W'(BATCH);
          end else if (fill_err) begin
            fill_state <= FILL_IDLE;
          end
        end
        FILL_UNPACK: begin
          if (fill_push) begin
            fill_buf    <= fill_buf >> CHUNK_W;
            unpack_left <= unpack_left - 1'b1;
            if (unpack_left == BATCH_W'(1)) fill_state <= FILL_IDLE;
          end
        end
        default: fill_state <= FILL_IDLE;
      endcase
    end
  end

  assign fill_valid = (fill_state == FILL_SEND);
  assign fill_beat  = ring_head;

  // Ring head, tail and bad beats
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_head  <= '0;
      ring_tail  <= '0;
      ring_beats <= '0;
      bad        <= '0;
      bad_beats  <= '0;
    end else begin
      if (spill_ok || spill_abandon || (tail_on_bad && (spill_state == SPILL_IDLE))) begin
        ring_tail <= (32'(ring_tail) == RING_BEATS - 1) ? '0 : ring_tail + 1'b1;
      end
      if (spill_abandon) begin
        bad[ring_tail] <= 1'b1;
        bad_beats <= bad_beats + 1'b1;
      end
      // A beat is given back only when its fill has returned
      if (fill_ok || fill_err || (head_on_bad && (fill_state == FILL_IDLE))) begin
        ring_head <= (32'(ring_head) == RING_BEATS - 1) ? '0 : ring_head + 1'b1;
      end
      ring_beats <= ring_beats + (BEAT_W + 1)'(spill_ok) - (BEAT_W + 1)'(fill_ok || fill_err);
    end
  end

  // Free chunks of this channel
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_count <= FREE_W'(FRESH_TOTAL);
    end else begin
      free_count <= free_count
          + FREE_W'(ret_valid && ret_ready)
          - FREE_W'(take)
          - FREE_W'(cache_drop)
          - (spill_abandon ? FREE_W'(BATCH) : '0)
          - (fill_err ? FREE_W'(BATCH) : '0);
    end
  end

  assign cached = cache_count;
  assign ring_entries = FREE_W'(ring_beats) << $clog2(BATCH);
  assign leak_event = spill_abandon || fill_err || cache_drop;
  // Count a given-up spill and a failed fill of the same cycle as two batches
  assign leak_amount = (spill_abandon ? 7'(BATCH) : 7'd0) + (fill_err ? 7'(BATCH) : 7'd0)
      + 7'(cache_drop);
  assign spill_event = spill_ok;
  assign fill_event = fill_ok;
  assign wr_err_event = spill_fail;
  assign rd_err_event = fill_err;

  // Assertions
  a_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> take_valid);
  a_spill_stable :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      spill_valid && !spill_ready
  ) |-> spill_valid && $stable(
      spill_beat
  ) && $stable(
      spill_data
  ));
  a_fill_stable :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      fill_valid && !fill_ready
  ) |-> fill_valid && $stable(
      fill_beat
  ));
  a_spill_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      spill_rsp_valid |-> spill_state == SPILL_WAIT);
  a_fill_data_expected :
  assert property (@(posedge clk) disable iff (!rst_n) fill_data_valid |-> fill_state == FILL_WAIT);
  a_fill_reads_full_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_valid |-> ring_beats != '0 && !bad[ring_head]);
  a_spill_into_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      spill_valid |-> 32'(ring_beats) + 32'(bad_beats) < RING_BEATS && !bad[ring_tail]);
  a_free_matches_parts :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(free_count) == 32'(fresh_left) + 32'(cache_count) + 32'(ring_beats) * BATCH
          + ((spill_state == SPILL_GATHER) ? BATCH - 32'(gather_left) : 0)
          + ((spill_state == SPILL_SEND || spill_state == SPILL_WAIT) ? BATCH : 0)
          + ((fill_state == FILL_UNPACK) ? 32'(unpack_left) : 0));
  a_chunk_on_channel :
  assert property (@(posedge clk) disable iff (!rst_n) ret_valid |-> ret_chunk[0] == 1'(CHAN));

endmodule
