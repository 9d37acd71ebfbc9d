// Interval search of one range field

module mzp_gfilter_search #(
    parameter int unsigned KEY_W = 128,
    parameter int unsigned NUM_BOUNDS = 512,
    parameter int unsigned RAM_ID = 0,
    localparam int unsigned LOG = mzp_gfilter_pkg::log2_of(NUM_BOUNDS),
    localparam int unsigned INDEX_W = LOG + 1,
    localparam int unsigned LEVELS = LOG + 1,
    localparam int unsigned WORD_W = KEY_W + 1
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  mzp_pkg::mzp_ram_ctl_t ram_ctl,
    output mzp_pkg::mzp_ram_err_t ram_err  [LEVELS],
    output logic                  init_done,

    // Lookup entering the first level
    input logic             in_valid,
    input logic             in_bank,
    input logic [KEY_W-1:0] in_key,

    // Interval number, registered
    output logic               out_valid,
    output logic [INDEX_W-1:0] out_index,
    output logic               out_err,

    // Window access to one level of this field, in a cycle in which that level reads nothing
    input  logic                      win_grant,
    input  logic [$clog2(LEVELS)-1:0] win_level,
    input  logic                      win_we,
    input  logic                      win_bank,
    input  logic [           LOG-1:0] win_word,
    input  logic [        WORD_W-1:0] win_wdata,
    output logic                      win_rvalid,
    output logic [        WORD_W-1:0] win_rdata,
    output logic                      win_uncorr
);

  logic [LEVELS:0] valid;
  logic [LEVELS:0] bank;
  logic [LEVELS:0][KEY_W-1:0] key;
  logic [LEVELS:0][INDEX_W-1:0] index;
  logic [LEVELS:0] err;
  logic [LEVELS-1:0] level_init_done;
  logic [LEVELS-1:0] level_rvalid;
  logic [LEVELS-1:0][WORD_W-1:0] level_rdata;
  logic [LEVELS-1:0] level_uncorr;
  logic [KEY_W-1:0] unused_last_key;
  logic unused_last_bank;

  assign valid[0] = in_valid;
  assign bank[0]  = in_bank;
  assign key[0]   = in_key;
  assign index[0] = '0;
  assign err[0]   = 1'b0;

  // Chain the levels, each deciding one bit of the interval number
  for (genvar l = 0; l < LEVELS; l++) begin : g_level
    mzp_gfilter_level #(
        .KEY_W     (KEY_W),
        .NUM_BOUNDS(NUM_BOUNDS),
        .LEVEL     (l),
        .RAM_ID    (RAM_ID)
    ) u_level (
        .clk       (clk),
        .rst_n     (rst_n),
        .ram_ctl   (ram_ctl),
        .ram_err   (ram_err[l]),
        .init_done (level_init_done[l]),
        .in_valid  (valid[l]),
        .in_bank   (bank[l]),
        .in_key    (key[l]),
        .in_index  (index[l]),
        .in_err    (err[l]),
        .out_valid (valid[l+1]),
        .out_bank  (bank[l+1]),
        .out_key   (key[l+1]),
        .out_index (index[l+1]),
        .out_err   (err[l+1]),
        .win_grant (win_grant && (32'(win_level) == l)),
        .win_we    (win_we),
        .win_bank  (win_bank),
        .win_word  (win_word),
        .win_wdata (win_wdata),
        .win_rvalid(level_rvalid[l]),
        .win_rdata (level_rdata[l]),
        .win_uncorr(level_uncorr[l])
    );
  end

  assign init_done = &level_init_done;
  assign unused_last_key = key[LEVELS];
  assign unused_last_bank = bank[LEVELS];

  // Register the interval number
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_index <= '0;
      out_err   <= 1'b0;
    end else begin
      out_valid <= valid[LEVELS];
      out_index <= index[LEVELS];
      out_err   <= err[LEVELS];
    end
  end

  // Merge window read data of the levels, of which at most one answers
  always_comb begin
    win_rvalid = |level_rvalid;
    win_uncorr = |level_uncorr;
    win_rdata  = '0;
    for (int unsigned l = 0; l < LEVELS; l++) win_rdata = win_rdata | level_rdata[l];
  end

  // Assertions
  a_one_window_answer :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(level_rvalid));

endmodule
