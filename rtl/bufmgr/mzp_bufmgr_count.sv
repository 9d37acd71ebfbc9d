// Buffer manager copy-count and release pipeline

module mzp_bufmgr_count #(
    parameter mzp_pkg::mzp_cfg_t CFG = mzp_pkg::MZP_CFG_DEFAULT,
    parameter type COUNT_WR_T = mzp_pkg::mzp_count_wr_t,
    parameter type RELEASE_T = mzp_pkg::mzp_release_t,
    parameter int unsigned RAM_ID = 0,
    parameter int unsigned FREE_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,
    input logic run,
    input mzp_pkg::mzp_ram_ctl_t ram_ctl,
    output mzp_pkg::mzp_ram_err_t ram_err,
    output logic init_done,

    input  logic      count_wr_valid,
    output logic      count_wr_ready,
    input  COUNT_WR_T count_wr,

    input  logic     [mzp_pkg::NUM_REL_SRC-1:0] rel_valid,
    output logic     [mzp_pkg::NUM_REL_SRC-1:0] rel_ready,
    input  RELEASE_T                            rel      [mzp_pkg::NUM_REL_SRC],

    // Chains to free, to the walk
    output logic free_valid,
    input logic free_ready,
    output mzp_pkg::mzp_chunk_t free_head,
    output mzp_pkg::mzp_nchunk_t free_nchunks,

    // Chains lost to an uncorrectable count word
    output logic leak_valid,
    output mzp_pkg::mzp_nchunk_t leak_nchunks,
    output logic underflow_event
);

  import mzp_pkg::*;

  localparam int unsigned COUNT_W = 5;
  localparam int unsigned NUM_IN = NUM_REL_SRC + 1;
  localparam int unsigned IN_W = $clog2(NUM_IN);
  localparam int unsigned IN_COUNT = NUM_REL_SRC;
  localparam int unsigned REL_W = $clog2(NUM_REL_SRC);
  localparam logic [COUNT_W-1:0] POISON = '1;
  localparam int unsigned FQ_W = $clog2(FREE_DEPTH + 1);

  typedef enum logic [1:0] {
    OP_COUNT,
    OP_RELEASE,
    OP_DIRECT
  } op_kind_e;

  typedef struct packed {
    op_kind_e kind;
    mzp_chunk_t head;
    mzp_nchunk_t nchunks;
    logic [COUNT_W-1:0] count;
  } op_t;

  typedef struct packed {
    mzp_chunk_t  head;
    mzp_nchunk_t nchunks;
  } chain_t;

  logic [NUM_IN-1:0] in_valid;
  op_t in_op[NUM_IN];
  logic [IN_W-1:0] rr_last;
  logic [IN_W-1:0] pick;
  logic pick_any;
  op_t pick_op;
  logic admit;
  logic take;

  logic s1_valid;
  op_t s1_op;
  logic s2_valid;
  op_t s2_op;
  logic [COUNT_W-1:0] s2_value;
  logic s2_frees;
  logic s2_leak;
  logic s2_underflow;

  logic [COUNT_W-1:0] old_count;
  logic [COUNT_W-1:0] new_count;
  logic s1_frees;
  logic s1_leak;
  logic s1_underflow;
  logic ram_rvalid;
  logic [COUNT_W-1:0] ram_rdata;
  logic ram_uncorr;
  logic ram_corr;

  logic fq_in_ready;
  logic [FQ_W-1:0] fq_count;
  chain_t fq_in;
  chain_t fq_out;

  // Gather the inputs
  always_comb begin
    for (int s = 0; s < NUM_REL_SRC; s++) begin
      in_valid[s] = rel_valid[s];
      in_op[s].kind = rel[s].direct ? OP_DIRECT : OP_RELEASE;
      in_op[s].head = rel[s].head;
      in_op[s].nchunks = rel[s].nchunks;
      in_op[s].count = '0;
    end
    in_valid[IN_COUNT] = count_wr_valid;
    in_op[IN_COUNT].kind = OP_COUNT;
    in_op[IN_COUNT].head = count_wr.head;
    in_op[IN_COUNT].nchunks = '0;
    in_op[IN_COUNT].count = count_wr.count;
  end

  // Pick round robin after the last winner
  always_comb begin
    pick = '0;
    pick_any = 1'b0;
    for (int k = 1; k <= NUM_IN; k++) begin
      logic [IN_W-1:0] idx;
      idx = IN_W'((32'(rr_last) + 32'(k)) % NUM_IN);
      if (!pick_any && in_valid[idx]) begin
        pick = IN_W'(idx);
        pick_any = 1'b1;
      end
    end
  end

  // Select the picked operation without indexing past the inputs
  always_comb begin
    pick_op = in_op[0];
    for (int i = 1; i < NUM_IN; i++) begin
      if (pick == IN_W'(i)) pick_op = in_op[i];
    end
  end

  // Admit only when the free queue has room for every chain in flight
  assign admit = run && init_done && (32'(fq_count) + 32'(s1_valid) + 32'(s2_valid) < FREE_DEPTH);
  assign take  = admit && pick_any;

  always_comb begin
    rel_ready = '0;
    count_wr_ready = 1'b0;
    if (take) begin
      if (pick == IN_W'(IN_COUNT)) count_wr_ready = 1'b1;
      else rel_ready[REL_W'(pick)] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rr_last <= IN_W'(NUM_IN - 1);
    else if (take) rr_last <= pick;
  end

  // Copy counts, with the word written in the cycle of a read returned by the RAM
  mzp_ram_tp #(
      .DATA_W(COUNT_W),
      .DEPTH (CFG.num_chunks),
      .RAM_ID(RAM_ID)
  ) u_counts (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_en      (s2_valid && (s2_op.kind != OP_DIRECT)),
      .wr_addr    (s2_op.head[$clog2(CFG.num_chunks)-1:0]),
      .wr_data    (s2_value),
      .rd_en      (take && (pick_op.kind == OP_RELEASE)),
      .rd_addr    (pick_op.head[$clog2(CFG.num_chunks)-1:0]),
      .rvalid     (ram_rvalid),
      .rdata      (ram_rdata),
      .rerr_corr  (ram_corr),
      .rerr_uncorr(ram_uncorr),
      .ctl        (ram_ctl),
      .err        (ram_err),
      .init_done  (init_done)
  );

  // Stage 1: decrement, taking the word that stage 2 writes this cycle
  always_comb begin
    old_count = ram_rdata;
    if (s2_valid && (s2_op.kind != OP_DIRECT) && (s2_op.head == s1_op.head)) begin
      old_count = s2_value;
    end
    new_count = old_count;
    s1_frees = 1'b0;
    s1_leak = 1'b0;
    s1_underflow = 1'b0;
    case (s1_op.kind)
      OP_COUNT:  new_count = s1_op.count;
      OP_DIRECT: s1_frees = 1'b1;
      OP_RELEASE: begin
        if (ram_uncorr && !(s2_valid && (s2_op.kind != OP_DIRECT) &&
                           (s2_op.head == s1_op.head))) begin
          // Poison the word so that later copies of the lost packet are ignored
          new_count = POISON;
          s1_leak   = 1'b1;
        end else if (old_count == POISON) begin
          new_count = POISON;
        end else if (old_count == '0) begin
          s1_underflow = 1'b1;
        end else begin
          new_count = old_count - 1'b1;
          s1_frees  = (old_count == COUNT_W'(1));
        end
      end
      default:   ;
    endcase
  end

  // Stage registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s1_op    <= '0;
      s2_valid <= 1'b0;
      s2_op    <= '0;
      s2_value <= '0;
      s2_frees <= 1'b0;
      s2_leak <= 1'b0;
      s2_underflow <= 1'b0;
    end else begin
      s1_valid <= take;
      if (take) s1_op <= pick_op;
      s2_valid <= s1_valid;
      if (s1_valid) begin
        s2_op    <= s1_op;
        s2_value <= new_count;
        s2_frees <= s1_frees;
      end
      s2_leak <= s1_valid && s1_leak;
      s2_underflow <= s1_valid && s1_underflow;
    end
  end

  // Report from stage 2, away from the RAM read path
  assign leak_valid = s2_valid && s2_leak;
  assign leak_nchunks = s2_op.nchunks;
  assign underflow_event = s2_valid && s2_underflow;

  // Chains waiting for the walk
  assign fq_in = '{head: s2_op.head, nchunks: s2_op.nchunks};

  mzp_fifo #(
      .T    (chain_t),
      .DEPTH(FREE_DEPTH)
  ) u_free_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s2_valid && s2_frees),
      .in_ready (fq_in_ready),
      .in_data  (fq_in),
      .out_valid(free_valid),
      .out_ready(free_ready),
      .out_data (fq_out),
      .count    (fq_count)
  );

  assign free_head = fq_out.head;
  assign free_nchunks = fq_out.nchunks;

  // Assertions
  a_free_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) s2_valid && s2_frees |-> fq_in_ready);
  a_errors_with_data :
  assert property (@(posedge clk) disable iff (!rst_n) (ram_corr || ram_uncorr) |-> ram_rvalid);
  a_read_returns :
  assert property (@(posedge clk) disable iff (!rst_n)
      s1_valid && s1_op.kind == OP_RELEASE |-> ram_rvalid);
  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) !underflow_event)
  else $error("mzp_bufmgr_count: release of a packet with no copy left");
  a_count_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_valid && s2_op.kind == OP_COUNT |-> s2_value == s2_op.count);
  a_count_wr_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(count_wr_valid));
  for (genvar s = 0; s < NUM_REL_SRC; s++) begin : g_rel_assert
    // Keep the last payload in a register, since a sampled function of an array element is not portable
    RELEASE_T rel_last;
    logic rel_held;
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rel_last <= '0;
        rel_held <= 1'b0;
      end else begin
        rel_last <= rel[s];
        rel_held <= rel_valid[s] && !rel_ready[s];
      end
    end
    a_rel_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        rel_held |-> rel_valid[s] && (rel[s] == rel_last));
  end
  a_count_wr_stable :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      count_wr_valid && !count_wr_ready
  ) |-> count_wr_valid && $stable(
      count_wr
  ));

endmodule
