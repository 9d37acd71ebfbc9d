// Reassembly commit properties

module mzp_reasm_commit_props #(
    parameter int unsigned NUM_CHUNKS = 65536,
    parameter int unsigned NUM_IF = 256,
    parameter int unsigned ALLOC_DEPTH = 32,
    parameter int unsigned WRITE_DEPTH = 128,
    localparam int unsigned CHUNK_W = mzp_pkg::CHUNK_W,
    localparam int unsigned COUNT_W = 16,
    localparam int unsigned ALLOC_W = $clog2(ALLOC_DEPTH),
    localparam int unsigned WRITE_W = $clog2(WRITE_DEPTH),
    localparam int unsigned TS_W = mzp_pkg::TS_W
) (
    input logic clk,
    input logic rst_n,
    input logic alloc_req_valid,
    input logic alloc_req_ready,
    input mzp_pkg::mzp_alloc_req_t alloc_req,
    input logic alloc_rsp_valid,
    input mzp_pkg::mzp_alloc_rsp_t alloc_rsp,
    input logic chunk_wr_valid[2],
    input logic chunk_wr_ready[2],
    input mzp_pkg::mzp_chunk_wr_t chunk_wr[2],
    input logic wr_rsp_valid[2],
    input mzp_pkg::mzp_wr_rsp_t wr_rsp[2],
    input logic hdr_rec_valid,
    input logic hdr_rec_ready,
    input mzp_pkg::mzp_hdr_rec_t hdr_rec
);

  import mzp_pkg::*;

  localparam int unsigned GEN_W = 16;

  typedef struct packed {
    mzp_chunk_t chain;
    logic [GEN_W-1:0] gen;
  } owner_t;

  // Requests waiting for their answer: first chunk, or the chunk to link after
  logic [ALLOC_DEPTH-1:0] req_first;
  mzp_chunk_t req_prev[ALLOC_DEPTH];
  logic [ALLOC_W-1:0] req_head;
  logic [ALLOC_W-1:0] req_tail;

  // Chain of every chunk, by its first chunk, and per first chunk its use, the writes still
  // unanswered, the writes answered OKAY and any error
  mzp_chunk_t chain_of[NUM_CHUNKS];
  logic [GEN_W-1:0] gen_of[NUM_CHUNKS];
  logic [GEN_W-1:0] uses;
  logic [COUNT_W-1:0] unanswered[NUM_CHUNKS];
  logic [COUNT_W-1:0] answered[NUM_CHUNKS];
  logic [NUM_CHUNKS-1:0] failed;

  // Writes of each channel waiting for their answer, by chain and use
  owner_t write_owner[2][WRITE_DEPTH];
  logic [WRITE_W-1:0] write_head[2];
  logic [WRITE_W-1:0] write_tail[2];

  // Newest committed arrival stamp of each line interface and of the processor
  logic [TS_W-1:0] last_stamp[NUM_IF+1];
  logic [NUM_IF:0] stamped;

  logic alloc_fire;
  logic new_chain;
  logic write_fire[2];
  owner_t write_to[2];
  owner_t answer_to[2];
  logic answer_live[2];
  mzp_chunk_t event_chain[4];
  logic event_on[4];
  logic [COUNT_W-1:0] unanswered_next[4];
  logic [COUNT_W-1:0] answered_next[4];
  logic failed_next[4];
  logic rec_first;
  logic rec_seen;
  mzp_chunk_t rec_chain;
  logic rec_stream_known;
  int unsigned rec_stream;
  logic [TS_W-1:0] stamp_step;
  logic chain_done;

  assign alloc_fire = alloc_req_valid && alloc_req_ready;
  assign new_chain = alloc_rsp_valid && alloc_rsp.ok && (32'(alloc_rsp.chunk) < NUM_CHUNKS) &&
      req_first[req_head];
  assign rec_first = hdr_rec_valid && !rec_seen;
  assign rec_chain = hdr_rec.head;

  // Find the chain of each write and of each answer, and drop answers of an earlier use
  always_comb begin
    for (int c = 0; c < 2; c++) begin
      write_fire[c] = chunk_wr_valid[c] && chunk_wr_ready[c] &&
          (32'(chunk_wr[c].chunk) < NUM_CHUNKS);
      write_to[c].chain = chain_of[chunk_wr[c].chunk];
      write_to[c].gen = gen_of[chain_of[chunk_wr[c].chunk]];
      answer_to[c] = write_owner[c][write_head[c]];
      answer_live[c] = wr_rsp_valid[c] && (gen_of[answer_to[c].chain] == answer_to[c].gen);
      event_chain[c] = write_to[c].chain;
      event_on[c] = write_fire[c];
      event_chain[2+c] = answer_to[c].chain;
      event_on[2+c] = answer_live[c];
    end
  end

  // Sum every event of this cycle on the chain of each event, so that events on one chain agree
  always_comb begin
    for (int e = 0; e < 4; e++) begin
      unanswered_next[e] = unanswered[event_chain[e]];
      answered_next[e] = answered[event_chain[e]];
      failed_next[e] = failed[event_chain[e]];
      for (int c = 0; c < 2; c++) begin
        if (write_fire[c] && (write_to[c].chain == event_chain[e])) begin
          unanswered_next[e] = unanswered_next[e] + 1'b1;
        end
        if (answer_live[c] && (answer_to[c].chain == event_chain[e])) begin
          unanswered_next[e] = unanswered_next[e] - 1'b1;
          if (wr_rsp[c].err) failed_next[e] = 1'b1;
          else answered_next[e] = answered_next[e] + 1'b1;
        end
      end
    end
  end

  // Order records by line interface, or the processor, and by arrival stamp
  always_comb begin
    rec_stream_known = 1'b0;
    rec_stream = 0;
    if (hdr_rec.ih.src == SRC_LINE) begin
      rec_stream_known = 32'(hdr_rec.ih.in_if) < NUM_IF;
      rec_stream = 32'(hdr_rec.ih.in_if);
    end else if (hdr_rec.ih.src == SRC_PROC) begin
      rec_stream_known = 1'b1;
      rec_stream = NUM_IF;
    end
    stamp_step = hdr_rec.ih.timestamp - last_stamp[rec_stream];
    chain_done = (unanswered[rec_chain] == '0) && (answered[rec_chain] != '0) && !failed[rec_chain];
  end

  // Follow allocations, writes and answers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_head <= '0;
      req_tail <= '0;
      write_head[0] <= '0;
      write_head[1] <= '0;
      write_tail[0] <= '0;
      write_tail[1] <= '0;
      stamped <= '0;
      rec_seen <= 1'b0;
      uses <= '0;
    end else begin
      if (new_chain) uses <= uses + 1'b1;
      if (alloc_fire) begin
        req_first[req_tail] <= alloc_req.first;
        req_prev[req_tail] <= alloc_req.prev;
        req_tail <= req_tail + 1'b1;
      end
      if (alloc_rsp_valid) req_head <= req_head + 1'b1;
      for (int c = 0; c < 2; c++) begin
        if (write_fire[c]) begin
          write_owner[c][write_tail[c]] <= write_to[c];
          write_tail[c] <= write_tail[c] + 1'b1;
        end
        if (wr_rsp_valid[c]) write_head[c] <= write_head[c] + 1'b1;
      end
      rec_seen <= hdr_rec_valid && !hdr_rec_ready;
      if (rec_first && rec_stream_known) stamped[rec_stream] <= 1'b1;
    end
  end

  // Start a chain at a first chunk, or extend the chain of the chunk it follows
  always_ff @(posedge clk) begin
    if (rst_n && alloc_rsp_valid && alloc_rsp.ok && (32'(alloc_rsp.chunk) < NUM_CHUNKS)) begin
      if (req_first[req_head]) chain_of[alloc_rsp.chunk] <= alloc_rsp.chunk;
      else if (32'(req_prev[req_head]) < NUM_CHUNKS) begin
        chain_of[alloc_rsp.chunk] <= chain_of[req_prev[req_head]];
      end
    end

    // Write back the counts of the chains that events touched, and clear a new chain's
    for (int e = 0; e < 4; e++) begin
      if (rst_n && event_on[e]) begin
        unanswered[event_chain[e]] <= unanswered_next[e];
        answered[event_chain[e]] <= answered_next[e];
        failed[event_chain[e]] <= failed_next[e];
      end
    end
    if (rst_n && new_chain) begin
      gen_of[alloc_rsp.chunk] <= uses;
      unanswered[alloc_rsp.chunk] <= '0;
      answered[alloc_rsp.chunk] <= '0;
      failed[alloc_rsp.chunk] <= 1'b0;
    end
    if (rst_n && rec_first && rec_stream_known) last_stamp[rec_stream] <= hdr_rec.ih.timestamp;
  end

  // Properties, in the one-expression form the proof tools take
  p_commit_after_okay :
  assert property (@(posedge clk) !(rst_n && rec_first && (32'(rec_chain) < NUM_CHUNKS)) ||
      chain_done);
  p_commit_in_order :
  assert property (@(posedge clk) !(rst_n && rec_first && rec_stream_known && stamped[rec_stream]) ||
      ((stamp_step != '0) && !stamp_step[TS_W-1]));

  // The same properties as implications, for the simulator
`ifndef FORMAL
  int unsigned records = 0;

  always @(posedge clk) if (rst_n && rec_first) records++;

  final $display("commit %m: %0d records checked", records);

  a_commit_after_okay :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_first && (32'(rec_chain) < NUM_CHUNKS) |-> chain_done);
  a_commit_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_first && rec_stream_known && stamped[rec_stream] |->
      (stamp_step != '0) && !stamp_step[TS_W-1]);
`endif

endmodule
