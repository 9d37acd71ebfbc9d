// Fabric scheduler progress properties

bind mzp_fabsched mzp_sched_progress_props #(
    .N(NUM_VOQ)
) u_progress (
    .clk  (clk),
    .rst_n(rst_n),
    .ready(serve_req & pace_ok),
    .start(burst_start || next_start),
    .pick (serve_pick)
);
