// Finish queue with write-error marking

module mzp_reasm_finq #(
    parameter int unsigned DEPTH = 4,
    localparam int unsigned CW = $clog2(DEPTH + 1)
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   push0,
    input  mzp_reasm_pkg::mzp_reasm_fin_t          data0,
    input  logic                          [mzp_reasm_pkg::MARK_W-1:0] mark0,
    input  logic                                   push1,
    input  mzp_reasm_pkg::mzp_reasm_fin_t          data1,
    input  logic                          [mzp_reasm_pkg::MARK_W-1:0] mark1,
    output logic                                   out_valid,
    input  logic                                   out_ready,
    output mzp_reasm_pkg::mzp_reasm_fin_t          out_data,
    output logic                          [mzp_reasm_pkg::MARK_W-1:0] out_mark,
    output logic                          [CW-1:0] space,
    input  logic                          [   1:0] err_valid,
    input  mzp_reasm_pkg::mzp_reasm_tag_t          err_tag  [2]
);

  import mzp_reasm_pkg::*;

  localparam int unsigned PW = $clog2(DEPTH);

  mzp_reasm_fin_t mem[DEPTH];
  logic [MARK_W-1:0] mark_mem[DEPTH];
  logic [DEPTH-1:0] used;
  logic [DEPTH-1:0] hit;
  logic [PW-1:0] wr_ptr;
  logic [PW-1:0] wr_ptr_next;
  logic [PW-1:0] rd_ptr;
  logic [CW-1:0] count;
  logic [1:0] pushes;
  logic pop;

  function automatic logic [PW-1:0] step(logic [PW-1:0] ptr);
    return (ptr == PW'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  function automatic logic tag_hit(mzp_reasm_tag_t tag, logic [1:0] valid, mzp_reasm_tag_t tags[2]);
    return (valid[0] && (tags[0] == tag)) || (valid[1] && (tags[1] == tag));
  endfunction

  assign pushes = 2'(push0) + 2'(push1);
  assign pop = out_valid && out_ready;
  assign out_valid = (count != '0);
  assign space = CW'(DEPTH) - count;
  assign wr_ptr_next = step(wr_ptr);

  // Mark entries whose packet saw a failed write this cycle
  always_comb begin
    for (int i = 0; i < DEPTH; i++) hit[i] = used[i] && tag_hit(mem[i].tag, err_valid, err_tag);
  end

  // Pass a same-cycle mark to the leaving entry
  always_comb begin
    out_data = mem[rd_ptr];
    out_data.failed = mem[rd_ptr].failed || hit[rd_ptr];
  end
  assign out_mark = mark_mem[rd_ptr];

  // Store entries and marks
  always_ff @(posedge clk) begin
    for (int i = 0; i < DEPTH; i++) begin
      if (hit[i]) mem[i].failed <= 1'b1;
    end
    if (push0) begin
      mem[wr_ptr] <= data0;
      mark_mem[wr_ptr] <= mark0;
      mem[wr_ptr].failed <= data0.failed || tag_hit(data0.tag, err_valid, err_tag);
    end
    if (push1) begin
      mem[push0?wr_ptr_next : wr_ptr] <= data1;
      mark_mem[push0?wr_ptr_next : wr_ptr] <= mark1;
      mem[push0?wr_ptr_next : wr_ptr].failed <= data1.failed || tag_hit(
          data1.tag, err_valid, err_tag
      );
    end
  end

  // Advance pointers and occupancy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      count  <= '0;
      used   <= '0;
    end else begin
      if (pop) begin
        rd_ptr <= step(rd_ptr);
        used[rd_ptr] <= 1'b0;
      end
      if (push0) used[wr_ptr] <= 1'b1;
      if (push1) used[push0?wr_ptr_next : wr_ptr] <= 1'b1;
      if (pushes == 2'd1) wr_ptr <= wr_ptr_next;
      if (pushes == 2'd2) wr_ptr <= step(wr_ptr_next);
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
      out_valid && !out_ready |=> out_valid && (out_data.tag == $past(
      out_data.tag
  )));

endmodule
