// Simulation model of a two-port SRAM macro

module mzp_sim_sram_2p #(
    parameter int unsigned DEPTH = 1024,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned AW = $clog2(DEPTH)
) (
    input  logic             a_clk,
    input  logic             a_men,
    input  logic             a_wen,
    input  logic             a_ren,
    input  logic [   AW-1:0] a_addr,
    input  logic [WIDTH-1:0] a_din,
    input  logic [WIDTH-1:0] a_bm,
    output logic [WIDTH-1:0] a_dout,
    input  logic             b_clk,
    input  logic             b_men,
    input  logic             b_wen,
    input  logic             b_ren,
    input  logic [   AW-1:0] b_addr,
    input  logic [WIDTH-1:0] b_din,
    input  logic [WIDTH-1:0] b_bm,
    output logic [WIDTH-1:0] b_dout
);

  logic [WIDTH-1:0] array[DEPTH];
  string load_path;
  logic [63:0] load_image[int unsigned];
  logic a_write;
  logic [AW-1:0] a_write_addr;
  logic [WIDTH-1:0] a_write_mask;
  logic [WIDTH-1:0] a_write_data;
  logic b_write;
  logic [AW-1:0] b_write_addr;
  logic [WIDTH-1:0] b_write_mask;
  logic [WIDTH-1:0] b_write_data;

  // Fill the array with random contents, so only initialization clears it
  initial begin
    for (int unsigned i = 0; i < DEPTH; i++) array[i] = WIDTH'({$urandom, $urandom});
  end

  mzp_sim_sram_port #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_port_a (
      .clk       (a_clk),
      .men       (a_men),
      .wen       (a_wen),
      .ren       (a_ren),
      .addr      (a_addr),
      .din       (a_din),
      .bm        (a_bm),
      .dout      (a_dout),
      .write     (a_write),
      .write_addr(a_write_addr),
      .write_mask(a_write_mask),
      .write_data(a_write_data),
      .array_word(array[a_addr])
  );

  mzp_sim_sram_port #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_port_b (
      .clk       (b_clk),
      .men       (b_men),
      .wen       (b_wen),
      .ren       (b_ren),
      .addr      (b_addr),
      .din       (b_din),
      .bm        (b_bm),
      .dout      (b_dout),
      .write     (b_write),
      .write_addr(b_write_addr),
      .write_mask(b_write_mask),
      .write_data(b_write_data),
      .array_word(array[b_addr])
  );

  // Copy the words that the testbench left under this instance's path
  always @(mzp_sim_sram_load_pkg::requests) begin
    load_path = $sformatf("%m");
    if (mzp_sim_sram_load_pkg::images.exists(load_path)) begin
      load_image = mzp_sim_sram_load_pkg::images[load_path];
      foreach (load_image[word]) array[word] = WIDTH'(load_image[word]);
      mzp_sim_sram_load_pkg::images.delete(load_path);
    end
  end

  // Write the unmasked bits, port B last
  always @(posedge a_clk) begin
    if (a_write && !(b_write && b_write_addr == a_write_addr)) begin
      array[a_write_addr] <= (array[a_write_addr] & ~a_write_mask) | (a_write_data & a_write_mask);
    end
    if (b_write) begin
      array[b_write_addr] <= (array[b_write_addr] & ~b_write_mask) | (b_write_data & b_write_mask);
    end
  end

endmodule
