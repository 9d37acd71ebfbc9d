// Simulation model of RM_IHPSG13_1P_8192x32_c4

module RM_IHPSG13_1P_8192x32_c4 (
    input  logic        A_CLK,
    input  logic        A_MEN,
    input  logic        A_WEN,
    input  logic        A_REN,
    input  logic [12:0] A_ADDR,
    input  logic [31:0] A_DIN,
    input  logic        A_DLY,
    output logic [31:0] A_DOUT
);

  mzp_sim_sram_1p #(
      .DEPTH(8192),
      .WIDTH(32)
  ) u_model (
      .clk      (A_CLK),
      .men      (A_MEN),
      .wen      (A_WEN),
      .ren      (A_REN),
      .addr     (A_ADDR),
      .din      (A_DIN),
      .bm       ('1),
      .dout     (A_DOUT),
      .bist_en  (1'b0),
      .bist_clk (1'b0),
      .bist_men (1'b0),
      .bist_wen (1'b0),
      .bist_ren (1'b0),
      .bist_addr('0),
      .bist_din ('0),
      .bist_bm  ('0)
  );

endmodule
