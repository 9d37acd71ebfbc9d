// Backdoor loads of the table RAMs

interface mzp_top_backdoor_if (
    input logic clk
);

  import mzp_sram_pkg::*;

  // Widest data word and codeword that a load takes
  localparam int unsigned WORD_W = 576;
  typedef logic [WORD_W-1:0] word_t;

  // Design instance, whose path the bench sets
  string dut_path;

  // Codeword from the definition of the code: data bit j at the j-th position from 3 that is not
  // a power of two, Hamming bit i over the positions with bit i set, then overall parity
  function automatic word_t secded_code(word_t data, int unsigned data_w);
    int unsigned hamming_w;
    int unsigned position;
    logic [15:0] hamming;
    logic parity;
    word_t word;
    hamming_w = 1;
    while ((1 << hamming_w) < data_w + hamming_w + 1) hamming_w++;
    word = data & ((word_t'(1) << data_w) - 1);
    hamming = '0;
    position = 3;
    for (int unsigned j = 0; j < data_w; j++) begin
      while ((position & (position - 1)) == 0) position++;
      for (int unsigned i = 0; i < hamming_w; i++) begin
        if (position[i]) hamming[i] ^= word[j];
      end
      position++;
    end
    parity = ^{hamming, word};
    return (word_t'(parity) << (data_w + hamming_w)) | (word_t'(hamming) << data_w) | word;
  endfunction

  function automatic int unsigned code_width(int unsigned data_w);
    int unsigned hamming_w;
    hamming_w = 1;
    while ((1 << hamming_w) < data_w + hamming_w + 1) hamming_w++;
    return data_w + hamming_w + 1;
  endfunction

  // Whether a wrapper keeps its array in flops, where the backdoor cannot reach it
  function automatic bit in_flops(int unsigned depth, int unsigned data_w);
    return use_flops(depth, code_width(data_w));
  endfunction

  // Encode the words of one RAM wrapper and split each codeword across the macro tiles that hold
  // it, as images for the macro models. Returns an empty string, or why the RAM cannot be loaded.
  function automatic string stage(string ram, int unsigned depth, int unsigned data_w,
                                  int unsigned addrs[$], word_t words[$]);
    mzp_sram_shape_t shape;
    int unsigned code_w;
    int unsigned columns;
    int unsigned row;
    word_t code;
    word_t tile_mask;
    string tiles[int unsigned];
    code_w = code_width(data_w);
    if (code_w > WORD_W) return $sformatf("%s has codewords of %0d bits", ram, code_w);
    if (in_flops(depth, data_w)) return $sformatf("%s is held in flops, not in macros", ram);
    shape = pick_1p(depth, code_w);
    columns = (code_w + shape.width - 1) / shape.width;
    tile_mask = (word_t'(1) << shape.width) - 1;
    foreach (addrs[i]) begin
      if (addrs[i] >= depth) return $sformatf("%s has no word %0d", ram, addrs[i]);
      code = secded_code(words[i], data_w);
      row = addrs[i] / shape.depth;
      for (int unsigned c = 0; c < columns; c++) begin
        if (!tiles.exists(row * columns + c)) begin
          tiles[row*columns+c] = $sformatf(
              "%s.%s.g_macros.u_store.g_row[%0d].g_column[%0d].u_tile.g_%0dx%0d.u_macro.u_model",
              dut_path, ram, row, c, shape.depth, shape.width);
        end
        mzp_sim_sram_load_pkg::images[tiles[row*columns+c]][addrs[i]%shape.depth] =
            64'((code >> (c * shape.width)) & tile_mask);
      end
    end
    return "";
  endfunction

  // Let every macro model take its image at once, and return the images that no model took
  task automatic load(output string missed[$]);
    missed.delete();
    @(negedge clk);
    mzp_sim_sram_load_pkg::requests++;
    @(posedge clk);
    foreach (mzp_sim_sram_load_pkg::images[path]) missed.push_back(path);
    mzp_sim_sram_load_pkg::images.delete();
  endtask

endinterface
