// Flop FIFO

module mzp_fifo #(
    parameter type T = logic [7:0],
    parameter int unsigned DEPTH = 4,
    localparam int unsigned CW = $clog2(DEPTH + 1)
) (
    input  logic          clk,
    input  logic          rst_n,
    input  logic          in_valid,
    output logic          in_ready,
    input  T              in_data,
    output logic          out_valid,
    input  logic          out_ready,
    output T              out_data,
    output logic [CW-1:0] count
);

  localparam int unsigned PW = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  T mem[DEPTH];
  logic [PW-1:0] wr_ptr;
  logic [PW-1:0] rd_ptr;
  logic push;
  logic pop;
  logic full;

  assign full = (count == CW'(DEPTH));
  assign out_valid = (count != '0);
  // A full FIFO takes a push only in a cycle that also pops
  assign in_ready = !full || out_ready;
  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;
  assign out_data = mem[rd_ptr];

  // Store the pushed entry
  always_ff @(posedge clk) begin
    if (push) mem[wr_ptr] <= in_data;
  end

  // Advance pointers and count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      count  <= '0;
    end else begin
      if (push) wr_ptr <= (wr_ptr == PW'(DEPTH - 1)) ? '0 : wr_ptr + 1'b1;
      if (pop) rd_ptr <= (rd_ptr == PW'(DEPTH - 1)) ? '0 : rd_ptr + 1'b1;
      if (push && !pop) begin
        count <= count + 1'b1;
      end else if (pop && !push) begin
        count <= count - 1'b1;
      end
    end
  end

  // Assertions
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !full || pop);
  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> (count != '0));
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) <= DEPTH);
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));
  a_in_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({in_valid, out_ready}));

endmodule
