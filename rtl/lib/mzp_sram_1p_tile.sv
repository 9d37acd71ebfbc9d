// Single-port SRAM macro tile

module mzp_sram_1p_tile #(
    parameter int unsigned DEPTH = 1024,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned AW = $clog2(DEPTH)
) (
    input  logic             clk,
    input  logic             en,
    input  logic             we,
    input  logic [   AW-1:0] addr,
    input  logic [WIDTH-1:0] wdata,
    output logic [WIDTH-1:0] rdata
);

  logic read;

  assign read = en && !we;

  // The BIST port stays disabled and the delay pin is tied high as the datasheet requires
  `define MZP_SRAM_1P_BM(NAME) \
    NAME u_macro ( \
        .A_CLK(clk), \
        .A_MEN(en), \
        .A_WEN(we), \
        .A_REN(read), \
        .A_ADDR(addr), \
        .A_DIN(wdata), \
        .A_DLY(1'b1), \
        .A_DOUT(rdata), \
        .A_BM({WIDTH{1'b1}}), \
        .A_BIST_CLK(1'b0), \
        .A_BIST_EN(1'b0), \
        .A_BIST_MEN(1'b0), \
        .A_BIST_WEN(1'b0), \
        .A_BIST_REN(1'b0), \
        .A_BIST_ADDR('0), \
        .A_BIST_DIN('0), \
        .A_BIST_BM('0) \
    );

  // Select the macro
  generate
    if (DEPTH == 64 && WIDTH == 64) begin : g_64x64
      `MZP_SRAM_1P_BM(RM_IHPSG13_1P_64x64_c2_bm_bist)
    end else if (DEPTH == 256 && WIDTH == 8) begin : g_256x8
      `MZP_SRAM_1P_BM(RM_IHPSG13_1P_256x8_c3_bm_bist)
    end else if (DEPTH == 256 && WIDTH == 16) begin : g_256x16
      `MZP_SRAM_1P_BM(RM_IHPSG13_1P_256x16_c2_bm_bist)
    end else if (DEPTH == 256 && WIDTH == 32) begin : g_256x32
      `MZP_SRAM_1P_BM(RM_IHPSG13_1P_256x32_c2_bm_bist)
    end else if (DEPTH == 256 && WIDTH == 48) begin : g_256x48
      `MZP_SRAM_1P_BM(RM_IHPSG13_1P_256x48_c2_bm_bist)
    end else if (DEPTH == 256 && WIDTH == 64) begin : g_256x64
      `MZP_SRAM_1P_BM(RM_IHPSG13_1P_256x64_c2_bm_bist)
    end else if (DEPTH == 512 && WIDTH == 8) begin : g_512x8
      `MZP_SRAM_1P_BM(RM_IHPSG13_1P_512x8_c3_bm_bist)
    end else if (DEPTH == 512 && WIDTH == 16) begin : g_512x16
      `MZP_SRAM_1P_BM(RM_IHPSG13_1P_512x16_c2_bm_bist)
    end else if (DEPTH == 512 && WIDTH == 32) begin : g_512x32
      `MZP_SRAM_1P_BM(RM_IHPSG13_1P_512x32_c2_bm_bist)
    end else if (DEPTH == 512 && WIDTH == 64) begin : g_512x64
      `MZP_SRAM_1P_BM(RM_IHPSG13_1P_512x64_c2_bm_bist)
    end else if (DEPTH == 1024 && WIDTH == 8) begin : g_1024x8
      `MZP_SRAM_1P_BM(RM_IHPSG13_1P_1024x8_c2_bm_bist)
    end else if (DEPTH == 1024 && WIDTH == 16) begin : g_1024x16
      `MZP_SRAM_1P_BM(RM_IHPSG13_1P_1024x16_c2_bm_bist)
    end else if (DEPTH == 1024 && WIDTH == 32) begin : g_1024x32
      `MZP_SRAM_1P_BM(RM_IHPSG13_1P_1024x32_c2_bm_bist)
    end else if (DEPTH == 1024 && WIDTH == 64) begin : g_1024x64
      `MZP_SRAM_1P_BM(RM_IHPSG13_1P_1024x64_c2_bm_bist)
    end else if (DEPTH == 2048 && WIDTH == 64) begin : g_2048x64
      `MZP_SRAM_1P_BM(RM_IHPSG13_1P_2048x64_c2_bm_bist)
    end else if (DEPTH == 4096 && WIDTH == 8) begin : g_4096x8
      `MZP_SRAM_1P_BM(RM_IHPSG13_1P_4096x8_c3_bm_bist)
    end else if (DEPTH == 4096 && WIDTH == 16) begin : g_4096x16
      `MZP_SRAM_1P_BM(RM_IHPSG13_1P_4096x16_c3_bm_bist)
    end else if (DEPTH == 8192 && WIDTH == 32) begin : g_8192x32
      RM_IHPSG13_1P_8192x32_c4 u_macro (
          .A_CLK (clk),
          .A_MEN (en),
          .A_WEN (we),
          .A_REN (read),
          .A_ADDR(addr),
          .A_DIN (wdata),
          .A_DLY (1'b1),
          .A_DOUT(rdata)
      );
    end else begin : g_no_macro
      $error("mzp_sram_1p_tile: no single-port macro of %0d x %0d", DEPTH, WIDTH);
    end
  endgenerate

  `undef MZP_SRAM_1P_BM

endmodule
