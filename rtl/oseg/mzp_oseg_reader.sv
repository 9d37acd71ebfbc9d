// Chain walker

module mzp_oseg_reader #(
    parameter type CHUNK_RD_T = mzp_pkg::mzp_chunk_rd_t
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

    // Chunk reads to the memory port
    output logic      chunk_rd_valid,
    input  logic      chunk_rd_ready,
    output CHUNK_RD_T chunk_rd
);

  import mzp_pkg::*;
  import mzp_oseg_pkg::*;

  localparam int unsigned INDEX_W = OFFSET_W - 8;

  // Chunk reads queued behind the walk, so that links run ahead of the data
  localparam int unsigned READ_DEPTH = 8;

  typedef enum logic [1:0] {
    LINK_IDLE,
    LINK_WAIT,
    LINK_HAVE
  } link_state_e;

  logic active_q;
  mzp_chunk_t chunk_q;
  mzp_chunk_t next_q;
  logic [INDEX_W-1:0] index_q;
  logic [INDEX_W-1:0] first_index_q;
  logic [INDEX_W-1:0] last_index_q;
  logic [1:0] first_beat_q;
  logic [1:0] last_beat_q;
  logic read_done_q;
  link_state_e link_state_q;

  logic rd_push_valid;
  logic rd_push_ready;
  logic rd_queued;
  CHUNK_RD_T rd_push;
  logic [$clog2(READ_DEPTH+1)-1:0] unused_rd_count;

  logic link_need;
  logic have_next;
  mzp_chunk_t next_chunk;
  logic read_ok;
  logic chunk_done;
  logic finish;
  logic load;
  logic [OFFSET_W-1:0] job_last_byte;

  // Decide what the current chunk still needs
  assign link_need = (index_q != last_index_q);
  assign have_next = (link_state_q == LINK_HAVE) || ((link_state_q == LINK_WAIT) && link_rsp_valid);
  assign next_chunk = (link_state_q == LINK_HAVE) ? next_q : link_rsp_next;
  assign read_ok = read_done_q || (rd_push_valid && rd_push_ready);
  assign chunk_done = active_q && read_ok && (!link_need || have_next);
  assign finish = chunk_done && (index_q == last_index_q);
  assign job_ready = run && (!active_q || finish);
  assign load = job_valid && job_ready;
  assign job_last_byte = job.stop - OFFSET_W'(1);

  // Request the chunk's successor as soon as the chunk is known
  assign link_req_valid = active_q && link_need && (link_state_q == LINK_IDLE);
  assign link_req_chunk = chunk_q;

  // Queue the chunk's beats of this job for reading
  assign rd_push_valid = active_q && !read_done_q;
  always_comb begin
    rd_push = '0;
    rd_push.chunk = chunk_q;
    rd_push.first_beat = (index_q == first_index_q) ? first_beat_q : 2'd0;
    rd_push.last_beat = (index_q == last_index_q) ? last_beat_q : 2'd3;
  end

  mzp_fifo #(
      .T    (CHUNK_RD_T),
      .DEPTH(READ_DEPTH)
  ) u_reads (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rd_push_valid),
      .in_ready (rd_push_ready),
      .in_data  (rd_push),
      .out_valid(rd_queued),
      .out_ready(chunk_rd_ready || !run),
      .out_data (chunk_rd),
      .count    (unused_rd_count)
  );

  // Empty the read queue while the unit is stopped
  assign chunk_rd_valid = run && rd_queued;

  // Walk the chain
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      chunk_q <= '0;
      next_q <= '0;
      index_q <= '0;
      first_index_q <= '0;
      last_index_q <= '0;
      first_beat_q <= '0;
      last_beat_q <= '0;
      read_done_q <= 1'b0;
      link_state_q <= LINK_IDLE;
    end else if (!run) begin
      active_q <= 1'b0;
      read_done_q <= 1'b0;
      link_state_q <= LINK_IDLE;
    end else begin
      if (load) begin
        active_q <= 1'b1;
        chunk_q <= job.chunk;
        index_q <= INDEX_W'(job.start >> 8);
        first_index_q <= INDEX_W'(job.start >> 8);
        last_index_q <= INDEX_W'(job_last_byte >> 8);
        first_beat_q <= job.start[7:6];
        last_beat_q <= job_last_byte[7:6];
        read_done_q <= 1'b0;
        link_state_q <= LINK_IDLE;
      end else if (finish) begin
        active_q <= 1'b0;
      end else if (chunk_done) begin
        chunk_q <= next_chunk;
        index_q <= index_q + 1'b1;
        read_done_q <= 1'b0;
        link_state_q <= LINK_IDLE;
      end else begin
        if (rd_push_valid && rd_push_ready) read_done_q <= 1'b1;
        if (link_req_valid && link_req_grant) link_state_q <= LINK_WAIT;
        if ((link_state_q == LINK_WAIT) && link_rsp_valid) begin
          link_state_q <= LINK_HAVE;
          next_q <= link_rsp_next;
        end
      end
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
  a_job_range :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid |-> job.stop > job.start);
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {job_valid, chunk_rd_ready, link_req_grant, link_rsp_valid}
  ));

endmodule
