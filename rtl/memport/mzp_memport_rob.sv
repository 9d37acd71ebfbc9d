// Memory port reorder buffer

module mzp_memport_rob #(
    parameter mzp_pkg::mzp_cfg_t CFG = mzp_pkg::MZP_CFG_DEFAULT,
    parameter int unsigned RAM_ID_BASE = mzp_pkg::RAMID_MEMPORT_BASE,
    parameter int unsigned OUT_DEPTH = 3,
    parameter int unsigned STAGE_DEPTH = 3,
    localparam int unsigned NUM_STREAMS = mzp_pkg::NUM_RD_SRC,
    localparam int unsigned NUM_CHANNELS = 2,
    localparam int unsigned NUM_BANKS = 2,
    localparam int unsigned NUM_SLOTS = CFG.rob_beats,
    localparam int unsigned SLOT_W = $clog2(NUM_SLOTS),
    localparam int unsigned SHARE_W = SLOT_W + 1,
    localparam int unsigned DATA_W = mzp_pkg::MEM_DATA_W
) (
    input logic clk,
    input logic rst_n,
    input mzp_pkg::mzp_ram_ctl_t ram_ctl,
    output mzp_pkg::mzp_ram_err_t ram_err[NUM_BANKS],
    output logic init_done,

    // Shares in beats, taken over while the buffer is empty
    input  logic [NUM_STREAMS-1:0][SHARE_W-1:0] share,
    output logic                                share_pending,
    output logic                                share_bad,
    output logic [NUM_STREAMS-1:0][ SLOT_W-1:0] region_first,
    output logic [NUM_STREAMS-1:0][ SLOT_W-1:0] region_last,

    // Landing space of the next request of each stream
    input  logic [NUM_STREAMS-1:0][       1:0] request_len,
    output logic [NUM_STREAMS-1:0]             land_ok,
    output logic [NUM_STREAMS-1:0][SLOT_W-1:0] land_slot,

    // Reservations, at most one per channel and one per stream
    input logic [NUM_CHANNELS-1:0]      reserve_valid,
    input logic [NUM_CHANNELS-1:0][1:0] reserve_stream,
    input logic [NUM_CHANNELS-1:0][1:0] reserve_len,

    // Returned beats, one per channel, taken while beat_ready was high a cycle earlier
    output logic [NUM_CHANNELS-1:0]             beat_ready,
    input  logic [NUM_CHANNELS-1:0]             beat_valid,
    input  logic [NUM_CHANNELS-1:0][SLOT_W-1:0] beat_slot,
    input  logic [NUM_CHANNELS-1:0][DATA_W-1:0] beat_data,
    input  logic [NUM_CHANNELS-1:0]             beat_err,

    // Stream outputs in request order
    output logic [NUM_STREAMS-1:0]             out_valid,
    input  logic [NUM_STREAMS-1:0]             out_ready,
    output logic [NUM_STREAMS-1:0][DATA_W-1:0] out_data,
    output logic [NUM_STREAMS-1:0]             out_err,
    output logic [NUM_STREAMS-1:0]             out_last
);

  import mzp_pkg::*;

  localparam int unsigned BANK_SLOTS = NUM_SLOTS / NUM_BANKS;
  localparam int unsigned OUT_CW = $clog2(OUT_DEPTH + 1);
  localparam int unsigned STAGE_CW = $clog2(STAGE_DEPTH + 1);
  localparam int unsigned NUM_STAGED = NUM_CHANNELS * STAGE_DEPTH;
  localparam int unsigned STAGED_W = $clog2(NUM_STAGED);

  typedef struct packed {
    logic last;
    logic err;
    logic [DATA_W-1:0] data;
  } out_beat_t;

  // Active regions
  logic [NUM_STREAMS-1:0][SHARE_W-1:0] quota_q;
  logic [NUM_STREAMS-1:0][SHARE_W-1:0] quota_new;
  logic [SHARE_W+1:0] quota_sum;
  logic [NUM_STREAMS-1:0][SLOT_W-1:0] first_q;
  logic [NUM_STREAMS-1:0][SLOT_W-1:0] last_q;
  logic [NUM_STREAMS-1:0][SLOT_W-1:0] first_new;
  logic [NUM_STREAMS-1:0][SLOT_W-1:0] last_new;
  logic [SLOT_W-1:0] region_end;
  logic buffer_idle;
  logic apply_share;

  // Reservation state per stream
  logic [NUM_STREAMS-1:0][SHARE_W-1:0] used_q;
  logic [NUM_STREAMS-1:0][SLOT_W-1:0] tail_q;
  logic [NUM_STREAMS-1:0][SLOT_W-1:0] head_q;
  logic [NUM_SLOTS-1:0] filled_q;
  logic [NUM_SLOTS-1:0] last_beat_q;
  logic [NUM_STREAMS-1:0] reserve_hit;
  logic [NUM_STREAMS-1:0][1:0] reserve_hit_len;
  logic [NUM_STREAMS-1:0][SLOT_W-1:0] reserve_last_slot;

  // Write staging per channel, drained in any order
  logic [NUM_STAGED-1:0] staged_valid_q;
  logic [NUM_STAGED-1:0][SLOT_W-1:0] staged_slot_q;
  logic [NUM_STAGED-1:0][DATA_W:0] staged_word_q;
  logic [NUM_CHANNELS-1:0][STAGE_CW-1:0] staged_count;
  logic [NUM_CHANNELS-1:0] stage_put;
  logic [NUM_CHANNELS-1:0][STAGED_W-1:0] stage_put_index;
  logic [NUM_BANKS-1:0] bank_write;
  logic [NUM_BANKS-1:0][STAGED_W-1:0] bank_write_index;
  logic [NUM_BANKS-1:0] write_rr_q;
  logic [NUM_BANKS-1:0][SLOT_W-1:0] write_slot;
  logic [NUM_BANKS-1:0][DATA_W:0] write_word;

  // Pop path
  logic [NUM_STREAMS-1:0] want;
  logic [NUM_STREAMS-1:0] inflight_q;
  logic [NUM_BANKS-1:0][1:0] pop_rr_q;
  logic [NUM_BANKS-1:0][NUM_STREAMS-1:0] grant;
  logic [NUM_BANKS-1:0] pop_bank;
  logic [NUM_BANKS-1:0][SLOT_W-1:0] pop_slot;
  logic [NUM_BANKS-1:0][1:0] pop_stream;
  logic [NUM_BANKS-1:0][1:0] pop_stream_q;
  logic [NUM_BANKS-1:0] pop_last_q;

  // RAM read side
  logic [NUM_BANKS-1:0] ram_rvalid;
  logic [NUM_BANKS-1:0][DATA_W:0] ram_rdata;
  logic [NUM_BANKS-1:0] ram_corr;
  logic [NUM_BANKS-1:0] ram_uncorr;
  logic [NUM_BANKS-1:0] bank_init_done;

  // Output buffers
  logic [NUM_STREAMS-1:0] out_push;
  out_beat_t out_in[NUM_STREAMS];
  logic [NUM_STREAMS-1:0] out_in_ready;
  out_beat_t out_head[NUM_STREAMS];
  logic [OUT_CW-1:0] out_count[NUM_STREAMS];
  logic [NUM_STREAMS-1:0] out_take;

  // Lay out the regions from the share registers, rounded down to even sizes
  always_comb begin
    quota_sum  = '0;
    region_end = '0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      quota_new[s] = {share[s][SHARE_W-1:1], 1'b0};
      quota_sum = quota_sum + (SHARE_W + 2)'(quota_new[s]);
      first_new[s] = region_end;
      region_end = region_end + SLOT_W'(quota_new[s]);
      last_new[s] = region_end - 1'b1;
    end
    share_bad = (quota_sum > (SHARE_W + 2)'(NUM_SLOTS));
    share_pending = (quota_new != quota_q);
  end

  always_comb begin
    buffer_idle = (inflight_q == '0);
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (used_q[s] != '0) buffer_idle = 1'b0;
    end
  end

  assign apply_share = share_pending && !share_bad && buffer_idle && (reserve_valid == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quota_q <= '0;
      first_q <= '0;
      last_q  <= '0;
    end else if (apply_share) begin
      quota_q <= quota_new;
      first_q <= first_new;
      last_q  <= last_new;
    end
  end

  assign region_first = first_q;
  assign region_last  = last_q;

  // Advance a slot inside its region, wrapping at the region's end
  function automatic logic [SLOT_W-1:0] step_slot(logic [SLOT_W-1:0] slot, logic [2:0] amount,
                                                  logic [SLOT_W-1:0] first,
                                                  logic [SLOT_W-1:0] last);
    logic [SLOT_W:0] next;
    next = (SLOT_W + 1)'(slot) + (SLOT_W + 1)'(amount);
    if (next > (SLOT_W + 1)'(last)) begin
      next = next - (SLOT_W + 1)'(last) + (SLOT_W + 1)'(first) - 1'b1;
    end
    return SLOT_W'(next);
  endfunction

  // Check landing space of each stream's next request
  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      land_ok[s] = (SHARE_W + 1)'(used_q[s]) + (SHARE_W + 1)'(request_len[s]) + 1'b1 <=
          (SHARE_W + 1)'(quota_q[s]);
      land_slot[s] = tail_q[s];
    end
  end

  // Find the reservation of each stream this cycle
  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      reserve_hit[s] = 1'b0;
      reserve_hit_len[s] = '0;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (reserve_valid[c] && reserve_stream[c] == 2'(s)) begin
          reserve_hit[s] = 1'b1;
          reserve_hit_len[s] = reserve_len[c];
        end
      end
      reserve_last_slot[s] = step_slot(tail_q[s], 3'(reserve_hit_len[s]), first_q[s], last_q[s]);
    end
  end

  // Stage returned beats in a free entry of their channel
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      staged_count[c] = '0;
      stage_put[c] = 1'b0;
      stage_put_index[c] = '0;
      for (int e = STAGE_DEPTH - 1; e >= 0; e--) begin
        if (!staged_valid_q[c*STAGE_DEPTH+e]) begin
          stage_put[c] = beat_valid[c];
          stage_put_index[c] = STAGED_W'(c * STAGE_DEPTH + e);
        end
      end
      for (int e = 0; e < STAGE_DEPTH; e++) begin
        staged_count[c] = staged_count[c] + STAGE_CW'(staged_valid_q[c*STAGE_DEPTH+e]);
      end
      // Room for the beat in the return register and the one that R may deliver now
      beat_ready[c] = (32'(staged_count[c]) + 32'(beat_valid[c])) < STAGE_DEPTH;
    end
  end

  // Write one staged beat per bank, alternating which channel is searched first
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_write[b] = 1'b0;
      bank_write_index[b] = '0;
      for (int k = NUM_STAGED - 1; k >= 0; k--) begin
        automatic int unsigned e = write_rr_q[b] ? (k + STAGE_DEPTH) % NUM_STAGED : k;
        if (staged_valid_q[e] && staged_slot_q[e][0] == 1'(b)) begin
          bank_write[b] = 1'b1;
          bank_write_index[b] = STAGED_W'(e);
        end
      end
    end
  end

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      write_slot[b] = '0;
      write_word[b] = '0;
      for (int e = 0; e < NUM_STAGED; e++) begin
        if (bank_write_index[b] == STAGED_W'(e)) begin
          write_slot[b] = staged_slot_q[e];
          write_word[b] = staged_word_q[e];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staged_valid_q <= '0;
      write_rr_q <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (bank_write[b]) begin
          staged_valid_q[bank_write_index[b]] <= 1'b0;
          write_rr_q[b] <= !write_rr_q[b];
        end
      end
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (stage_put[c]) staged_valid_q[stage_put_index[c]] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (stage_put[c]) begin
        staged_slot_q[stage_put_index[c]] <= beat_slot[c];
        staged_word_q[stage_put_index[c]] <= {beat_err[c], beat_data[c]};
      end
    end
  end

  // Each stream asks the bank of its head slot once that beat has landed
  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      want[s] = filled_q[head_q[s]] && (used_q[s] != '0) &&
          (OUT_CW'(inflight_q[s]) + out_count[s] < OUT_CW'(OUT_DEPTH));
    end
  end

  // Grant each bank's read port round robin among the streams
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      grant[b] = '0;
      pop_stream[b] = '0;
      pop_slot[b] = '0;
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (grant[b] == '0 && want[s] && head_q[s][0] == 1'(b) && 2'(s) >= pop_rr_q[b]) begin
          grant[b][s] = 1'b1;
        end
      end
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (grant[b] == '0 && want[s] && head_q[s][0] == 1'(b)) grant[b][s] = 1'b1;
      end
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (grant[b][s]) begin
          pop_stream[b] = 2'(s);
          pop_slot[b]   = head_q[s];
        end
      end
      pop_bank[b] = (grant[b] != '0);
    end
  end

  // Update reservations, pointers and landed beats
  assign out_take = out_valid & out_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q <= '0;
      tail_q <= '0;
      head_q <= '0;
      filled_q <= '0;
      last_beat_q <= '0;
      inflight_q <= '0;
      pop_rr_q <= '0;
      pop_stream_q <= '0;
      pop_last_q <= '0;
    end else begin
      if (apply_share) begin
        tail_q <= first_new;
        head_q <= first_new;
      end

      for (int b = 0; b < NUM_BANKS; b++) begin
        if (bank_write[b]) filled_q[write_slot[b]] <= 1'b1;
        if (pop_bank[b]) begin
          filled_q[pop_slot[b]] <= 1'b0;
          last_beat_q[pop_slot[b]] <= 1'b0;
        end
      end

      for (int s = 0; s < NUM_STREAMS; s++) begin
        automatic logic pop_here = grant[0][s] || grant[1][s];
        if (reserve_hit[s]) begin
          tail_q[s] <= step_slot(reserve_last_slot[s], 3'd1, first_q[s], last_q[s]);
          last_beat_q[reserve_last_slot[s]] <= 1'b1;
        end
        if (pop_here) begin
          head_q[s] <= step_slot(head_q[s], 3'd1, first_q[s], last_q[s]);
        end
        if (reserve_hit[s] && !out_take[s]) begin
          used_q[s] <= used_q[s] + SHARE_W'(reserve_hit_len[s]) + 1'b1;
        end else if (reserve_hit[s] && out_take[s]) begin
          used_q[s] <= used_q[s] + SHARE_W'(reserve_hit_len[s]);
        end else if (out_take[s]) begin
          used_q[s] <= used_q[s] - 1'b1;
        end
      end

      inflight_q <= '0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (pop_bank[b]) begin
          inflight_q[pop_stream[b]] <= 1'b1;
          pop_rr_q[b] <= (pop_stream[b] == 2'(NUM_STREAMS - 1)) ? '0 : pop_stream[b] + 1'b1;
        end
        pop_stream_q[b] <= pop_stream[b];
        pop_last_q[b]   <= last_beat_q[pop_slot[b]];
      end
    end
  end

  // Landing RAMs, even slots in one and odd slots in the other
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    mzp_ram_tp #(
        .DATA_W(DATA_W + 1),
        .DEPTH (BANK_SLOTS),
        .RAM_ID(RAM_ID_BASE + b)
    ) u_ram (
        .clk        (clk),
        .rst_n      (rst_n),
        .wr_en      (bank_write[b]),
        .wr_addr    (write_slot[b][SLOT_W-1:1]),
        .wr_data    (write_word[b]),
        .rd_en      (pop_bank[b]),
        .rd_addr    (pop_slot[b][SLOT_W-1:1]),
        .rvalid     (ram_rvalid[b]),
        .rdata      (ram_rdata[b]),
        .rerr_corr  (ram_corr[b]),
        .rerr_uncorr(ram_uncorr[b]),
        .ctl        (ram_ctl),
        .err        (ram_err[b]),
        .init_done  (bank_init_done[b])
    );
  end

  assign init_done = &bank_init_done;

  // Corrected errors reach the error collector through ram_err
  logic unused_ok;
  assign unused_ok = ^ram_corr;

  // Move read beats into the stream's output buffer
  always_comb begin
    out_push = '0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      out_in[s] = '0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (ram_rvalid[b] && pop_stream_q[b] == 2'(s)) begin
          out_push[s] = 1'b1;
          out_in[s].data = ram_rdata[b][DATA_W-1:0];
          out_in[s].err = ram_rdata[b][DATA_W] || ram_uncorr[b];
          out_in[s].last = pop_last_q[b];
        end
      end
    end
  end

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_out
    mzp_fifo #(
        .T    (out_beat_t),
        .DEPTH(OUT_DEPTH)
    ) u_out (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (out_push[s]),
        .in_ready (out_in_ready[s]),
        .in_data  (out_in[s]),
        .out_valid(out_valid[s]),
        .out_ready(out_ready[s]),
        .out_data (out_head[s]),
        .count    (out_count[s])
    );

    assign out_data[s] = out_head[s].data;
    assign out_err[s]  = out_head[s].err;
    assign out_last[s] = out_head[s].last;
  end

  // Assertions
  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_assert_stream
    a_out_space :
    assert property (@(posedge clk) disable iff (!rst_n) out_push[s] |-> out_in_ready[s]);
    a_one_pop :
    assert property (@(posedge clk) disable iff (!rst_n) !(grant[0][s] && grant[1][s]));
    a_used_quota :
    assert property (@(posedge clk) disable iff (!rst_n) used_q[s] <= quota_q[s]);
    a_one_reserve :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(reserve_valid[0] && reserve_valid[1] && reserve_stream[0] == 2'(s) &&
          reserve_stream[1] == 2'(s)));
    a_reserve_space :
    assert property (@(posedge clk) disable iff (!rst_n) reserve_hit[s] |-> land_ok[s]);
  end
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_assert_channel
    a_stage_room :
    assert property (@(posedge clk) disable iff (!rst_n) beat_valid[c] |-> stage_put[c])
    else $error("mzp_memport_rob: returned beat found no staging entry");
    a_land_empty :
    assert property (@(posedge clk) disable iff (!rst_n) beat_valid[c] |-> !filled_q[beat_slot[c]])
    else $error("mzp_memport_rob: beat lands on a filled slot");
  end
  a_no_share_change_busy :
  assert property (@(posedge clk) disable iff (!rst_n) apply_share |-> staged_valid_q == '0);
  a_banks_differ :
  assert property (@(posedge clk) disable iff (!rst_n)
      bank_write[0] && bank_write[1] |-> bank_write_index[0] != bank_write_index[1]);

endmodule
