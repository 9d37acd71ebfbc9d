// Single-port array of tiled macros

module mzp_ram_sp_store #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64,
    localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk,
    input  logic             en,
    input  logic             we,
    input  logic             all_rows,
    input  logic [   AW-1:0] addr,
    input  logic [WIDTH-1:0] wdata,
    output logic [WIDTH-1:0] rdata
);

  import mzp_sram_pkg::*;

  localparam mzp_sram_shape_t SHAPE = pick_1p(DEPTH, WIDTH);
  localparam int unsigned TILE_DEPTH = SHAPE.depth;
  localparam int unsigned TILE_WIDTH = SHAPE.width;
  localparam int unsigned TILE_AW = $clog2(TILE_DEPTH);
  localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int unsigned COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned PAD_W = COLUMNS * TILE_WIDTH;

  logic [PAD_W-1:0] wdata_padded;
  logic [ROWS-1:0][PAD_W-1:0] row_rdata;
  logic [ROWS-1:0] row_en;
  logic [TILE_AW-1:0] tile_addr;
  logic [ROW_W-1:0] row;
  logic [ROW_W-1:0] row_q;

  assign wdata_padded = PAD_W'(wdata);

  // Split the address into row and tile address
  generate
    if (ROWS > 1) begin : g_rows
      assign row = ROW_W'(addr >> TILE_AW);
      assign tile_addr = addr[TILE_AW-1:0];
    end else begin : g_one_row
      assign row = '0;
      assign tile_addr = TILE_AW'(addr);
    end
  endgenerate

  // Enable the addressed row, or every row for a broadcast write
  always_comb begin
    for (int unsigned r = 0; r < ROWS; r++) begin
      row_en[r] = en && ((we && all_rows) || (row == ROW_W'(r)));
    end
  end

  generate
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        mzp_sram_1p_tile #(
            .DEPTH(TILE_DEPTH),
            .WIDTH(TILE_WIDTH)
        ) u_tile (
            .clk  (clk),
            .en   (row_en[r]),
            .we   (we),
            .addr (tile_addr),
            .wdata(wdata_padded[c*TILE_WIDTH+:TILE_WIDTH]),
            .rdata(row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
        );
      end
    end
  endgenerate

  // Remember the row of a read for the output select
  always_ff @(posedge clk) begin
    if (en && !we) row_q <= row;
  end

  assign rdata = row_rdata[row_q][WIDTH-1:0];

endmodule
