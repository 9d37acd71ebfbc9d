// Two-port SRAM macro stand-in for proofs

module RM_IHPSG13_2P_64x32_c2 (
    input  logic        A_CLK,
    input  logic        A_MEN,
    input  logic        A_WEN,
    input  logic        A_REN,
    input  logic [ 5:0] A_ADDR,
    input  logic [31:0] A_DIN,
    input  logic        A_DLY,
    output logic [31:0] A_DOUT,
    input  logic        B_CLK,
    input  logic        B_MEN,
    input  logic        B_WEN,
    input  logic        B_REN,
    input  logic [ 5:0] B_ADDR,
    input  logic [31:0] B_DIN,
    input  logic        B_DLY,
    output logic [31:0] B_DOUT
);

  logic [31:0] array[64];

  // Write port B last, and read the old word unless the same port writes it
  always_ff @(posedge A_CLK) begin
    if (A_MEN && A_WEN && !(B_MEN && B_WEN && (B_ADDR == A_ADDR))) array[A_ADDR] <= A_DIN;
    if (B_MEN && B_WEN) array[B_ADDR] <= B_DIN;
    if (A_MEN && A_REN) A_DOUT <= (A_WEN) ? A_DIN : array[A_ADDR];
    if (B_MEN && B_REN) B_DOUT <= (B_WEN) ? B_DIN : array[B_ADDR];
  end

endmodule
