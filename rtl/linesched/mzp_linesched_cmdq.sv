// Line scheduler calendar command queue

module mzp_linesched_cmdq #(
    parameter type cmd_t = logic,
    parameter int unsigned DEPTH = 8,
    localparam int unsigned CW = $clog2(DEPTH + 1),
    localparam int unsigned PW = $clog2(DEPTH)
) (
    input logic clk,
    input logic rst_n,

    // Two writes in one cycle, the first ahead of the second
    input logic first_valid,
    input cmd_t first,
    input logic second_valid,
    input cmd_t second,

    output logic          out_valid,
    input  logic          out_ready,
    output cmd_t          out,
    output logic [CW-1:0] count
);

  cmd_t [DEPTH-1:0] mem;
  logic [PW-1:0] rd;
  logic [PW-1:0] wr;
  logic [CW-1:0] pushes;

  assign out_valid = (count != '0);
  assign out = mem[rd];
  assign pushes = CW'(first_valid) + CW'(second_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd <= '0;
      wr <= '0;
      count <= '0;
      for (int i = 0; i < DEPTH; i++) mem[i] <= '0;
    end else begin
      if (first_valid) mem[wr] <= first;
      if (second_valid) mem[wr+PW'(first_valid)] <= second;
      wr <= wr + PW'(pushes);
      if (out_valid && out_ready) rd <= rd + 1'b1;
      count <= count + pushes - CW'(out_valid && out_ready);
    end
  end

  // Assertions
  a_depth_power_of_two :
  assert property (@(posedge clk) DEPTH == (1 << PW));
  a_room :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) + 32'(pushes) <= DEPTH);

endmodule
