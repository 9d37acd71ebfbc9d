// Two-port SRAM macro tile

module mzp_sram_2p_tile #(
    parameter int unsigned DEPTH = 1024,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned AW = $clog2(DEPTH)
) (
    input  logic             clk,
    input  logic             wr_en,
    input  logic [   AW-1:0] wr_addr,
    input  logic [WIDTH-1:0] wr_data,
    input  logic             rd_en,
    input  logic [   AW-1:0] rd_addr,
    output logic [WIDTH-1:0] rd_data
);

  // Port A writes and port B reads
  logic [WIDTH-1:0] unused_dout;

  `define MZP_SRAM_2P_PORTS \
        .A_CLK(clk), \
        .A_MEN(wr_en), \
        .A_WEN(wr_en), \
        .A_REN(1'b0), \
        .A_ADDR(wr_addr), \
        .A_DIN(wr_data), \
        .A_DLY(1'b1), \
        .A_DOUT(unused_dout), \
        .B_CLK(clk), \
        .B_MEN(rd_en), \
        .B_WEN(1'b0), \
        .B_REN(rd_en), \
        .B_ADDR(rd_addr), \
        .B_DIN('0), \
        .B_DLY(1'b1), \
        .B_DOUT(rd_data)

  `define MZP_SRAM_2P_BM(NAME) \
    NAME u_macro ( \
        `MZP_SRAM_2P_PORTS, \
        .A_BM({WIDTH{1'b1}}), \
        .A_BIST_CLK(1'b0), \
        .A_BIST_EN(1'b0), \
        .A_BIST_MEN(1'b0), \
        .A_BIST_WEN(1'b0), \
        .A_BIST_REN(1'b0), \
        .A_BIST_ADDR('0), \
        .A_BIST_DIN('0), \
        .A_BIST_BM('0), \
        .B_BM('0), \
        .B_BIST_CLK(1'b0), \
        .B_BIST_EN(1'b0), \
        .B_BIST_MEN(1'b0), \
        .B_BIST_WEN(1'b0), \
        .B_BIST_REN(1'b0), \
        .B_BIST_ADDR('0), \
        .B_BIST_DIN('0), \
        .B_BIST_BM('0) \
    );

  // Select the macro
  generate
    if (DEPTH == 64 && WIDTH == 22) begin : g_64x22
      RM_IHPSG13_2P_64x22_c2 u_macro (`MZP_SRAM_2P_PORTS);
    end else if (DEPTH == 64 && WIDTH == 32) begin : g_64x32
      RM_IHPSG13_2P_64x32_c2 u_macro (`MZP_SRAM_2P_PORTS);
    end else if (DEPTH == 256 && WIDTH == 8) begin : g_256x8
      `MZP_SRAM_2P_BM(RM_IHPSG13_2P_256x8_c2_bm_bist)
    end else if (DEPTH == 256 && WIDTH == 16) begin : g_256x16
      `MZP_SRAM_2P_BM(RM_IHPSG13_2P_256x16_c2_bm_bist)
    end else if (DEPTH == 256 && WIDTH == 32) begin : g_256x32
      `MZP_SRAM_2P_BM(RM_IHPSG13_2P_256x32_c2_bm_bist)
    end else if (DEPTH == 512 && WIDTH == 8) begin : g_512x8
      `MZP_SRAM_2P_BM(RM_IHPSG13_2P_512x8_c2_bm_bist)
    end else if (DEPTH == 512 && WIDTH == 16) begin : g_512x16
      `MZP_SRAM_2P_BM(RM_IHPSG13_2P_512x16_c2_bm_bist)
    end else if (DEPTH == 512 && WIDTH == 32) begin : g_512x32
      `MZP_SRAM_2P_BM(RM_IHPSG13_2P_512x32_c2_bm_bist)
    end else if (DEPTH == 1024 && WIDTH == 16) begin : g_1024x16
      `MZP_SRAM_2P_BM(RM_IHPSG13_2P_1024x16_c2_bm_bist)
    end else if (DEPTH == 1024 && WIDTH == 32) begin : g_1024x32
      `MZP_SRAM_2P_BM(RM_IHPSG13_2P_1024x32_c2_bm_bist)
    end else begin : g_no_macro
      $error("mzp_sram_2p_tile: no two-port macro of %0d x %0d", DEPTH, WIDTH);
    end
  endgenerate

  `undef MZP_SRAM_2P_BM
  `undef MZP_SRAM_2P_PORTS

endmodule
