// Queue manager occupancy counts

module mzp_qm_stats
  import mzp_pkg::*;
  import mzp_qm_pkg::*;
#(
    parameter int unsigned NUM_DESC = 65536
) (
    input logic clk,
    input logic rst_n,

    // Admitted arrival at B
    input logic                enq,
    input logic [ CLASS_W-1:0] enq_class,
    input logic [QM_CNT_W-1:0] enq_chunks,

    // Dequeue at B
    input logic                deq,
    input logic [ CLASS_W-1:0] deq_class,
    input logic [QM_CNT_W-1:0] deq_chunks,

    // Flush at C
    input logic                flush,
    input logic [ CLASS_W-1:0] flush_class,
    input logic [QM_CNT_W-1:0] flush_chunks,
    input logic [QM_CNT_W-1:0] flush_pkts,

    // Descriptor lost to a bad free-list word, and the free descriptors now
    input logic                leak,
    input logic [QM_CNT_W-1:0] free_now,

    // Class occupancy for admission, and the counts for the registers
    output logic [         7:0][QM_CNT_W-1:0] class_now,
    output logic [         7:0][QM_CNT_W-1:0] class_occ,
    output logic [QM_CNT_W-1:0]               free_count,
    output logic [QM_CNT_W-1:0]               queued_count,
    output logic [QM_CNT_W-1:0]               leaked_count
);

  // Hold the updates of one cycle and apply them in the next, to keep admission off these adders
  logic pend_enq;
  logic [CLASS_W-1:0] pend_enq_class;
  logic [QM_CNT_W-1:0] pend_enq_chunks;
  logic pend_deq;
  logic [CLASS_W-1:0] pend_deq_class;
  logic [QM_CNT_W-1:0] pend_deq_chunks;
  logic pend_flush;
  logic [CLASS_W-1:0] pend_flush_class;
  logic [QM_CNT_W-1:0] pend_flush_chunks;
  logic [QM_CNT_W-1:0] pend_flush_pkts;
  logic pend_leak;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_enq <= 1'b0;
      pend_enq_class <= '0;
      pend_enq_chunks <= '0;
      pend_deq <= 1'b0;
      pend_deq_class <= '0;
      pend_deq_chunks <= '0;
      pend_flush <= 1'b0;
      pend_flush_class <= '0;
      pend_flush_chunks <= '0;
      pend_flush_pkts <= '0;
      pend_leak <= 1'b0;
    end else begin
      pend_enq <= enq;
      pend_enq_class <= enq_class;
      pend_enq_chunks <= enq_chunks;
      pend_deq <= deq;
      pend_deq_class <= deq_class;
      pend_deq_chunks <= deq_chunks;
      pend_flush <= flush;
      pend_flush_class <= flush_class;
      pend_flush_chunks <= flush_chunks;
      pend_flush_pkts <= flush_pkts;
      pend_leak <= leak;
    end
  end

  // Apply the last cycle's updates to the class occupancy
  always_comb begin
    for (int c = 0; c < 8; c++) begin
      class_now[c] = class_occ[c] +
          ((pend_enq && (pend_enq_class == 3'(c))) ? pend_enq_chunks : '0) -
          ((pend_deq && (pend_deq_class == 3'(c))) ? pend_deq_chunks : '0) -
          ((pend_flush && (pend_flush_class == 3'(c))) ? pend_flush_chunks : '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      class_occ <= '0;
      queued_count <= '0;
      leaked_count <= '0;
      free_count <= QM_CNT_W'(NUM_DESC);
    end else begin
      class_occ <= class_now;
      queued_count <= queued_count + QM_CNT_W'(pend_enq) - QM_CNT_W'(pend_deq) -
          (pend_flush ? pend_flush_pkts : '0);
      leaked_count <= leaked_count + (pend_flush ? pend_flush_pkts : '0) + QM_CNT_W'(pend_leak);
      free_count <= free_now;
    end
  end

  // Assertions
  a_conservation :
  assert property (@(posedge clk) disable iff (!rst_n)
      (32'(free_count) + 32'(queued_count) + 32'(leaked_count)) == NUM_DESC)
  else
    $error(
        "mzp_qm_stats: descriptors free %0d queued %0d leaked %0d",
        free_count,
        queued_count,
        leaked_count
    );

endmodule
