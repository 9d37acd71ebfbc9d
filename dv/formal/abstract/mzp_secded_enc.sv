// SECDED encoder stand-in for proofs without error injection

module mzp_secded_enc #(
    parameter int unsigned DATA_W = 64
) (
    input  logic [                              DATA_W-1:0] data,
    output logic [DATA_W+mzp_pkg::mzp_ecc_bits(DATA_W)-1:0] code
);

  // Store the data with clear check bits
  assign code = {mzp_pkg::mzp_ecc_bits(DATA_W)'(0), data};

endmodule
