// SECDED decoder stand-in for proofs without error injection

module mzp_secded_dec #(
    parameter int unsigned DATA_W = 64
) (
    input  logic [DATA_W+mzp_pkg::mzp_ecc_bits(DATA_W)-1:0] code,
    output logic [                              DATA_W-1:0] data,
    output logic [DATA_W+mzp_pkg::mzp_ecc_bits(DATA_W)-1:0] fixed,
    output logic                                            corr,
    output logic                                            uncorr
);

  // Pass the data through and flag any set check bit as uncorrectable
  assign data   = code[DATA_W-1:0];
  assign fixed  = code;
  assign corr   = 1'b0;
  assign uncorr = |code[DATA_W+:mzp_pkg::mzp_ecc_bits(DATA_W)];

endmodule
