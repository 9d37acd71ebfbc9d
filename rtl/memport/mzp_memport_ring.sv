// Memory port ring landing slots

module mzp_memport_ring #(
    parameter type RING_DATA_T = mzp_pkg::mzp_ring_data_t,
    parameter int unsigned SLOT_W = 8,
    parameter int unsigned RING_SLOTS = 2,
    localparam int unsigned NUM_CHANNELS = 2,
    localparam int unsigned DATA_W = mzp_pkg::MEM_DATA_W
) (
    input logic clk,
    input logic rst_n,

    // Fill reads accepted per channel
    input  logic [NUM_CHANNELS-1:0]      take,
    output logic [NUM_CHANNELS-1:0][1:0] ring_used,
    output logic [NUM_CHANNELS-1:0]      ring_tail,

    // Returned beats per channel
    input logic [NUM_CHANNELS-1:0]             beat_valid,
    input logic [NUM_CHANNELS-1:0]             beat_ring,
    input logic [NUM_CHANNELS-1:0][SLOT_W-1:0] beat_slot,
    input logic [NUM_CHANNELS-1:0][DATA_W-1:0] beat_data,
    input logic [NUM_CHANNELS-1:0]             beat_err,

    // Ring beats to the buffer manager
    output logic       ring_data_valid,
    output RING_DATA_T ring_data
);

  logic [NUM_CHANNELS-1:0][RING_SLOTS-1:0] filled_q;
  logic [NUM_CHANNELS-1:0][RING_SLOTS-1:0][DATA_W-1:0] slot_data_q;
  logic [NUM_CHANNELS-1:0][RING_SLOTS-1:0] slot_err_q;
  logic [NUM_CHANNELS-1:0] head_q;
  logic [NUM_CHANNELS-1:0] tail_q;
  logic [NUM_CHANNELS-1:0][1:0] used_q;
  logic [NUM_CHANNELS-1:0] ready_chan;
  logic [NUM_CHANNELS-1:0] pop;
  logic rr_q;
  logic pick;

  assign ring_used = used_q;
  assign ring_tail = tail_q;

  // Return ring beats in request order per channel, alternating between channels
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      ready_chan[c] = filled_q[c][head_q[c]];
    end
    pick = ready_chan[1] && (!ready_chan[0] || rr_q);
    pop = '0;
    pop[pick] = ready_chan[pick];
    ring_data_valid = |ready_chan;
    ring_data = '0;
    ring_data.chan = pick;
    ring_data.data = slot_data_q[pick][head_q[pick]];
    ring_data.err = slot_err_q[pick][head_q[pick]];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filled_q <= '0;
      slot_err_q <= '0;
      head_q <= '0;
      tail_q <= '0;
      used_q <= '0;
      rr_q <= 1'b0;
    end else begin
      if (ring_data_valid) rr_q <= !pick;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (take[c]) tail_q[c] <= tail_q[c] + 1'b1;
        if (pop[c]) head_q[c] <= head_q[c] + 1'b1;
        if (take[c] && !pop[c]) begin
          used_q[c] <= used_q[c] + 1'b1;
        end else if (!take[c] && pop[c]) begin
          used_q[c] <= used_q[c] - 1'b1;
        end
        if (pop[c]) filled_q[c][head_q[c]] <= 1'b0;
        if (beat_valid[c] && beat_ring[c]) begin
          filled_q[c][beat_slot[c][0]]   <= 1'b1;
          slot_err_q[c][beat_slot[c][0]] <= beat_err[c];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (beat_valid[c] && beat_ring[c]) slot_data_q[c][beat_slot[c][0]] <= beat_data[c];
    end
  end

  // Assertions
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_assert_chan
    a_ring_slot_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        beat_valid[c] && beat_ring[c] |-> !filled_q[c][beat_slot[c][0]]);
    a_ring_used :
    assert property (@(posedge clk) disable iff (!rst_n) used_q[c] <= 2'(RING_SLOTS));
    a_ring_take_room :
    assert property (@(posedge clk) disable iff (!rst_n) take[c] |-> used_q[c] < 2'(RING_SLOTS));
  end

endmodule
