// Line scheduler interface shapers

module mzp_linesched_shaper #(
    parameter mzp_pkg::mzp_cfg_t CFG = mzp_pkg::MZP_CFG_DEFAULT,
    parameter int unsigned RAM_ID = mzp_pkg::RAMID_LINESCHED_BASE,
    localparam int unsigned NUM_IF = CFG.num_if,
    localparam int unsigned IF_IDX_W = (NUM_IF > 1) ? $clog2(NUM_IF) : 1
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  run,
    input  mzp_pkg::mzp_ram_ctl_t ram_ctl,
    output mzp_pkg::mzp_ram_err_t ram_err,
    output logic                  init_done,

    // Packets charged to an interface, in bytes with the framing overhead
    input logic                    charge_valid,
    input logic [    IF_IDX_W-1:0] charge_iface,
    input logic [mzp_pkg::LEN_W:0] charge_bytes,

    // A charged packet that was not sent, on the interface of the charge
    input logic                    refund_valid,
    input logic [mzp_pkg::LEN_W:0] refund_bytes,

    output logic [NUM_IF-1:0] eligible,

    // Bucket of the charged interface once this cycle's charge and refresh are applied
    output logic                                         charge_shaped,
    output logic signed [mzp_linesched_pkg::TOKEN_W-1:0] charge_tokens,

    // Parameters of the interface whose turn starts, read in an odd cycle and given in the next
    output logic                                          turn_slot,
    input  logic                                          turn_rd,
    input  logic                           [IF_IDX_W-1:0] turn_iface,
    output mzp_linesched_pkg::shaper_par_t                turn_par,

    // Shaper table
    input  logic                                          par_wr_en,
    input  logic                           [IF_IDX_W-1:0] par_wr_addr,
    input  mzp_linesched_pkg::shaper_par_t                par_wr_data,
    input  logic                                          par_rd_en,
    output logic                                          par_rd_ready,
    input  logic                           [IF_IDX_W-1:0] par_rd_addr,
    output logic                                          par_rd_valid,
    output mzp_linesched_pkg::shaper_par_t                par_rd_data,
    output logic                                          par_rd_uncorr
);

  import mzp_pkg::*;
  import mzp_linesched_pkg::*;

  // Every interface is refreshed once per round, which leaves half the read slots to the window
  localparam int unsigned ROUND = 2 * NUM_IF;
  localparam int unsigned ROUND_W = $clog2(ROUND);
  localparam int unsigned INC_W = RATE_W + ROUND_W - (RATE_FRAC - TOKEN_FRAC);

  localparam logic signed [TOKEN_W-1:0] TOKEN_ZERO = '0;

  logic signed [NUM_IF-1:0][TOKEN_W-1:0] tokens;
  logic [NUM_IF-1:0] shaper_on;
  logic [ROUND_W-1:0] phase;
  logic [IF_IDX_W:0] refresh_ptr;
  logic refresh_rd;
  logic refresh_q;
  logic apply_q;
  logic [IF_IDX_W-1:0] apply_if_q;
  shaper_par_t apply_par_q;
  logic [IF_IDX_W-1:0] refresh_if_q;
  logic table_rd;
  logic table_rd_q;
  shaper_par_t rdata;
  logic [INC_W-1:0] increment;
  logic signed [TOKEN_W:0] refilled;
  logic signed [TOKEN_W:0] cap;
  logic signed [TOKEN_W-1:0] refresh_next;
  logic signed [TOKEN_W-1:0] charged_next;
  logic unused_rvalid;
  logic unused_corr;
  logic rd_uncorr;

  // Refresh in the even cycles of the round, which are exactly enough, and leave the odd ones to
  // the start of a turn and then to window reads
  assign turn_slot = run && phase[0];
  assign par_rd_ready = turn_slot && !turn_rd;
  assign table_rd = par_rd_en && par_rd_ready;
  assign refresh_rd = run && !phase[0] && (32'(refresh_ptr) < NUM_IF);
  assign turn_par = rdata;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase <= '0;
      refresh_ptr <= '0;
      refresh_q <= 1'b0;
      refresh_if_q <= '0;
      apply_q <= 1'b0;
      apply_if_q <= '0;
      apply_par_q <= '0;
      table_rd_q <= 1'b0;
    end else begin
      refresh_q <= refresh_rd;
      refresh_if_q <= refresh_ptr[IF_IDX_W-1:0];
      apply_q <= refresh_q;
      apply_if_q <= refresh_if_q;
      if (refresh_q) apply_par_q <= rdata;
      table_rd_q <= table_rd;
      if (run) phase <= phase + 1'b1;
      if (run && phase == '1) refresh_ptr <= '0;
      else if (refresh_rd) refresh_ptr <= refresh_ptr + 1'b1;
    end
  end

  assign par_rd_valid = table_rd_q;
  assign par_rd_data = rdata;
  assign par_rd_uncorr = table_rd_q && rd_uncorr;

  // Add one round of rate, capped at the burst
  // Register the word read for the refresh before it is added
  assign increment = INC_W'({apply_par_q.rate, ROUND_W'(0)} >> (RATE_FRAC - TOKEN_FRAC));
  assign refilled = (TOKEN_W + 1)'($signed(
      tokens[apply_if_q]
  )) + (TOKEN_W + 1)'($signed(
      {1'b0, increment}
  ));
  assign cap = $signed({2'b00, apply_par_q.burst, TOKEN_FRAC'(0)});

  // Refresh one bucket and charge another, or both on one bucket
  always_comb begin
    logic signed [TOKEN_W-1:0] change;
    refresh_next = tokens[apply_if_q];
    if (!apply_par_q.enable) refresh_next = TOKEN_ZERO;
    else if (refilled > cap) refresh_next = TOKEN_W'(cap);
    else refresh_next = TOKEN_W'(refilled);
    change = '0;
    if (charge_valid) change = change - $signed(TOKEN_W'({charge_bytes, TOKEN_FRAC'(0)}));
    if (refund_valid) change = change + $signed(TOKEN_W'({refund_bytes, TOKEN_FRAC'(0)}));
    if (apply_q && apply_if_q == charge_iface) charged_next = refresh_next + change;
    else charged_next = $signed(tokens[charge_iface]) + change;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < NUM_IF; i++) tokens[i] <= TOKEN_ZERO;
    end else begin
      if (apply_q) tokens[apply_if_q] <= refresh_next;
      if ((charge_valid || refund_valid) && shaper_on[charge_iface]) begin
        tokens[charge_iface] <= charged_next;
      end
    end
  end

  // Follow the enable bit of every table write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) shaper_on <= '0;
    else if (par_wr_en) shaper_on[par_wr_addr] <= par_wr_data.enable;
  end

  always_comb begin
    for (int i = 0; i < NUM_IF; i++) eligible[i] = !shaper_on[i] || !tokens[i][TOKEN_W-1];
  end
  assign charge_shaped = shaper_on[charge_iface];
  assign charge_tokens = charged_next;

  mzp_ram_tp #(
      .DATA_W($bits(shaper_par_t)),
      .DEPTH (NUM_IF),
      .RAM_ID(RAM_ID)
  ) u_par (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_en      (par_wr_en),
      .wr_addr    (par_wr_addr),
      .wr_data    (par_wr_data),
      .rd_en      (table_rd || refresh_rd || turn_rd),
      .rd_addr    (turn_rd ? turn_iface : (table_rd ? par_rd_addr : refresh_ptr[IF_IDX_W-1:0])),
      .rvalid     (unused_rvalid),
      .rdata      (rdata),
      .rerr_corr  (unused_corr),
      .rerr_uncorr(rd_uncorr),
      .ctl        (ram_ctl),
      .err        (ram_err),
      .init_done  (init_done)
  );

  // Assertions
  a_turn_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n) turn_rd |-> turn_slot);
  a_refresh_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      run && phase == '1 |-> 32'(refresh_ptr) == NUM_IF);

endmodule
