// Chunk write queue with two heads

module mzp_reasm_wrq #(
    parameter int unsigned DEPTH = 8,
    localparam int unsigned CW = $clog2(DEPTH + 1)
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  push0,
    input  mzp_reasm_pkg::mzp_reasm_wr_t          data0,
    input  logic                                  push1,
    input  mzp_reasm_pkg::mzp_reasm_wr_t          data1,
    input  logic                                  push2,
    input  mzp_reasm_pkg::mzp_reasm_wr_t          data2,
    output logic                                  out_valid,
    input  logic                                  out_ready,
    output mzp_reasm_pkg::mzp_reasm_wr_t          out_data,
    output logic                                  out_valid1,
    input  logic                                  out_ready1,
    output mzp_reasm_pkg::mzp_reasm_wr_t          out_data1,
    output logic                         [CW-1:0] space
);

  import mzp_reasm_pkg::*;

  localparam int unsigned PW = $clog2(DEPTH);
  localparam int unsigned DATA_W = $bits(mzp_reasm_wr_t);
  localparam int unsigned SLICE_W = mzp_sram_pkg::FLOP_MAX_BITS / DEPTH;
  localparam int unsigned NUM_SLICES = (DATA_W + SLICE_W - 1) / SLICE_W;

  // The second entry may leave with the head, on the other channel, so that one busy channel
  // does not hold back writes to the other. Wide entries are cut into slices so that no array
  // exceeds the flop limit of the RAM rules.
  logic [DATA_W-1:0] wr_data0;
  logic [DATA_W-1:0] wr_data1;
  logic [DATA_W-1:0] wr_data2;
  logic [DATA_W-1:0] rd_data0;
  logic [DATA_W-1:0] rd_data1;
  logic [CW-1:0] count;
  logic [PW-1:0] wr_ptr;
  logic [PW-1:0] wr_ptr_next;
  logic [PW-1:0] wr_ptr_second;
  logic [PW-1:0] rd_ptr;
  logic [PW-1:0] rd_ptr_next;
  logic [1:0] pops;
  logic free0;
  logic free1;
  logic free2;
  logic [1:0] pushes;

  function automatic logic [PW-1:0] step(logic [PW-1:0] ptr);
    return (ptr == PW'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  assign out_valid = (count != '0);
  assign out_valid1 = (32'(count) >= 2);
  assign out_data = mzp_reasm_wr_t'(rd_data0);
  assign out_data1 = mzp_reasm_wr_t'(rd_data1);
  assign pops = 2'(out_valid && out_ready) + 2'(out_valid1 && out_ready1);
  assign pushes = 2'(push0) + 2'(push1) + 2'(push2);
  assign space = CW'(DEPTH) - count;
  assign wr_ptr_next = step(wr_ptr);
  assign wr_ptr_second = step(wr_ptr_next);
  assign rd_ptr_next = step(rd_ptr);

  // Store up to three entries, the context's two first and beat 0 of commit last
  // Free entries are written every cycle and a push only moves the pointer, so that a late push
  // does not gate the enable of every bit of an entry.
  assign free0 = 32'(count) < DEPTH;
  assign free1 = 32'(count) + 1 < DEPTH;
  assign free2 = 32'(count) + 2 < DEPTH;
  assign wr_data0 = push0 ? data0 : push1 ? data1 : data2;
  assign wr_data1 = (push0 && push1) ? data1 : data2;
  assign wr_data2 = data2;

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_slice
    localparam int unsigned LOW = slice * SLICE_W;
    localparam int unsigned WIDTH = (DATA_W - LOW < SLICE_W) ? DATA_W - LOW : SLICE_W;

    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (free0) mem[wr_ptr] <= wr_data0[LOW+:WIDTH];
      if (free1) mem[wr_ptr_next] <= wr_data1[LOW+:WIDTH];
      if (free2) mem[wr_ptr_second] <= wr_data2[LOW+:WIDTH];
    end

    assign rd_data0[LOW+:WIDTH] = mem[rd_ptr];
    assign rd_data1[LOW+:WIDTH] = mem[rd_ptr_next];
  end

  // Advance pointers and count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      count  <= '0;
    end else begin
      if (pushes == 2'd1) wr_ptr <= wr_ptr_next;
      if (pushes == 2'd2) wr_ptr <= wr_ptr_second;
      if (pushes == 2'd3) wr_ptr <= step(wr_ptr_second);
      if (pops == 2'd1) rd_ptr <= rd_ptr_next;
      if (pops == 2'd2) rd_ptr <= step(rd_ptr_next);
      count <= count + CW'(pushes) - CW'(pops);
    end
  end

  // Assertions
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) + 32'(pushes) <= DEPTH + 32'(pops));
  a_second_with_head :
  assert property (@(posedge clk) disable iff (!rst_n) out_ready1 |-> out_ready && out_valid1);
  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) out_ready |-> out_valid);
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {push0, push1, push2, out_ready, out_ready1}
  ));

endmodule
