// Two-port array of tiled macros

module mzp_ram_tp_store #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64,
    localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk,
    input  logic             wr_en,
    input  logic             wr_all_rows,
    input  logic [   AW-1:0] wr_addr,
    input  logic [WIDTH-1:0] wr_data,
    input  logic             rd_en,
    input  logic [   AW-1:0] rd_addr,
    output logic [WIDTH-1:0] rd_data
);

  import mzp_sram_pkg::*;

  localparam mzp_sram_shape_t SHAPE = pick_2p(DEPTH, WIDTH);
  localparam int unsigned TILE_DEPTH = SHAPE.depth;
  localparam int unsigned TILE_WIDTH = SHAPE.width;
  localparam int unsigned TILE_AW = $clog2(TILE_DEPTH);
  localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int unsigned COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned PAD_W = COLUMNS * TILE_WIDTH;

  logic [PAD_W-1:0] wr_data_padded;
  logic [ROWS-1:0][PAD_W-1:0] row_rd_data;
  logic [ROWS-1:0] row_wr_en;
  logic [ROWS-1:0] row_rd_en;
  logic [TILE_AW-1:0] tile_wr_addr;
  logic [TILE_AW-1:0] tile_rd_addr;
  logic [ROW_W-1:0] wr_row;
  logic [ROW_W-1:0] rd_row;
  logic [ROW_W-1:0] rd_row_q;

  assign wr_data_padded = PAD_W'(wr_data);

  // Split the addresses into row and tile address
  generate
    if (ROWS > 1) begin : g_rows
      assign wr_row = ROW_W'(wr_addr >> TILE_AW);
      assign rd_row = ROW_W'(rd_addr >> TILE_AW);
      assign tile_wr_addr = wr_addr[TILE_AW-1:0];
      assign tile_rd_addr = rd_addr[TILE_AW-1:0];
    end else begin : g_one_row
      assign wr_row = '0;
      assign rd_row = '0;
      assign tile_wr_addr = TILE_AW'(wr_addr);
      assign tile_rd_addr = TILE_AW'(rd_addr);
    end
  endgenerate

  // Enable the addressed rows, or every row for a broadcast write
  always_comb begin
    for (int unsigned r = 0; r < ROWS; r++) begin
      row_wr_en[r] = wr_en && (wr_all_rows || (wr_row == ROW_W'(r)));
      row_rd_en[r] = rd_en && (rd_row == ROW_W'(r));
    end
  end

  generate
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        mzp_sram_2p_tile #(
            .DEPTH(TILE_DEPTH),
            .WIDTH(TILE_WIDTH)
        ) u_tile (
            .clk    (clk),
            .wr_en  (row_wr_en[r]),
            .wr_addr(tile_wr_addr),
            .wr_data(wr_data_padded[c*TILE_WIDTH+:TILE_WIDTH]),
            .rd_en  (row_rd_en[r]),
            .rd_addr(tile_rd_addr),
            .rd_data(row_rd_data[r][c*TILE_WIDTH+:TILE_WIDTH])
        );
      end
    end
  endgenerate

  // Remember the row of a read for the output select
  always_ff @(posedge clk) begin
    if (rd_en) rd_row_q <= rd_row;
  end

  assign rd_data = row_rd_data[rd_row_q][WIDTH-1:0];

endmodule
