// Line scheduler progress properties

bind mzp_linesched mzp_sched_progress_props #(
    .N(NUM_IF)
) u_progress (
    .clk  (clk),
    .rst_n(rst_n),
    .ready(ready_if),
    .start(turn_start),
    .pick (if_pick)
);
