// Boundary search level

module mzp_gfilter_level #(
    parameter int unsigned KEY_W = 128,
    parameter int unsigned NUM_BOUNDS = 512,
    parameter int unsigned LEVEL = 0,
    parameter int unsigned RAM_ID = 0,
    localparam int unsigned LOG = mzp_gfilter_pkg::log2_of(NUM_BOUNDS),
    localparam int unsigned INDEX_W = LOG + 1,
    localparam int unsigned WORD_W = KEY_W + 1,
    localparam int unsigned WORDS = mzp_gfilter_pkg::level_words(LEVEL),
    localparam int unsigned DEPTH = 2 * WORDS,
    localparam int unsigned AW = $clog2(DEPTH)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  mzp_pkg::mzp_ram_ctl_t ram_ctl,
    output mzp_pkg::mzp_ram_err_t ram_err,
    output logic                  init_done,

    // Lookup entering the level
    input logic               in_valid,
    input logic               in_bank,
    input logic [  KEY_W-1:0] in_key,
    input logic [INDEX_W-1:0] in_index,
    input logic               in_err,

    // Lookup leaving the level, decided from the registered word
    output logic               out_valid,
    output logic               out_bank,
    output logic [  KEY_W-1:0] out_key,
    output logic [INDEX_W-1:0] out_index,
    output logic               out_err,

    // Window access to this level, in a cycle without a lookup read
    input  logic              win_grant,
    input  logic              win_we,
    input  logic              win_bank,
    input  logic [   LOG-1:0] win_word,
    input  logic [WORD_W-1:0] win_wdata,
    output logic              win_rvalid,
    output logic [WORD_W-1:0] win_rdata,
    output logic              win_uncorr
);

  import mzp_gfilter_pkg::*;

  localparam bit READ_REG = needs_read_reg(WORD_W, DEPTH);
  localparam int unsigned LATENCY = 1 + 32'(READ_REG);
  localparam int unsigned STEP = NUM_BOUNDS >> LEVEL;
  localparam int unsigned SHIFT = (LEVEL == 0) ? LOG : LOG - LEVEL + 1;

  typedef struct packed {
    logic valid;
    logic bank;
    logic read;
    logic err;
    logic [INDEX_W-1:0] index;
  } carry_t;

  carry_t in_carry;
  carry_t [LATENCY-1:0] carry_q;
  logic [LATENCY-1:0][KEY_W-1:0] key_q;
  carry_t data_carry_q;
  logic [KEY_W-1:0] data_key_q;
  logic [WORD_W-1:0] word_q;

  logic read;
  logic [AW-1:0] rd_addr;
  logic [AW-1:0] win_addr;
  logic [WORD_W-1:0] rdata;
  logic uncorr;
  logic bound_valid;
  logic [KEY_W-1:0] bound;
  logic passed;
  logic unused_word_high;

  // Read the boundary at the lookup's position, unless every boundary is already behind it
  assign read = in_valid && (32'(in_index) != NUM_BOUNDS);

  always_comb begin
    rd_addr = AW'(in_index >> SHIFT);
    rd_addr[AW-1] = in_bank;
  end

  always_comb begin
    win_addr = AW'(win_word);
    win_addr[AW-1] = win_bank;
  end

  assign unused_word_high = ^(win_word >> (AW - 1));

  mzp_gfilter_mem #(
      .DATA_W  (WORD_W),
      .DEPTH   (DEPTH),
      .RAM_ID  (RAM_ID),
      .MEM_NUM (MEM_LEVEL0 + LEVEL),
      .READ_REG(READ_REG)
  ) u_mem (
      .clk       (clk),
      .rst_n     (rst_n),
      .ctl       (ram_ctl),
      .err       (ram_err),
      .init_done (init_done),
      .rd        (read),
      .rd_addr   (rd_addr),
      .rdata     (rdata),
      .uncorr    (uncorr),
      .win_grant (win_grant),
      .win_we    (win_we),
      .win_addr  (win_addr),
      .win_wdata (win_wdata),
      .win_rvalid(win_rvalid),
      .win_rdata (win_rdata),
      .win_uncorr(win_uncorr)
  );

  // Follow the lookup through the read
  always_comb begin
    in_carry.valid = in_valid;
    in_carry.bank  = in_bank;
    in_carry.read  = read;
    in_carry.err   = in_err;
    in_carry.index = in_index;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carry_q <= '0;
    end else begin
      carry_q[0] <= in_carry;
      for (int unsigned s = 1; s < LATENCY; s++) carry_q[s] <= carry_q[s-1];
    end
  end

  always_ff @(posedge clk) begin
    key_q[0] <= in_key;
    for (int unsigned s = 1; s < LATENCY; s++) key_q[s] <= key_q[s-1];
  end

  // Register the corrected word before comparing, because macro data arrives late in the cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_carry_q <= '0;
    end else begin
      data_carry_q <= carry_q[LATENCY-1];
      data_carry_q.err <= carry_q[LATENCY-1].err || (carry_q[LATENCY-1].read && uncorr);
    end
  end

  always_ff @(posedge clk) begin
    data_key_q <= key_q[LATENCY-1];
    word_q <= rdata;
  end

  // Step past the boundary when it is not above the key
  assign bound_valid = word_q[KEY_W];
  assign bound = word_q[KEY_W-1:0];
  assign passed = data_carry_q.read && bound_valid && (bound <= data_key_q);

  assign out_valid = data_carry_q.valid;
  assign out_bank = data_carry_q.bank;
  assign out_key = data_key_q;
  assign out_err = data_carry_q.err;

  always_comb begin
    if (LEVEL == 0) begin
      out_index = passed ? INDEX_W'(NUM_BOUNDS) : '0;
    end else begin
      out_index = data_carry_q.index | (passed ? INDEX_W'(STEP) : '0);
    end
  end

  // Assertions
  a_index_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && LEVEL > 0 && 32'(in_index) != NUM_BOUNDS |->
      (32'(in_index) % (2 * STEP)) == 0);
  a_level0_start :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && LEVEL == 0 |-> in_index == '0);
  a_lookup_or_window :
  assert property (@(posedge clk) disable iff (!rst_n) !(in_valid && win_grant));
  a_index_range :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> 32'(out_index) <= NUM_BOUNDS);

endmodule
