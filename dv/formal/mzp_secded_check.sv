// SECDED codec check

module mzp_secded_check #(
    parameter int unsigned DATA_W = 16,
    localparam int unsigned CODE_W = DATA_W + mzp_pkg::mzp_ecc_bits(DATA_W),
    localparam int unsigned POS_W = $clog2(CODE_W)
) (
    input logic clk,
    input logic [DATA_W-1:0] data,
    input logic [POS_W-1:0] first,
    input logic [POS_W-1:0] second
);

  logic [CODE_W-1:0] code;
  logic [CODE_W-1:0] one_flip;
  logic [CODE_W-1:0] two_flips;
  logic [DATA_W-1:0] clean_data;
  logic [DATA_W-1:0] one_data;
  logic [DATA_W-1:0] two_data;
  logic [CODE_W-1:0] clean_fixed;
  logic [CODE_W-1:0] one_fixed;
  logic [CODE_W-1:0] two_fixed;
  logic clean_corr;
  logic clean_uncorr;
  logic one_corr;
  logic one_uncorr;
  logic two_corr;
  logic two_uncorr;

  mzp_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data(data),
      .code(code)
  );

  // Flip one bit, and two different bits
  assign one_flip  = code ^ (CODE_W'(1) << first);
  assign two_flips = one_flip ^ (CODE_W'(1) << second);

  mzp_secded_dec #(
      .DATA_W(DATA_W)
  ) u_clean (
      .code  (code),
      .data  (clean_data),
      .fixed (clean_fixed),
      .corr  (clean_corr),
      .uncorr(clean_uncorr)
  );

  mzp_secded_dec #(
      .DATA_W(DATA_W)
  ) u_one (
      .code  (one_flip),
      .data  (one_data),
      .fixed (one_fixed),
      .corr  (one_corr),
      .uncorr(one_uncorr)
  );

  mzp_secded_dec #(
      .DATA_W(DATA_W)
  ) u_two (
      .code  (two_flips),
      .data  (two_data),
      .fixed (two_fixed),
      .corr  (two_corr),
      .uncorr(two_uncorr)
  );

`ifdef FORMAL
  always_comb begin
    assume (32'(first) < CODE_W);
    assume (32'(second) < CODE_W);
    assume (first != second);
  end
`endif

  // Properties, in the one-expression form the proof tools take
  p_clean :
  assert property (@(posedge clk) (clean_data == data) && (clean_fixed == code) && !clean_corr &&
      !clean_uncorr);
  p_one_flip :
  assert property (@(posedge clk) (one_data == data) && (one_fixed == code) && one_corr &&
      !one_uncorr);
  p_two_flips :
  assert property (@(posedge clk) two_uncorr && !two_corr);

endmodule
