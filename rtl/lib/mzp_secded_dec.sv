// SECDED decoder

module mzp_secded_dec #(
    parameter int unsigned DATA_W = 64
) (
    input  logic [DATA_W+mzp_pkg::mzp_ecc_bits(DATA_W)-1:0] code,
    output logic [                              DATA_W-1:0] data,
    output logic [DATA_W+mzp_pkg::mzp_ecc_bits(DATA_W)-1:0] fixed,
    output logic                                            corr,
    output logic                                            uncorr
);

  localparam int unsigned CHECK_W = mzp_pkg::mzp_ecc_bits(DATA_W);
  localparam int unsigned HAMMING_W = CHECK_W - 1;
  localparam int unsigned LAST_POSITION = DATA_W + HAMMING_W;

  typedef logic [HAMMING_W-1:0][DATA_W-1:0] mask_t;
  typedef logic [DATA_W-1:0][HAMMING_W-1:0] position_t;

  // Same placement as the encoder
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

  function automatic position_t data_positions();
    position_t   positions;
    int unsigned position;
    position = 3;
    for (int unsigned j = 0; j < DATA_W; j++) begin
      while ((position & (position - 1)) == 0) position++;
      positions[j] = HAMMING_W'(position);
      position++;
    end
    return positions;
  endfunction

  localparam mask_t MASKS = hamming_masks();
  localparam position_t POSITIONS = data_positions();

  logic [DATA_W-1:0] data_in;
  logic [HAMMING_W-1:0] hamming_in;
  logic [HAMMING_W-1:0] syndrome;
  logic parity_error;
  logic syndrome_valid;
  logic [DATA_W-1:0] flip;
  logic [HAMMING_W-1:0] hamming_flip;
  logic parity_flip;

  assign data_in = code[DATA_W-1:0];
  assign hamming_in = code[DATA_W+:HAMMING_W];

  // Compute syndrome and overall parity
  always_comb begin
    for (int unsigned i = 0; i < HAMMING_W; i++) begin
      syndrome[i] = hamming_in[i] ^ (^(data_in & MASKS[i]));
    end
  end

  assign parity_error = ^code;

  // Locate the flipped data bit
  always_comb begin
    for (int unsigned j = 0; j < DATA_W; j++) flip[j] = parity_error && (syndrome == POSITIONS[j]);
  end

  // A syndrome past the last position can only come from three or more flips
  assign syndrome_valid = ({1'b0, syndrome} <= (HAMMING_W + 1)'(LAST_POSITION));

  // Locate a flipped check bit, for a write-back of the whole corrected codeword
  always_comb begin
    for (int unsigned i = 0; i < HAMMING_W; i++) begin
      hamming_flip[i] = parity_error && (syndrome == HAMMING_W'(1 << i));
    end
  end

  assign parity_flip = parity_error && (syndrome == '0);

  assign data = data_in ^ flip;
  assign fixed = {code[DATA_W+HAMMING_W] ^ parity_flip, hamming_in ^ hamming_flip, data};
  assign corr = parity_error && syndrome_valid;
  assign uncorr = (!parity_error && (syndrome != '0)) || (parity_error && !syndrome_valid);

endmodule
