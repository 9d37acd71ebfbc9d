// VOQ pacing

module mzp_fabsched_pace #(
    parameter mzp_pkg::mzp_cfg_t CFG = mzp_pkg::MZP_CFG_DEFAULT,
    localparam int unsigned NUM_VOQ = CFG.num_fab_ports * mzp_fabsched_pkg::FAB_CLASSES,
    localparam int unsigned RATE_W = mzp_fabsched_pkg::FAB_RATE_W,
    localparam int unsigned VOQ_IDX_W = $clog2(NUM_VOQ)
) (
    input logic clk,
    input logic rst_n,

    input logic                           enable,
    input logic [        7:0]             burst_cells,
    input logic [NUM_VOQ-1:0][RATE_W-1:0] applied,

    // Dequeue responses of the fabric stream: a packet (charge_packet), with charge_last when it
    // closes its cell, or an error response that ends the burst with the cell left open
    input logic                      charge_valid,
    input logic                      charge_packet,
    input logic                      charge_last,
    input logic [     VOQ_IDX_W-1:0] charge_voq,
    input logic [mzp_pkg::LEN_W-1:0] charge_len,

    output logic [NUM_VOQ-1:0] pace_ok
);

  // Tokens in 2^-16 cells, signed so that a packet can take a VOQ below zero
  localparam int unsigned FRAC_W = 16;
  localparam int unsigned TOKEN_W = 8 + FRAC_W + 4;
  localparam int unsigned IH_BYTES = 16;
  localparam int unsigned SLOT_BYTES = 16;
  localparam int unsigned SLOTS_PER_CELL = 4;
  localparam int unsigned SLOT_SHIFT = FRAC_W - $clog2(SLOTS_PER_CELL);
  localparam int unsigned SLOT_W = mzp_pkg::LEN_W - $clog2(SLOT_BYTES) + 2;
  localparam int unsigned POS_W = $clog2(SLOTS_PER_CELL);

  logic signed [TOKEN_W-1:0] tokens[NUM_VOQ];
  logic [VOQ_IDX_W-1:0] refresh_voq;
  logic signed [TOKEN_W-1:0] limit;
  logic signed [TOKEN_W-1:0] grant;
  logic signed [TOKEN_W-1:0] charge;
  logic charge_on;
  logic signed [TOKEN_W-1:0] carried;
  logic signed [TOKEN_W-1:0] filled;

  // Open cell of the stream being charged
  logic [VOQ_IDX_W-1:0] track_voq;
  logic [POS_W-1:0] track_pos;
  logic track_sop;
  logic [POS_W-1:0] pos;
  logic sop_held;
  logic skip;
  logic [SLOT_W-1:0] packet_slots;
  logic [SLOT_W-1:0] start_slot;
  logic [SLOT_W-1:0] end_slot;
  logic [POS_W-1:0] end_pos;
  logic [SLOT_W-1:0] slots;
  logic [POS_W-1:0] next_pos;
  logic next_sop;

  assign limit = TOKEN_W'({burst_cells, FRAC_W'(0)});

  // Refresh one VOQ per cycle with a whole round of its rate
  assign grant = TOKEN_W'(applied[refresh_voq]) <<< VOQ_IDX_W;

  // Follow the packing of the fabric stream: a packet takes whole 16-byte slots from the slot
  // after the previous one, moves to the next cell when the open cell already holds a start,
  // and a packet with charge_last pays the padding of the cell it closes
  assign pos = (track_voq == charge_voq) ? track_pos : '0;
  assign sop_held = (track_voq == charge_voq) && track_sop;
  assign skip = (pos != '0) && sop_held;
  assign packet_slots = SLOT_W'((32'(charge_len) + IH_BYTES + SLOT_BYTES - 1) >> $clog2(
      SLOT_BYTES
  ));
  assign start_slot = skip ? '0 : SLOT_W'(pos);
  assign end_slot = start_slot + packet_slots;
  assign end_pos = end_slot[POS_W-1:0];

  always_comb begin
    if (charge_packet) begin
      slots = packet_slots;
      if (skip) slots = slots + SLOT_W'(SLOTS_PER_CELL) - SLOT_W'(pos);
      if (charge_last && end_pos != '0) slots = slots + SLOT_W'(SLOTS_PER_CELL) - SLOT_W'(end_pos);
      next_pos = charge_last ? '0 : end_pos;
      next_sop = !charge_last && (end_slot < SLOT_W'(SLOTS_PER_CELL));
    end else begin
      slots = (pos != '0) ? SLOT_W'(SLOTS_PER_CELL) - SLOT_W'(pos) : '0;
      next_pos = '0;
      next_sop = 1'b0;
    end
  end

  assign charge = TOKEN_W'(slots) <<< SLOT_SHIFT;

  // Charge only while pacing is on, because a VOQ that is not paced would run its bucket down
  // without bound
  assign charge_on = enable && charge_valid;

  // Cap the tokens carried over before the refresh is added, so that a VOQ whose round of rate
  // is larger than the burst limit still gets its whole rate
  always_comb begin
    carried = tokens[refresh_voq];
    if (carried > limit) carried = limit;
    filled = carried + grant;
    if (charge_on && charge_voq == refresh_voq) filled = filled - charge;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int v = 0; v < NUM_VOQ; v++) tokens[v] <= '0;
      refresh_voq <= '0;
    end else begin
      refresh_voq <= (32'(refresh_voq) == NUM_VOQ - 1) ? '0 : refresh_voq + 1'b1;
      if (charge_on && charge_voq != refresh_voq) begin
        tokens[charge_voq] <= tokens[charge_voq] - charge;
      end
      tokens[refresh_voq] <= filled;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_voq <= '0;
      track_pos <= '0;
      track_sop <= 1'b0;
    end else if (charge_valid) begin
      track_voq <= charge_voq;
      track_pos <= next_pos;
      track_sop <= next_sop;
    end
  end

  always_comb begin
    for (int v = 0; v < NUM_VOQ; v++) pace_ok[v] = !enable || (tokens[v] > 0);
  end

  // Assertions
  a_refresh_capped :
  assert property (@(posedge clk) disable iff (!rst_n) filled <= limit + grant);
  a_closed_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      charge_valid && charge_packet && charge_last |-> ((32'(pos) + 32'(slots)) % SLOTS_PER_CELL) == 0);
  a_sop_open :
  assert property (@(posedge clk) disable iff (!rst_n) track_sop |-> track_pos != '0);

endmodule
