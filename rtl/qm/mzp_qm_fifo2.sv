// Two-write event FIFO

module mzp_qm_fifo2 #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 16,
    localparam int unsigned AW = $clog2(DEPTH),
    localparam int unsigned CW = $clog2(DEPTH + 1)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             push0,
    input  logic [WIDTH-1:0] data0,
    input  logic             push1,
    input  logic [WIDTH-1:0] data1,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data,
    output logic [   CW-1:0] count
);

  logic [WIDTH-1:0] mem[DEPTH];
  logic [AW-1:0] wr_ptr;
  logic [AW-1:0] rd_ptr;
  logic pop;
  logic [1:0] pushes;

  assign pop = out_valid && out_ready;
  assign pushes = {1'b0, push0} + {1'b0, push1};
  assign out_valid = (count != '0);
  assign out_data = mem[rd_ptr];

  // Store up to two entries, the first port ahead
  always_ff @(posedge clk) begin
    if (push0) mem[wr_ptr] <= data0;
    if (push1) mem[push0?AW'(wr_ptr+1'b1) : wr_ptr] <= data1;
  end

  // Move the pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      count  <= '0;
    end else begin
      wr_ptr <= AW'(wr_ptr + AW'(pushes));
      if (pop) rd_ptr <= AW'(rd_ptr + 1'b1);
      count <= CW'(count + CW'(pushes) - CW'(pop));
    end
  end

  // Assertions
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) (32'(count) + 32'(pushes) - 32'(pop)) <= DEPTH)
  else $error("mzp_qm_fifo2: overflow");
  a_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));

endmodule
