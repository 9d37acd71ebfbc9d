// Lowest-rule priority encoder

module mzp_gfilter_encode #(
    parameter int unsigned N = 256,
    localparam int unsigned INDEX_W = $clog2(N)
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] match,

    // Two cycles after match
    output logic               hit,
    output logic [INDEX_W-1:0] index
);

  localparam int unsigned GROUP_W = 16;
  localparam int unsigned GROUPS = (N + GROUP_W - 1) / GROUP_W;
  localparam int unsigned PAD_N = GROUPS * GROUP_W;
  localparam int unsigned OFFSET_W = $clog2(GROUP_W);

  logic [PAD_N-1:0] padded;
  logic [GROUPS-1:0] group_any;
  logic [GROUPS-1:0][OFFSET_W-1:0] group_first;
  logic [GROUPS-1:0] group_any_q;
  logic [GROUPS-1:0][OFFSET_W-1:0] group_first_q;
  logic hit_d;
  logic [INDEX_W-1:0] index_d;

  assign padded = PAD_N'(match);

  // Find the lowest set bit of each group of 16
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      group_any[g]   = 1'b0;
      group_first[g] = '0;
      for (int b = GROUP_W - 1; b >= 0; b--) begin
        if (padded[g*GROUP_W+b]) begin
          group_any[g]   = 1'b1;
          group_first[g] = OFFSET_W'(b);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_any_q   <= '0;
      group_first_q <= '0;
    end else begin
      group_any_q   <= group_any;
      group_first_q <= group_first;
    end
  end

  // Pick the lowest group with a set bit
  always_comb begin
    hit_d   = |group_any_q;
    index_d = '0;
    for (int g = GROUPS - 1; g >= 0; g--) begin
      if (group_any_q[g]) index_d = INDEX_W'(g * GROUP_W + int'(group_first_q[g]));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit   <= 1'b0;
      index <= '0;
    end else begin
      hit   <= hit_d;
      index <= index_d;
    end
  end

  // Assertions
  a_index_range :
  assert property (@(posedge clk) disable iff (!rst_n) hit |-> 32'(index) < N);
  a_hit_follows :
  assert property (@(posedge clk) disable iff (!rst_n) (|match) |-> ##2 hit);

endmodule
