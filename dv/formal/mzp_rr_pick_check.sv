// Round-robin picker check

module mzp_rr_pick_check #(
    parameter int unsigned N = 40,
    localparam int unsigned IDX_W = $clog2(N)
) (
    input logic clk,
    input logic rst_n,
    input logic [N-1:0] req,
    input logic [N-1:0] mask,
    input logic [IDX_W-1:0] ptr
);

  logic pick_valid;
  logic [IDX_W-1:0] pick;
  logic started = 1'b0;
  logic [1:0] age;
  logic [N-1:0] want_q[2];
  logic [IDX_W-1:0] ptr_q[2];
  logic [N-1:0] want;
  logic [IDX_W-1:0] from;
  logic skipped;

  mzp_rr_pick #(
      .N(N)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (req),
      .mask      (mask),
      .ptr       (ptr),
      .pick_valid(pick_valid),
      .pick      (pick)
  );

  // Delay the request to the picker's latency
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age <= '0;
      want_q[0] <= '0;
      want_q[1] <= '0;
      ptr_q[0] <= '0;
      ptr_q[1] <= '0;
    end else begin
      if (age != 2'd2) age <= age + 1'b1;
      want_q[0] <= req & mask;
      want_q[1] <= want_q[0];
      ptr_q[0] <= ptr;
      ptr_q[1] <= ptr_q[0];
    end
  end

  always_ff @(posedge clk) started <= 1'b1;

  assign want = want_q[1];
  assign from = ptr_q[1];

  // Look for a wanted entry that the pick passed over
  always_comb begin
    skipped = 1'b0;
    for (int unsigned k = 1; k < N; k++) begin
      int unsigned idx;
      idx = (int'(from) + k) % N;
      if (idx == int'(pick)) break;
      if (want[idx]) skipped = 1'b1;
    end
  end

`ifdef FORMAL
  always_comb begin
    if (!started) assume (!rst_n);
    assume (int'(ptr) < N);
  end
`endif

  // Properties, in the one-expression form the proof tools take
  p_valid :
  assert property (@(posedge clk) !(started && rst_n && (age == 2'd2)) || (pick_valid == |want));
  p_wanted :
  assert property (@(posedge clk) !(started && rst_n && (age == 2'd2) && pick_valid) ||
      want[pick]);
  p_first_after_pointer :
  assert property (@(posedge clk) !(started && rst_n && (age == 2'd2) && pick_valid) ||
      !skipped);

  // The same properties as implications, for the simulator
`ifndef FORMAL
  a_valid :
  assert property (@(posedge clk) disable iff (!rst_n) age == 2'd2 |-> pick_valid == |want);
  a_first_after_pointer :
  assert property (@(posedge clk) disable iff (!rst_n) (age == 2'd2) && pick_valid |->
      want[pick] && !skipped);
`endif

endmodule
