// Round-robin port merge

module mzp_oseg_arb #(
    parameter type T = logic [7:0],
    parameter int unsigned N = 3,
    parameter bit OUT_REG = 1'b1,
    localparam int unsigned IW = (N > 1) ? $clog2(N) : 1
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [N-1:0] req_valid,
    output logic [N-1:0] req_grant,
    input  T             req_data [N],
    output logic         out_valid,
    input  logic         out_ready,
    output T             out_data
);

  logic [IW-1:0] last_q;
  logic [IW-1:0] pick;
  logic [IW-1:0] grant_pick;
  logic found;
  logic take;
  T pick_data;

  // Take the first requester after the last winner
  always_comb begin
    pick  = last_q;
    found = 1'b0;
    for (int unsigned step = 1; step <= N; step++) begin
      logic [IW-1:0] index;
      index = IW'((32'(last_q) + step) % N);
      if (!found && req_valid[index]) begin
        found = 1'b1;
        pick  = index;
      end
    end
  end

  // Select by comparison, so that an index past N never reads
  always_comb begin
    pick_data = req_data[0];
    for (int unsigned i = 1; i < N; i++) begin
      if (grant_pick == IW'(i)) pick_data = req_data[i];
    end
  end

  always_comb begin
    req_grant = '0;
    if (take) req_grant[grant_pick] = 1'b1;
  end

  if (OUT_REG) begin : g_registered
    // Register the winner, taking a new one whenever the output is free
    assign grant_pick = pick;
    assign take = found && (!out_valid || out_ready);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        out_valid <= 1'b0;
        last_q    <= IW'(N - 1);
      end else if (!out_valid || out_ready) begin
        out_valid <= found;
        if (found) last_q <= pick;
      end
    end

    always_ff @(posedge clk) begin
      if (take) out_data <= pick_data;
    end
  end else begin : g_direct
    logic held_q;
    logic [IW-1:0] held_pick_q;

    // Offer the winner in the same cycle and hold it until it is taken
    assign grant_pick = held_q ? held_pick_q : pick;
    assign out_valid = held_q || found;
    assign out_data = pick_data;
    assign take = out_valid && out_ready;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_q <= 1'b0;
        held_pick_q <= '0;
        last_q <= IW'(N - 1);
      end else begin
        held_q <= out_valid && !out_ready;
        held_pick_q <= grant_pick;
        if (take) last_q <= grant_pick;
      end
    end
  end

  // Assertions
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));
  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(req_grant));
  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (req_grant & ~req_valid) == '0);

endmodule
