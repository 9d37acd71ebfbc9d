// Simulation model of one SRAM macro port

module mzp_sim_sram_port #(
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
    // Array access of the owning macro
    output logic             write,
    output logic [   AW-1:0] write_addr,
    output logic [WIDTH-1:0] write_mask,
    output logic [WIDTH-1:0] write_data,
    input  logic [WIDTH-1:0] array_word
);

  // Present the masked write to the array
  assign write = men && wen;
  assign write_addr = addr;
  assign write_mask = bm;
  assign write_data = din;

  // Read, or write through when both enables are set
  always_ff @(posedge clk) begin
    if (men && wen && ren) begin
      dout <= (array_word & ~bm) | (din & bm);
    end else if (men && ren) begin
      dout <= array_word;
    end
  end

endmodule
