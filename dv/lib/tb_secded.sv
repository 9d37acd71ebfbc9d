// SECDED encoder and decoder test

module tb_secded_width #(
    parameter int unsigned DATA_W = 8,
    parameter int unsigned WORDS  = 2
) (
    output logic done,
    output int   failures
);

  // Check bits from the definition: Hamming bits for DATA_W plus overall parity
  function automatic int unsigned expected_check_bits();
    int unsigned r;
    r = 0;
    while ((2 ** r) < DATA_W + r + 1) r++;
    return r + 1;
  endfunction

  localparam int unsigned CHECK_W = expected_check_bits();
  localparam int unsigned CODE_W = DATA_W + CHECK_W;

  logic [DATA_W-1:0] data;
  logic [CODE_W-1:0] code;
  logic [CODE_W-1:0] received;
  logic [DATA_W-1:0] decoded;
  logic [CODE_W-1:0] fixed;
  logic corr;
  logic uncorr;

  mzp_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data(data),
      .code(code)
  );

  mzp_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .code  (received),
      .data  (decoded),
      .fixed (fixed),
      .corr  (corr),
      .uncorr(uncorr)
  );

  // Codeword from the definition: data bit j at the j-th position from 3 that is not a power
  // of two, Hamming bit i over the positions with bit i set, and parity over all other bits
  function automatic logic [CODE_W-1:0] reference_code(input logic [DATA_W-1:0] word);
    logic [CHECK_W-2:0] hamming;
    logic parity;
    int unsigned position;
    hamming  = '0;
    position = 3;
    for (int unsigned j = 0; j < DATA_W; j++) begin
      while ((position & (position - 1)) == 0) position++;
      for (int unsigned i = 0; i < CHECK_W - 1; i++) begin
        if (position[i]) hamming[i] ^= word[j];
      end
      position++;
    end
    parity = ^{hamming, word};
    return {parity, hamming, word};
  endfunction

  task automatic fail(input string what);
    failures++;
    if (failures <= 10) $display("  width %0d: %s", DATA_W, what);
  endtask

  initial begin
    int unsigned singles;
    int unsigned doubles;
    done = 1'b0;
    failures = 0;
    singles = 0;
    doubles = 0;
    if ($bits(code) != CODE_W)
      fail($sformatf("codeword is %0d bits, want %0d", $bits(code), CODE_W));

    // Zero data must give the zero codeword
    data = '0;
    received = '0;
    #1;
    if (code != '0) fail("zero data does not give the zero codeword");
    if (corr || uncorr || decoded != '0) fail("zero codeword flagged");

    for (int w = 0; w < WORDS; w++) begin
      // Pick a data word, all ones last
      for (int b = 0; b < DATA_W; b++) data[b] = 1'($urandom);
      if (w == WORDS - 1) data = '1;
      #1;
      if (code[DATA_W-1:0] != data) fail("data bits not at the bottom of the codeword");
      if (code != reference_code(data)) begin
        fail($sformatf("codeword %h, want %h", code, reference_code(data)));
      end

      // Clean word
      received = code;
      #1;
      if (decoded != data || corr || uncorr) fail("clean word altered or flagged");
      if (fixed != code) fail("clean codeword altered");

      // Every single flip
      for (int i = 0; i < CODE_W; i++) begin
        received = code;
        received[i] = !received[i];
        #1;
        singles++;
        if (decoded != data) fail($sformatf("single flip of bit %0d not corrected", i));
        if (fixed != code)
          fail($sformatf("single flip of bit %0d not corrected in the codeword", i));
        if (!corr || uncorr)
          fail($sformatf("single flip of bit %0d flagged %0d/%0d", i, corr, uncorr));
      end

      // Every double flip
      for (int i = 0; i < CODE_W; i++) begin
        for (int j = i + 1; j < CODE_W; j++) begin
          received = code;
          received[i] = !received[i];
          received[j] = !received[j];
          #1;
          doubles++;
          if (!uncorr || corr)
            fail($sformatf("double flip of bits %0d,%0d flagged %0d/%0d", i, j, corr, uncorr));
        end
      end
    end
    $display("width %0d: %0d check bits, %0d single and %0d double flips, %0d failures", DATA_W,
             CHECK_W, singles, doubles, failures);
    done = 1'b1;
  end

endmodule

module tb_secded;

  localparam int NUM = 7;
  logic [NUM-1:0] done;
  int failures[NUM];

  tb_secded_width #(
      .DATA_W(8),
      .WORDS (8)
  ) u_w8 (
      .done(done[0]),
      .failures(failures[0])
  );
  tb_secded_width #(
      .DATA_W(11),
      .WORDS (8)
  ) u_w11 (
      .done(done[1]),
      .failures(failures[1])
  );
  tb_secded_width #(
      .DATA_W(16),
      .WORDS (8)
  ) u_w16 (
      .done(done[2]),
      .failures(failures[2])
  );
  tb_secded_width #(
      .DATA_W(64),
      .WORDS (4)
  ) u_w64 (
      .done(done[3]),
      .failures(failures[3])
  );
  tb_secded_width #(
      .DATA_W(83),
      .WORDS (3)
  ) u_w83 (
      .done(done[4]),
      .failures(failures[4])
  );
  tb_secded_width #(
      .DATA_W(512),
      .WORDS (1)
  ) u_w512 (
      .done(done[5]),
      .failures(failures[5])
  );
  tb_secded_width #(
      .DATA_W(600),
      .WORDS (1)
  ) u_w600 (
      .done(done[6]),
      .failures(failures[6])
  );

  initial begin
    int total;
    $display("secded: checking widths 8, 11, 16, 64, 83, 512 and 600");
    wait (&done);
    total = 0;
    foreach (failures[i]) total += failures[i];
    if (total == 0) begin
      $display("PASS secded");
    end else begin
      $display("FAIL secded: %0d mismatches", total);
      $fatal(1);
    end
    $finish;
  end

endmodule
