// Finish queue with write-error marking

module mzp_reasm_finq #(
    parameter int unsigned DEPTH = 4,
    localparam int unsigned CW = $clog2(DEPTH + 1)
) (
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    input  logic                                                      push0,
    input  mzp_reasm_pkg::mzp_reasm_fin_t                             data0,
    input  logic                          [mzp_reasm_pkg::MARK_W-1:0] mark0,
    input  logic                                                      push1,
    input  mzp_reasm_pkg::mzp_reasm_fin_t                             data1,
    input  logic                          [mzp_reasm_pkg::MARK_W-1:0] mark1,
    output logic                                                      out_valid,
    input  logic                                                      out_ready,
    output mzp_reasm_pkg::mzp_reasm_fin_t                             out_data,
    output logic                          [mzp_reasm_pkg::MARK_W-1:0] out_mark,
    output logic                          [                   CW-1:0] space,
    input  logic                          [                      1:0] err_valid,
    input  mzp_reasm_pkg::mzp_reasm_tag_t                             err_tag  [2]
);

  import mzp_reasm_pkg::*;

  localparam int unsigned PW = $clog2(DEPTH);
  localparam int unsigned FIN_W = $bits(mzp_reasm_fin_t);
  localparam int unsigned SLICE_W = mzp_sram_pkg::FLOP_MAX_BITS / DEPTH;
  localparam int unsigned NUM_SLICES = (FIN_W + SLICE_W - 1) / SLICE_W;

  // The queue stays in flops because it is far shallower than the smallest macro and its head is
  // read in the cycle it is needed. The entry is cut into slices so that no array exceeds the
  // flop limit of the RAM rules.
  logic [FIN_W-1:0] body_wr0;
  logic [FIN_W-1:0] body_wr1;
  logic [FIN_W-1:0] body_rd;
  mzp_reasm_tag_t tag_mem[DEPTH];
  logic [DEPTH-1:0] failed;
  logic [1:0] late_push;
  logic [PW-1:0] late_index[2];
  logic [1:0] late_failed;
  logic [MARK_W-1:0] mark_mem[DEPTH];
  logic [DEPTH-1:0] used;
  logic [DEPTH-1:0] hit;
  logic [PW-1:0] wr_ptr;
  logic [PW-1:0] wr_ptr_next;
  logic [PW-1:0] rd_ptr;
  logic [CW-1:0] count;
  logic [1:0] pushes;
  logic pop;
  logic free0;
  logic free1;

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
    for (int i = 0; i < DEPTH; i++) hit[i] = used[i] && tag_hit(tag_mem[i], err_valid, err_tag);
  end

  // Pass a same-cycle mark to the leaving entry
  always_comb begin
    out_data = mzp_reasm_fin_t'(body_rd);
    out_data.failed = failed[rd_ptr] || hit[rd_ptr] ||
        (late_push[0] && (late_index[0] == rd_ptr) && late_failed[0]) ||
        (late_push[1] && (late_index[1] == rd_ptr) && late_failed[1]);
  end
  assign out_mark = mark_mem[rd_ptr];

  // Store entry slices
  // Free entries are written every cycle and a push only moves the pointer. The push comes late
  // in the cycle and would otherwise gate the enable of every bit of the entry.
  assign free0 = 32'(count) < DEPTH;
  assign free1 = 32'(count) + 1 < DEPTH;
  assign body_wr0 = data0;
  assign body_wr1 = data1;

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_slice
    localparam int unsigned LOW = slice * SLICE_W;
    localparam int unsigned WIDTH = (FIN_W - LOW < SLICE_W) ? FIN_W - LOW : SLICE_W;

    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (free0) mem[wr_ptr] <= push0 ? body_wr0[LOW+:WIDTH] : body_wr1[LOW+:WIDTH];
      if (free1) mem[wr_ptr_next] <= body_wr1[LOW+:WIDTH];
    end

    assign body_rd[LOW+:WIDTH] = mem[rd_ptr];
  end

  // Store tags and marks
  always_ff @(posedge clk) begin
    if (free0) begin
      tag_mem[wr_ptr]  <= push0 ? data0.tag : data1.tag;
      mark_mem[wr_ptr] <= push0 ? mark0 : mark1;
    end
    if (free1) begin
      tag_mem[wr_ptr_next]  <= data1.tag;
      mark_mem[wr_ptr_next] <= mark1;
    end
  end

  // Advance pointers and occupancy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      count <= '0;
      used <= '0;
      failed <= '0;
      late_push <= '0;
      late_index <= '{default: '0};
      late_failed <= '0;
    end else begin
      // Take the marks of new entries a cycle late
      // The push comes too late in the cycle to be decoded into the mark of each entry. The mark
      // waits in a register and is merged into the leaving entry until then.
      late_push <= {push1, push0};
      late_index[0] <= wr_ptr;
      late_index[1] <= push0 ? wr_ptr_next : wr_ptr;
      late_failed[0] <= data0.failed || tag_hit(data0.tag, err_valid, err_tag);
      late_failed[1] <= data1.failed || tag_hit(data1.tag, err_valid, err_tag);
      for (int i = 0; i < DEPTH; i++) begin
        if (hit[i]) failed[i] <= 1'b1;
      end
      for (int k = 0; k < 2; k++) begin
        if (late_push[k]) failed[late_index[k]] <= late_failed[k] || hit[late_index[k]];
      end

      // Leave a freed entry unmarked for the next packet
      if (pop) failed[rd_ptr] <= 1'b0;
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
