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

    // Cells of each dequeued packet
    input logic                      charge_valid,
    input logic [     VOQ_IDX_W-1:0] charge_voq,
    input logic [mzp_pkg::LEN_W-1:0] charge_len,

    output logic [NUM_VOQ-1:0] pace_ok
);

  // Tokens in 2^-16 cells, signed so that a packet can take a VOQ below zero
  localparam int unsigned FRAC_W = 16;
  localparam int unsigned TOKEN_W = 8 + FRAC_W + 4;
  localparam int unsigned IH_BYTES = 16;
  localparam int unsigned CELL_SHIFT = FRAC_W - 6;

  logic signed [TOKEN_W-1:0] tokens[NUM_VOQ];
  logic [VOQ_IDX_W-1:0] refresh_voq;
  logic signed [TOKEN_W-1:0] limit;
  logic signed [TOKEN_W-1:0] grant;
  logic signed [TOKEN_W-1:0] charge;
  logic charge_on;
  logic signed [TOKEN_W-1:0] carried;
  logic signed [TOKEN_W-1:0] filled;

  assign limit = TOKEN_W'({burst_cells, FRAC_W'(0)});

  // Refresh one VOQ per cycle with a whole round of its rate
  assign grant = TOKEN_W'(applied[refresh_voq]) <<< VOQ_IDX_W;

  // Charge the packet's bytes on the fabric, its IH included, at 64 bytes per cell
  assign charge = TOKEN_W'(32'(charge_len) + IH_BYTES) <<< CELL_SHIFT;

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

  always_comb begin
    for (int v = 0; v < NUM_VOQ; v++) pace_ok[v] = !enable || (tokens[v] > 0);
  end

  // Assertions
  a_refresh_capped :
  assert property (@(posedge clk) disable iff (!rst_n) filled <= limit + grant);

endmodule
