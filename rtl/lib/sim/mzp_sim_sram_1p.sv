// Simulation model of a single-port SRAM macro

module mzp_sim_sram_1p #(
    parameter int unsigned DEPTH = 1024,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned AW = $clog2(DEPTH)
) (
    input  logic             clk,
    input  logic             men,
    input  logic             wen,
    input  logic             ren,
    input  logic [   AW-1:0] addr,
    input  logic [WIDTH-1:0] din,
    input  logic [WIDTH-1:0] bm,
    output logic [WIDTH-1:0] dout,
    input  logic             bist_en,
    input  logic             bist_clk,
    input  logic             bist_men,
    input  logic             bist_wen,
    input  logic             bist_ren,
    input  logic [   AW-1:0] bist_addr,
    input  logic [WIDTH-1:0] bist_din,
    input  logic [WIDTH-1:0] bist_bm
);

  logic [WIDTH-1:0] array[DEPTH];
  string load_path;
  logic [63:0] load_image[int unsigned];
  logic write;
  logic [AW-1:0] write_addr;
  logic [WIDTH-1:0] write_mask;
  logic [WIDTH-1:0] write_data;
  logic [AW-1:0] port_addr;

  // Fill the array with random contents, so only initialization clears it
  initial begin
    for (int unsigned i = 0; i < DEPTH; i++) array[i] = WIDTH'({$urandom, $urandom});
  end

  assign port_addr = bist_en ? bist_addr : addr;

  mzp_sim_sram_port #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_port (
      .clk       (bist_en ? bist_clk : clk),
      .men       (bist_en ? bist_men : men),
      .wen       (bist_en ? bist_wen : wen),
      .ren       (bist_en ? bist_ren : ren),
      .addr      (port_addr),
      .din       (bist_en ? bist_din : din),
      .bm        (bist_en ? bist_bm : bm),
      .dout      (dout),
      .write     (write),
      .write_addr(write_addr),
      .write_mask(write_mask),
      .write_data(write_data),
      .array_word(array[port_addr])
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

  // Write the unmasked bits
  always @(posedge clk) begin
    if (write) array[write_addr] <= (array[write_addr] & ~write_mask) | (write_data & write_mask);
  end

endmodule
