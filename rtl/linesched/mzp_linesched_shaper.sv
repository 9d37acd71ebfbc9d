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

  // Cycles since an interface's last update, at most one round
  localparam int unsigned STAMP_W = ROUND_W + 1;
  localparam int unsigned PROD_W = RATE_W + STAMP_W;
  localparam int unsigned RESIDUE_W = RATE_FRAC - TOKEN_FRAC;
  localparam int unsigned INC_W = PROD_W - RESIDUE_W;

  localparam logic signed [TOKEN_W-1:0] TOKEN_ZERO = '0;

  logic signed [NUM_IF-1:0][TOKEN_W-1:0] tokens;
  logic [NUM_IF-1:0][STAMP_W-1:0] stamp;
  logic [NUM_IF-1:0][RESIDUE_W-1:0] residue;
  logic [NUM_IF-1:0] negative;
  logic catch_valid;
  logic [IF_IDX_W-1:0] catch_if;
  logic [IF_IDX_W-1:0] catch_ptr;
  logic catch_rd;
  logic [PROD_W:0] sum;
  logic [STAMP_W-1:0] now;
  logic [NUM_IF-1:0] shaper_on;
  logic [ROUND_W-1:0] phase;
  logic [IF_IDX_W:0] refresh_ptr;
  logic refresh_rd;
  logic update_rd;
  logic [IF_IDX_W-1:0] update_if;
  logic update_q;
  logic [IF_IDX_W-1:0] update_if_q;
  logic [STAMP_W-1:0] elapsed_q;
  logic mul_q;
  logic [IF_IDX_W-1:0] mul_if_q;
  logic [STAMP_W-1:0] mul_elapsed_q;
  shaper_par_t mul_par_q;
  logic apply_q;
  logic [IF_IDX_W-1:0] apply_if_q;
  logic [BURST_W-1:0] apply_burst_q;
  logic apply_enable_q;
  logic [PROD_W-1:0] product_q;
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

  // Visit the interfaces with negative tokens in the odd cycles that turns and table reads leave,
  // so that one becomes eligible soon after its tokens allow and not only at its refresh
  always_comb begin
    for (int i = 0; i < NUM_IF; i++) negative[i] = shaper_on[i] && tokens[i][TOKEN_W-1];
  end

  mzp_rr_pick #(
      .N(NUM_IF)
  ) u_catch_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (negative),
      .mask      ({NUM_IF{1'b1}}),
      .ptr       (catch_ptr),
      .pick_valid(catch_valid),
      .pick      (catch_if)
  );

  assign catch_rd = turn_slot && !turn_rd && !table_rd && catch_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) catch_ptr <= IF_IDX_W'(NUM_IF - 1);
    else if (catch_rd) catch_ptr <= catch_if;
  end

  // Bring an interface up to date when the refresh, the start of a turn or a catch-up visits it
  assign update_rd = refresh_rd || turn_rd || catch_rd;
  always_comb begin
    update_if = refresh_ptr[IF_IDX_W-1:0];
    if (turn_rd) update_if = turn_iface;
    else if (catch_rd) update_if = catch_if;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase <= '0;
      now <= '0;
      refresh_ptr <= '0;
      update_q <= 1'b0;
      update_if_q <= '0;
      elapsed_q <= '0;
      mul_q <= 1'b0;
      mul_if_q <= '0;
      mul_elapsed_q <= '0;
      mul_par_q <= '0;
      apply_q <= 1'b0;
      apply_if_q <= '0;
      apply_burst_q <= '0;
      apply_enable_q <= 1'b0;
      product_q <= '0;
      table_rd_q <= 1'b0;
    end else begin
      // Take the cycles since the last visit, and restart the count
      update_q <= update_rd;
      update_if_q <= update_if;
      elapsed_q <= now - stamp[update_if];

      // Register the rate read for the visit
      mul_q <= update_q;
      mul_if_q <= update_if_q;
      mul_elapsed_q <= elapsed_q;
      if (update_q) mul_par_q <= rdata;

      // Multiply the cycles by the rate
      apply_q <= mul_q;
      apply_if_q <= mul_if_q;
      apply_burst_q <= mul_par_q.burst;
      apply_enable_q <= mul_par_q.enable;
      product_q <= PROD_W'(mul_elapsed_q) * PROD_W'(mul_par_q.rate);

      table_rd_q <= table_rd;
      if (run) begin
        phase <= phase + 1'b1;
        now   <= now + 1'b1;
      end
      if (run && phase == '1) refresh_ptr <= '0;
      else if (refresh_rd) refresh_ptr <= refresh_ptr + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stamp <= '0;
    end else if (update_rd) begin
      stamp[update_if] <= now;
    end
  end

  assign par_rd_valid = table_rd_q;
  assign par_rd_data = rdata;
  assign par_rd_uncorr = table_rd_q && rd_uncorr;

  // Add the tokens of the cycles elapsed, capped at the burst. The bits below the token's
  // resolution are kept for the next visit, so that frequent visits lose nothing.
  assign sum = (PROD_W + 1)'(product_q) + (PROD_W + 1)'(residue[apply_if_q]);
  assign increment = INC_W'(sum >> RESIDUE_W);
  assign refilled = (TOKEN_W + 1)'($signed(
      tokens[apply_if_q]
  )) + (TOKEN_W + 1)'($signed(
      {1'b0, increment}
  ));
  assign cap = $signed({2'b00, apply_burst_q, TOKEN_FRAC'(0)});

  // Refresh one bucket and charge another, or both on one bucket
  always_comb begin
    logic signed [TOKEN_W-1:0] change;
    refresh_next = tokens[apply_if_q];
    if (!apply_enable_q) refresh_next = TOKEN_ZERO;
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
      residue <= '0;
    end else begin
      if (apply_q) tokens[apply_if_q] <= refresh_next;
      if (apply_q) residue[apply_if_q] <= apply_enable_q ? sum[RESIDUE_W-1:0] : '0;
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
      .rd_en      (table_rd || update_rd),
      .rd_addr    (table_rd ? par_rd_addr : update_if),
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
  a_visit_within_round :
  assert property (@(posedge clk) disable iff (!rst_n)
      update_rd |-> 32'(STAMP_W'(now - stamp[update_if])) <= ROUND);
  a_visits_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(refresh_rd && (turn_rd || catch_rd)) && !(catch_rd && (turn_rd || table_rd)));

endmodule
