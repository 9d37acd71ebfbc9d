// Flop FIFO with two pushes a cycle

module mzp_reasm_fifo2 #(
    parameter type T = logic [7:0],
    parameter int unsigned DEPTH = 4,
    localparam int unsigned CW = $clog2(DEPTH + 1)
) (
    input  logic          clk,
    input  logic          rst_n,
    input  logic          push0,
    input  T              data0,
    input  logic          push1,
    input  T              data1,
    output logic          out_valid,
    input  logic          out_ready,
    output T              out_data,
    output logic [CW-1:0] space
);

  localparam int unsigned PW = $clog2(DEPTH);
  localparam int unsigned DATA_W = $bits(T);
  localparam int unsigned SLICE_W = mzp_sram_pkg::FLOP_MAX_BITS / DEPTH;
  localparam int unsigned NUM_SLICES = (DATA_W + SLICE_W - 1) / SLICE_W;

  // Two pushes a cycle and a same-cycle head keep the queue in flops. Wide entries are cut into
  // slices so that no array exceeds the flop limit of the RAM rules.
  logic [DATA_W-1:0] wr_data0;
  logic [DATA_W-1:0] wr_data1;
  logic [DATA_W-1:0] rd_data;
  logic [CW-1:0] count;
  logic [PW-1:0] wr_ptr;
  logic [PW-1:0] wr_ptr_next;
  logic [PW-1:0] rd_ptr;
  logic pop;
  logic free0;
  logic free1;
  logic [1:0] pushes;

  function automatic logic [PW-1:0] step(logic [PW-1:0] ptr);
    return (ptr == PW'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  assign out_valid = (count != '0);
  assign out_data = T'(rd_data);
  assign pop = out_valid && out_ready;
  assign pushes = 2'(push0) + 2'(push1);
  assign space = CW'(DEPTH) - count;
  assign wr_ptr_next = step(wr_ptr);

  // Store one or two entries
  // Free entries are written every cycle and a push only moves the pointer, so that a late push
  // does not gate the enable of every bit of an entry.
  assign free0 = 32'(count) < DEPTH;
  assign free1 = 32'(count) + 1 < DEPTH;
  assign wr_data0 = data0;
  assign wr_data1 = data1;

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_slice
    localparam int unsigned LOW = slice * SLICE_W;
    localparam int unsigned WIDTH = (DATA_W - LOW < SLICE_W) ? DATA_W - LOW : SLICE_W;

    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (free0) mem[wr_ptr] <= push0 ? wr_data0[LOW+:WIDTH] : wr_data1[LOW+:WIDTH];
      if (free1) mem[wr_ptr_next] <= wr_data1[LOW+:WIDTH];
    end

    assign rd_data[LOW+:WIDTH] = mem[rd_ptr];
  end

  // Advance pointers and count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      count  <= '0;
    end else begin
      if (pushes == 2'd1) wr_ptr <= wr_ptr_next;
      if (pushes == 2'd2) wr_ptr <= step(wr_ptr_next);
      if (pop) rd_ptr <= step(rd_ptr);
      count <= count + CW'(pushes) - CW'(pop);
    end
  end

  // Assertions
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) + 32'(pushes) <= DEPTH + 32'(pop));
  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> (count != '0));
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({push0, push1, out_ready}));

endmodule
