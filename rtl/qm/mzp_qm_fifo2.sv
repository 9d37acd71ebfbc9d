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
    output logic [   CW-1:0] count,

    // Whether a held entry equals match_data in the bits of match_mask
    input  logic [WIDTH-1:0] match_mask,
    input  logic [WIDTH-1:0] match_data,
    output logic             match_hit
);

  logic [DEPTH-1:0][WIDTH-1:0] mem;
  logic [DEPTH-1:0] live;
  logic [AW-1:0] wr_ptr;
  logic [AW-1:0] rd_ptr;
  logic [AW-1:0] wr_ptr1;
  logic pop;
  logic [1:0] pushes;

  assign pop = out_valid && out_ready;
  assign pushes = {1'b0, push0} + {1'b0, push1};
  assign out_valid = (count != '0);
  assign out_data = mem[rd_ptr];
  assign wr_ptr1 = push0 ? AW'(wr_ptr + 1'b1) : wr_ptr;

  // Store up to two entries, the first port ahead
  always_ff @(posedge clk) begin
    if (push0) mem[wr_ptr] <= data0;
    if (push1) mem[wr_ptr1] <= data1;
  end

  // Move the pointers, and mark the entries held
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      count  <= '0;
      live   <= '0;
    end else begin
      wr_ptr <= AW'(wr_ptr + AW'(pushes));
      if (pop) rd_ptr <= AW'(rd_ptr + 1'b1);
      count <= CW'(count + CW'(pushes) - CW'(pop));
      for (int i = 0; i < DEPTH; i++) begin
        if ((push0 && (AW'(i) == wr_ptr)) || (push1 && (AW'(i) == wr_ptr1))) live[i] <= 1'b1;
        else if (pop && (AW'(i) == rd_ptr)) live[i] <= 1'b0;
      end
    end
  end

  // Compare every held entry
  always_comb begin
    match_hit = 1'b0;
    for (int i = 0; i < DEPTH; i++) begin
      if (live[i] && ((mem[i] & match_mask) == (match_data & match_mask))) match_hit = 1'b1;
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
  a_live_count :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(live) == 32'(count))
  else $error("mzp_qm_fifo2: held entries differ from the count");

endmodule
