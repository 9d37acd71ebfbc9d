// SECDED encoder

module mzp_secded_enc #(
    parameter int unsigned DATA_W = 64
) (
    input  logic [                              DATA_W-1:0] data,
    output logic [DATA_W+mzp_pkg::mzp_ecc_bits(DATA_W)-1:0] code
);

  localparam int unsigned CHECK_W = mzp_pkg::mzp_ecc_bits(DATA_W);
  localparam int unsigned HAMMING_W = CHECK_W - 1;

  typedef logic [HAMMING_W-1:0][DATA_W-1:0] mask_t;

  // Place data bit j at the j-th Hamming position that is not a power of two
  function automatic mask_t hamming_masks();
    mask_t masks;
    int unsigned position;
    masks = '0;
    position = 3;
    for (int unsigned j = 0; j < DATA_W; j++) begin
      while ((position & (position - 1)) == 0) position++;
      for (int unsigned i = 0; i < HAMMING_W; i++) masks[i][j] = position[i];
      position++;
    end
    return masks;
  endfunction

  localparam mask_t MASKS = hamming_masks();

  logic [HAMMING_W-1:0] hamming;
  logic parity;

  // Form Hamming bits
  always_comb begin
    for (int unsigned i = 0; i < HAMMING_W; i++) hamming[i] = ^(data & MASKS[i]);
  end

  // Form overall parity
  assign parity = ^{hamming, data};

  assign code   = {parity, hamming, data};

endmodule
