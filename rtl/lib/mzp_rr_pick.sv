// Round-robin picker

module mzp_rr_pick #(
    parameter  int unsigned N     = 256,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [    N-1:0] req,
    input  logic [    N-1:0] mask,
    input  logic [IDX_W-1:0] ptr,
    output logic             pick_valid,
    output logic [IDX_W-1:0] pick
);

  localparam int unsigned GROUP_W = 16;
  localparam int unsigned NUM_GROUPS = (N + GROUP_W - 1) / GROUP_W;
  localparam int unsigned PAD_N = NUM_GROUPS * GROUP_W;

  logic [PAD_N-1:0] want;
  logic [PAD_N-1:0] after_ptr;
  logic [NUM_GROUPS-1:0] late_any_d;
  logic [NUM_GROUPS-1:0] any_d;
  logic [NUM_GROUPS-1:0][3:0] late_first_d;
  logic [NUM_GROUPS-1:0][3:0] first_d;
  logic [NUM_GROUPS-1:0] late_any_q;
  logic [NUM_GROUPS-1:0] any_q;
  logic [NUM_GROUPS-1:0][3:0] late_first_q;
  logic [NUM_GROUPS-1:0][3:0] first_q;
  logic pick_valid_d;
  logic [IDX_W-1:0] pick_d;

  // Mark the entries after the pointer
  always_comb begin
    want = '0;
    want[N-1:0] = req & mask;
    for (int i = 0; i < PAD_N; i++) after_ptr[i] = (i > int'(ptr));
  end

  // Find the first entry of each group, after the pointer and overall
  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      late_any_d[g] = 1'b0;
      any_d[g] = 1'b0;
      late_first_d[g] = '0;
      first_d[g] = '0;
      for (int b = GROUP_W - 1; b >= 0; b--) begin
        if (want[g*GROUP_W+b] && after_ptr[g*GROUP_W+b]) begin
          late_any_d[g]   = 1'b1;
          late_first_d[g] = 4'(b);
        end
        if (want[g*GROUP_W+b]) begin
          any_d[g]   = 1'b1;
          first_d[g] = 4'(b);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_any_q <= '0;
      any_q <= '0;
      late_first_q <= '0;
      first_q <= '0;
    end else begin
      late_any_q <= late_any_d;
      any_q <= any_d;
      late_first_q <= late_first_d;
      first_q <= first_d;
    end
  end

  // Take the first group after the pointer, else wrap to the first group
  always_comb begin
    pick_valid_d = |any_q;
    pick_d = '0;
    for (int g = NUM_GROUPS - 1; g >= 0; g--) begin
      if (any_q[g] && !(|late_any_q)) pick_d = IDX_W'(g * GROUP_W + int'(first_q[g]));
    end
    for (int g = NUM_GROUPS - 1; g >= 0; g--) begin
      if (late_any_q[g]) pick_d = IDX_W'(g * GROUP_W + int'(late_first_q[g]));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid <= 1'b0;
      pick <= '0;
    end else begin
      pick_valid <= pick_valid_d;
      pick <= pick_d;
    end
  end

  // Assertions
  a_pick_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid |-> int'(pick) < N);

endmodule
