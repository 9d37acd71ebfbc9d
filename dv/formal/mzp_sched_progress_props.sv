// Scheduler progress properties

module mzp_sched_progress_props #(
    parameter int unsigned N = 8,
    parameter int unsigned BOUND = N - 1,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1,
    localparam int unsigned WAIT_W = $clog2(BOUND + 2) + 1
) (
    input logic clk,
    input logic rst_n,
    input logic [N-1:0] ready,
    input logic start,
    input logic [IDX_W-1:0] pick
);

  logic [N-1:0][WAIT_W-1:0] waits;
  logic [N-1:0] over;

  // Count the starts of others while a client stays ready, and clear on its own start
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waits <= '0;
    end else begin
      for (int i = 0; i < N; i++) begin
        if (!ready[i] || (start && (32'(pick) == i))) waits[i] <= '0;
        else if (start && (waits[i] <= WAIT_W'(BOUND))) waits[i] <= waits[i] + 1'b1;
      end
    end
  end

  always_comb begin
    for (int i = 0; i < N; i++) over[i] = waits[i] > WAIT_W'(BOUND);
  end

  // Properties, in the one-expression form the proof tools take
  p_start_ready :
  assert property (@(posedge clk) !(rst_n && start) || ready[pick]);
  p_served_within_bound :
  assert property (@(posedge clk) !rst_n || (over == '0));

  // The same properties as implications, for the simulator
`ifndef FORMAL
  int unsigned starts = 0;
  int unsigned longest = 0;

  // Report the longest wait seen against the bound
  always @(posedge clk) begin
    if (rst_n && start) starts++;
    for (int i = 0; i < N; i++) if (rst_n && (32'(waits[i]) > longest)) longest = 32'(waits[i]);
  end

  final
    $display("progress %m: %0d starts, longest wait %0d of %0d allowed", starts, longest, BOUND);

  a_start_ready :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> ready[pick]);
  a_served_within_bound :
  assert property (@(posedge clk) disable iff (!rst_n) over == '0);
`endif

endmodule
