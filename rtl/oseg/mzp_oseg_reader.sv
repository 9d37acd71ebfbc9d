// Chain walker

module mzp_oseg_reader #(
    parameter type CHUNK_RD_T = mzp_pkg::mzp_chunk_rd_t,
    parameter int unsigned NUM_VOQ = 1,
    localparam int unsigned VOQ_W = mzp_oseg_pkg::VOQ_W
) (
    input logic clk,
    input logic rst_n,
    input logic run,

    // Jobs in stream order
    input  logic                  job_valid,
    output logic                  job_ready,
    input  mzp_oseg_pkg::rd_job_t job,

    // Link reads, one outstanding
    output logic                link_req_valid,
    input  logic                link_req_grant,
    output mzp_pkg::mzp_chunk_t link_req_chunk,
    input  logic                link_rsp_valid,
    input  mzp_pkg::mzp_chunk_t link_rsp_next,
    input  logic                link_rsp_err,

    // VOQ whose jobs are to be cut short until its next resumed job
    input logic             cut_valid,
    input logic [VOQ_W-1:0] cut_voq,

    // VOQ of the current job, whether it may read further, and the beats it queues
    output logic [VOQ_W-1:0] job_voq,
    input  logic             job_credit_ok,
    output logic             push_valid,
    output logic [      2:0] push_beats,
    output logic             push_stop,

    // Chunk reads to the memory port, and the last read of each job
    output logic      chunk_rd_valid,
    input  logic      chunk_rd_ready,
    output CHUNK_RD_T chunk_rd,
    output logic      chunk_rd_end,
    output logic      chunk_rd_stopped,
    output logic      chunk_rd_poison
);

  import mzp_pkg::*;
  import mzp_oseg_pkg::*;

  localparam int unsigned INDEX_W = OFFSET_W - 8;
  localparam int unsigned VOQ_AW = (NUM_VOQ > 1) ? $clog2(NUM_VOQ) : 1;

  // Chunk reads queued behind the walk, so that links run ahead of the data
  localparam int unsigned READ_DEPTH = 8;

  typedef enum logic [1:0] {
    LINK_IDLE,
    LINK_WAIT,
    LINK_HAVE
  } link_state_e;

  typedef struct packed {
    logic end_of_job;
    logic stopped;
    logic poison;
    CHUNK_RD_T rd;
  } queued_rd_t;

  logic active_q;
  mzp_chunk_t chunk_q;
  mzp_chunk_t next_q;
  logic next_err_q;
  logic poison_q;
  logic [INDEX_W-1:0] index_q;
  logic [INDEX_W-1:0] first_index_q;
  logic [INDEX_W-1:0] last_index_q;
  logic [1:0] first_beat_q;
  logic [1:0] last_beat_q;
  logic read_done_q;
  logic end_done_q;
  logic link_held_q;
  logic [VOQ_W-1:0] voq_q;
  logic spec_q;
  logic stopped_q;
  logic [NUM_VOQ-1:0] cut_q;
  link_state_e link_state_q;

  logic rd_push_valid;
  logic rd_push_ready;
  logic rd_queued;
  queued_rd_t rd_push;
  queued_rd_t rd_head;
  logic [$clog2(READ_DEPTH+1)-1:0] unused_rd_count;

  logic link_need;
  logic have_next;
  mzp_chunk_t next_chunk;
  logic next_err;
  logic read_ok;
  logic chunk_done;
  logic last_done;
  logic cut;
  logic stop;
  logic cut_finish;
  logic link_clear;
  logic finish;
  logic load;
  logic [OFFSET_W-1:0] job_last_byte;

  // Decide what the current chunk still needs
  assign cut = active_q && (cut_q[VOQ_AW'(voq_q)] || stopped_q);
  assign job_voq = voq_q;

  // Stop reading a speculative job whose destination is short of credit, so that a park leaves
  // little read data behind. The formatter parks the packet in the last beat read, which must
  // be a whole beat and not the job's first, so that it holds a cell boundary.
  assign stop = spec_q && !job_credit_ok && link_need &&
      ((index_q != first_index_q) || (first_beat_q != 2'd3));
  assign link_need = (index_q != last_index_q);
  assign have_next = (link_state_q == LINK_HAVE) || ((link_state_q == LINK_WAIT) && link_rsp_valid);
  assign next_chunk = (link_state_q == LINK_HAVE) ? next_q : link_rsp_next;
  assign next_err = (link_state_q == LINK_HAVE) ? next_err_q : link_rsp_err;

  // A read that stops the job ends its walk, even when the link is already in because the read
  // waited on backpressure. Moving on would add a read that no job of the formatter expects.
  assign read_ok = read_done_q || (push_valid && !stop);
  assign chunk_done = active_q && !cut && read_ok && (!link_need || have_next);

  // Finish the job's last chunk without the stop, which depends on planning through the credit
  // query and never applies to the last chunk
  assign last_done = active_q && !cut && (read_done_q || push_valid) && (index_q == last_index_q);

  // End a cut job once its last read is queued and no link read of it is outstanding
  assign link_clear = !link_req_valid && ((link_state_q != LINK_WAIT) || link_rsp_valid);
  assign cut_finish = cut && (end_done_q || push_valid) && link_clear;
  assign finish = last_done || cut_finish;
  assign job_ready = run && (!active_q || finish);
  assign load = job_valid && job_ready;
  assign job_last_byte = job.stop - OFFSET_W'(1);

  // Request the chunk's successor as soon as the chunk is known. A request that was offered
  // stays offered after a cut, because the link arbiter may be holding it.
  assign link_req_valid = active_q && link_need && (link_state_q == LINK_IDLE) &&
      (!cut || link_held_q);
  assign link_req_chunk = chunk_q;

  // Queue the chunk's beats of this job for reading, or a single beat that ends a cut job
  assign rd_push_valid = active_q && (cut ? !end_done_q : !read_done_q);
  always_comb begin
    rd_push = '0;
    rd_push.rd.chunk = chunk_q;
    rd_push.rd.first_beat = (index_q == first_index_q) ? first_beat_q : 2'd0;
    rd_push.rd.last_beat = (index_q == last_index_q) ? last_beat_q : 2'd3;
    rd_push.end_of_job = cut || stop || (index_q == last_index_q);
    rd_push.stopped = stop && !cut;
    rd_push.poison = poison_q;
    if (cut) rd_push.rd.last_beat = rd_push.rd.first_beat;
  end

  mzp_fifo #(
      .T    (queued_rd_t),
      .DEPTH(READ_DEPTH)
  ) u_reads (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rd_push_valid),
      .in_ready (rd_push_ready),
      .in_data  (rd_push),
      .out_valid(rd_queued),
      .out_ready(chunk_rd_ready || !run),
      .out_data (rd_head),
      .count    (unused_rd_count)
  );

  assign push_valid = rd_push_valid && rd_push_ready;
  assign push_beats = 3'(rd_push.rd.last_beat - rd_push.rd.first_beat) + 3'd1;
  assign chunk_rd = rd_head.rd;
  assign chunk_rd_end = rd_head.end_of_job;
  assign chunk_rd_stopped = rd_head.stopped;
  assign chunk_rd_poison = rd_head.poison;
  assign push_stop = push_valid && rd_push.stopped;

  // Empty the read queue while the unit is stopped
  assign chunk_rd_valid = run && rd_queued;

  // Walk the chain
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      chunk_q <= '0;
      next_q <= '0;
      next_err_q <= 1'b0;
      poison_q <= 1'b0;
      index_q <= '0;
      first_index_q <= '0;
      last_index_q <= '0;
      first_beat_q <= '0;
      last_beat_q <= '0;
      read_done_q <= 1'b0;
      end_done_q <= 1'b0;
      link_held_q <= 1'b0;
      voq_q <= '0;
      spec_q <= 1'b0;
      stopped_q <= 1'b0;
      link_state_q <= LINK_IDLE;
    end else if (!run) begin
      active_q <= 1'b0;
      read_done_q <= 1'b0;
      end_done_q <= 1'b0;
      stopped_q <= 1'b0;
      link_held_q <= 1'b0;
      link_state_q <= LINK_IDLE;
    end else begin
      link_held_q <= link_req_valid && !link_req_grant;
      if (load) begin
        active_q <= 1'b1;
        chunk_q <= job.chunk;
        index_q <= INDEX_W'(job.start >> 8);
        first_index_q <= INDEX_W'(job.start >> 8);
        last_index_q <= INDEX_W'(job_last_byte >> 8);
        first_beat_q <= job.start[7:6];
        last_beat_q <= job_last_byte[7:6];
        read_done_q <= 1'b0;
        end_done_q <= 1'b0;
        stopped_q <= 1'b0;
        voq_q <= job.voq;
        spec_q <= job.spec;
        poison_q <= 1'b0;
        link_state_q <= LINK_IDLE;
      end else if (finish) begin
        active_q <= 1'b0;
      end else if (chunk_done) begin
        chunk_q <= next_chunk;
        poison_q <= poison_q || next_err;
        index_q <= index_q + 1'b1;
        read_done_q <= 1'b0;
        link_state_q <= LINK_IDLE;
      end else begin
        if (push_valid) read_done_q <= 1'b1;
        if (push_valid && rd_push.end_of_job) end_done_q <= 1'b1;
        if (push_valid && rd_push.stopped) stopped_q <= 1'b1;
        if (link_req_valid && link_req_grant) link_state_q <= LINK_WAIT;
        if ((link_state_q == LINK_WAIT) && link_rsp_valid) begin
          link_state_q <= LINK_HAVE;
          next_q <= link_rsp_next;
          next_err_q <= link_rsp_err;
        end
      end
    end
  end

  // Cut the jobs of a parked VOQ from the park until its resumed job comes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut_q <= '0;
    end else if (!run) begin
      cut_q <= '0;
    end else begin
      if (load && job.resume) cut_q[VOQ_AW'(job.voq)] <= 1'b0;
      if (cut_valid) cut_q[VOQ_AW'(cut_voq)] <= 1'b1;
    end
  end

  // Assertions
  a_rd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      chunk_rd_valid && !chunk_rd_ready |=> chunk_rd_valid && $stable(
      chunk_rd
  ));
  a_link_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_req_valid && !link_req_grant |=> link_req_valid && $stable(
      link_req_chunk
  ));
  a_grant_valid :
  assert property (@(posedge clk) disable iff (!rst_n) link_req_grant |-> link_req_valid);
  a_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) link_rsp_valid |-> link_state_q == LINK_WAIT);
  a_cut_range :
  assert property (@(posedge clk) disable iff (!rst_n) cut_valid |-> 32'(cut_voq) < NUM_VOQ);
  a_cut_not_resumed :
  assert property (@(posedge clk) disable iff (!rst_n)
      cut_valid && load && job.resume |-> cut_voq != job.voq);
  a_job_range :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid |-> job.stop > job.start);
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {job_valid, chunk_rd_ready, link_req_grant, link_rsp_valid}
  ));

endmodule
