// Copy counts and copies

module mzp_resolve_copy #(
    parameter type count_wr_t = mzp_pkg::mzp_count_wr_t,
    parameter type enq_t = mzp_pkg::mzp_enq_t,
    parameter type release_t = mzp_pkg::mzp_release_t
) (
    input logic clk,
    input logic rst_n,

    // Packets whose copy lists have been read
    input logic pkt_valid,
    output logic pkt_ready,
    input mzp_resolve_pkg::mzp_resolve_count_t pkt,
    input logic block_valid,
    output logic block_ready,
    input logic [mzp_pkg::MAX_COPIES*$bits(mzp_pkg::mzp_mc_copy_t)-1:0] block,

    output logic      count_wr_valid,
    input  logic      count_wr_ready,
    output count_wr_t count_wr,
    output logic      enq_valid,
    input  logic      enq_ready,
    output enq_t      enq,
    output logic      rel_valid,
    input  logic      rel_ready,
    output release_t  rel,

    // One packet's outcome in every cycle that finishes one
    output logic [mzp_resolve_pkg::NUM_OUTCOMES-1:0] outcome,
    output logic                                     finish_a,
    output logic                                     finish_a_epoch,
    output logic                                     finish_b,
    output logic                                     finish_b_epoch,
    output logic                                     busy
);

  import mzp_pkg::*;
  import mzp_resolve_pkg::*;

  localparam int unsigned JOB_DEPTH = 4;
  localparam int unsigned JOB_CW = $clog2(JOB_DEPTH + 1);
  localparam int unsigned ENQ_DEPTH = 4;
  localparam int unsigned ENQ_CW = $clog2(ENQ_DEPTH + 1);
  localparam int unsigned REL_DEPTH = 4;
  localparam int unsigned REL_CW = $clog2(REL_DEPTH + 1);
  localparam int unsigned COPY_W = $bits(mzp_mc_copy_t);

  logic [JOB_CW-1:0] job_count;
  logic [REL_CW-1:0] rel_count;
  logic job_room;
  logic rel_room;
  logic take;

  assign job_room = job_count < JOB_CW'(JOB_DEPTH);
  assign rel_room = rel_count < REL_CW'(REL_DEPTH);

  // Write the count, then hand the packet to the copy stage
  assign count_wr_valid = pkt_valid && (pkt.total != '0) && job_room;
  assign count_wr = '{count: pkt.total, head: pkt.job.desc.head};
  assign take = (pkt.total != '0) ? (count_wr_valid && count_wr_ready) :
      (pkt_valid && (!pkt.need_job || job_room) && (!pkt.need_rel || rel_room));
  assign pkt_ready = take;

  assign outcome = take ? pkt.outcome : '0;
  assign finish_a = take && pkt.job.reader && !pkt.need_job;
  assign finish_a_epoch = pkt.job.epoch;

  // Releases of packets without copies
  logic rel_ready_in;
  release_t rel_in;

  assign rel_in = '{direct: 1'b1, nchunks: pkt.job.desc.nchunks, head: pkt.job.desc.head};

  mzp_fifo #(
      .T    (release_t),
      .DEPTH(REL_DEPTH)
  ) u_rel_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (take && pkt.need_rel),
      .in_ready (rel_ready_in),
      .in_data  (rel_in),
      .out_valid(rel_valid),
      .out_ready(rel_ready),
      .out_data (rel),
      .count    (rel_count)
  );

  // Packets whose count write was taken
  logic job_ready_in;
  logic job_valid;
  logic job_pop;
  mzp_resolve_job_t job;

  mzp_fifo #(
      .T    (mzp_resolve_job_t),
      .DEPTH(JOB_DEPTH)
  ) u_job_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (take && pkt.need_job),
      .in_ready (job_ready_in),
      .in_data  (pkt.job),
      .out_valid(job_valid),
      .out_ready(job_pop),
      .out_data (job),
      .count    (job_count)
  );

  // Hand over one copy per cycle: the list, then the unicast or exception copy, then the monitor
  logic [COUNT_W-1:0] step;
  mzp_mc_copy_t copy;
  logic [COUNT_W-1:0] job_len;
  logic at_list;
  logic at_uni;
  logic last_step;
  logic push;
  logic advance;
  logic [ENQ_CW-1:0] enq_count;
  logic enq_room;
  logic enq_ready_in;
  enq_t enq_in;

  assign job_len = job.list_count + COUNT_W'(job.uni) + COUNT_W'(job.mon);
  assign at_list = step < job.list_count;
  assign at_uni = !at_list && job.uni && (step == job.list_count);
  assign last_step = (step == job_len - 1'b1);
  assign enq_room = enq_count < ENQ_CW'(ENQ_DEPTH);
  assign push = job_valid && enq_room && (!at_list || job.list_enq);
  assign advance = job_valid && (enq_room || (at_list && !job.list_enq));
  assign block_ready = advance && at_list && (step == job.list_count - 1'b1);
  assign copy = block[COPY_W*step[COPY_SEL_W-1:0]+:COPY_W];
  assign job_pop = advance && last_step;

  always_comb begin
    enq_in = '0;
    enq_in.desc = job.desc;
    if (at_list) begin
      enq_in.qid = mzp_qid_t'(copy.qid);
      enq_in.desc.out_if = copy.out_if;
      if (enq_in.qid.kind == QK_VOQ) begin
        enq_in.desc.out_port = PORT_W'(enq_in.qid.index >> CLASS_W);
        enq_in.desc.cls = CLASS_W'(enq_in.qid.index);
      end
      enq_in.desc.flags = '{mc: 1'b1, cpu: (enq_in.qid.kind == QK_PROC), default: 1'b0};
    end else if (at_uni) begin
      enq_in.qid = job.qid;
    end else begin
      enq_in.qid = job.mon_qid;
      enq_in.desc.out_port = job.mon_port;
      enq_in.desc.out_if = job.mon_if;
      enq_in.desc.cls = job.mon_cls;
      enq_in.desc.flags = '{mon: 1'b1, cpu: (job.mon_qid.kind == QK_PROC), default: 1'b0};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step <= '0;
    end else if (job_pop) begin
      step <= '0;
    end else if (advance) begin
      step <= step + 1'b1;
    end
  end

  assign finish_b = job_pop && job.reader;
  assign finish_b_epoch = job.epoch;

  mzp_fifo #(
      .T    (enq_t),
      .DEPTH(ENQ_DEPTH)
  ) u_enq_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push),
      .in_ready (enq_ready_in),
      .in_data  (enq_in),
      .out_valid(enq_valid),
      .out_ready(enq_ready),
      .out_data (enq),
      .count    (enq_count)
  );

  assign busy = pkt_valid || job_valid || enq_valid || rel_valid;

  // Assertions
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((take && pkt.need_rel) -> rel_ready_in) && ((take && pkt.need_job) -> job_ready_in) &&
      (push -> enq_ready_in));
  a_copy_present :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid && at_list |-> block_valid)
  else $error("mzp_resolve_copy: list block missing");
  a_job_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid |-> (job_len != '0) && (32'(job_len) <= MAX_COPIES + 1));
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_wr_valid |-> (32'(count_wr.count) <= MAX_COPIES));
  a_count_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_wr_valid && !count_wr_ready |=> count_wr_valid && $stable(
      count_wr
  ));
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {pkt_valid, block_valid, count_wr_ready, enq_ready, rel_ready}
  ));

endmodule
