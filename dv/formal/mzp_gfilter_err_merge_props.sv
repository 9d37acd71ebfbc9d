// Error report merge pointer properties

module mzp_gfilter_err_merge_props #(
    parameter int unsigned SOURCES  = 4,
    parameter int unsigned SOURCE_W = 2
) (
    input logic                clk,
    input logic                rst_n,
    input logic [SOURCE_W-1:0] last,
    input logic                pick_valid,
    input logic [SOURCE_W-1:0] pick
);

  // Keep the round-robin pointer and the pick on a source
  a_last_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(last) < SOURCES);
  a_pick_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid |-> 32'(pick) < SOURCES);

endmodule

bind mzp_gfilter_err_merge mzp_gfilter_err_merge_props #(
    .SOURCES (SOURCES),
    .SOURCE_W(SOURCE_W)
) u_props (
    .clk       (clk),
    .rst_n     (rst_n),
    .last      (last),
    .pick_valid(pick_valid),
    .pick      (pick)
);
