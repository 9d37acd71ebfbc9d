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

  // A data bit reaches the overall parity once directly and once through each Hamming bit
  // that covers it, so only bits at positions with an even number of ones count. Taking the
  // parity from the data alone keeps it as shallow as a Hamming bit.
  function automatic logic [DATA_W-1:0] parity_mask();
    mask_t masks;
    logic [DATA_W-1:0] mask;
    masks = hamming_masks();
    for (int unsigned j = 0; j < DATA_W; j++) begin
      mask[j] = 1'b1;
      for (int unsigned i = 0; i < HAMMING_W; i++) mask[j] ^= masks[i][j];
    end
    return mask;
  endfunction

  localparam mask_t MASKS = hamming_masks();
  localparam logic [DATA_W-1:0] PARITY_MASK = parity_mask();

  logic [HAMMING_W-1:0] hamming;
  logic parity;

  // Form Hamming bits
  always_comb begin
    for (int unsigned i = 0; i < HAMMING_W; i++) hamming[i] = ^(data & MASKS[i]);
  end

  // Form overall parity
  assign parity = ^(data & PARITY_MASK);

  assign code   = {parity, hamming, data};

endmodule
