// Route node step

module mzp_route_step #(
    localparam int unsigned STRIDE = 4,
    localparam int unsigned PTR_W  = 16
) (
    input  logic [      63:0] word,
    input  logic [STRIDE-1:0] nibble,
    input  logic              last,
    output logic              child_hit,
    output logic              leaf_hit,
    output logic [ PTR_W-1:0] child_index,
    output logic              prefix_hit,
    output logic [ PTR_W-1:0] prefix_index
);

  localparam int unsigned INT_W = 15;
  localparam int unsigned EXT_W = 16;

  logic [INT_W-1:0] internal;
  logic [EXT_W-1:0] external;
  logic [PTR_W-1:0] child_base;
  logic [PTR_W-1:0] result_base;
  logic [3:0] prefix_bit;
  logic [EXT_W-1:0] external_below;
  logic [INT_W-1:0] internal_below;
  logic [4:0] external_count;
  logic [3:0] internal_count;
  logic unused_reserved;

  assign internal = word[14:0];
  assign external = word[30:15];
  assign child_base = word[46:31];
  assign result_base = word[62:47];
  assign unused_reserved = word[63];

  // Count children below the stride value
  always_comb begin
    external_count = '0;
    for (int unsigned i = 0; i < EXT_W; i++) begin
      external_below[i] = external[i] && (i < 32'(nibble));
      external_count = external_count + 5'(external_below[i]);
    end
  end

  assign child_hit = external[nibble] && !last;
  assign leaf_hit = external[nibble] && last;
  assign child_index = child_base + PTR_W'(external_count);

  // Find the longest prefix inside the stride
  always_comb begin
    prefix_hit = 1'b1;
    if (internal[7+nibble[3:1]]) begin
      prefix_bit = 4'(7 + nibble[3:1]);
    end else if (internal[3+nibble[3:2]]) begin
      prefix_bit = 4'(3 + nibble[3:2]);
    end else if (internal[1+nibble[3]]) begin
      prefix_bit = 4'(1 + nibble[3]);
    end else begin
      prefix_bit = '0;
      prefix_hit = internal[0];
    end
  end

  // Count prefixes stored ahead of it
  always_comb begin
    internal_count = '0;
    for (int unsigned i = 0; i < INT_W; i++) begin
      internal_below[i] = internal[i] && (i < 32'(prefix_bit));
      internal_count = internal_count + 4'(internal_below[i]);
    end
  end

  assign prefix_index = result_base + PTR_W'(internal_count);

endmodule
