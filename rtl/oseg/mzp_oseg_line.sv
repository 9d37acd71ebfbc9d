// Line formatter

module mzp_oseg_line #(
    parameter type SEG_CMD_T = mzp_pkg::mzp_seg_cmd_t,
    parameter type RD_DATA_T = mzp_pkg::mzp_rd_data_t,
    parameter type RELEASE_T = mzp_pkg::mzp_release_t,
    parameter int unsigned JOB_DEPTH = 32,
    localparam int unsigned DATA_W = mzp_pkg::LINE_DATA_W,
    localparam int unsigned KEEP_W = mzp_pkg::LINE_KEEP_W,
    localparam int unsigned IF_W = mzp_pkg::IF_W
) (
    input logic clk,
    input logic rst_n,
    input logic run,

    // Commands from the line scheduler
    input  logic     cmd_valid,
    output logic     cmd_ready,
    input  SEG_CMD_T cmd,

    // Chain walk
    output logic                  rd_job_valid,
    input  logic                  rd_job_ready,
    output mzp_oseg_pkg::rd_job_t rd_job,

    // Read data in request order
    input  logic     rd_data_valid,
    output logic     rd_data_ready,
    input  RD_DATA_T rd_data,

    // Line transmit
    output logic              tx_tvalid,
    input  logic              tx_tready,
    output logic [DATA_W-1:0] tx_tdata,
    output logic [KEEP_W-1:0] tx_tkeep,
    output logic              tx_tlast,
    output logic [  IF_W-1:0] tx_tid,
    output logic              tx_tuser,

    // Release of each copy after its last beat
    output logic     rel_valid,
    input  logic     rel_ready,
    output RELEASE_T rel,

    // Counter events
    output logic evt_pkt,
    output logic evt_beat,
    output logic evt_err
);

  import mzp_pkg::*;
  import mzp_oseg_pkg::*;

  localparam int unsigned BUF_QUADS = 8;
  localparam int unsigned COUNT_W = 4;
  localparam int unsigned BEAT_W = 8;
  localparam int unsigned REL_DEPTH = 4;

  typedef struct packed {
    logic [IF_W-1:0] out_if;
    mzp_len_t len;
    mzp_nchunk_t nchunks;
    mzp_chunk_t head;
  } line_job_t;

  line_job_t cmd_job;
  logic job_in_ready;
  logic job_valid;
  logic job_pop;
  line_job_t job;
  logic rd_job_in_ready;
  rd_job_t cmd_rd_job;

  logic [BUF_QUADS-1:0][QUAD_BITS-1:0] buf_q;
  logic [COUNT_W-1:0] count_q;
  logic [BEAT_W-1:0] beat_q;
  logic tail_q;
  logic [4:0] tail_bytes_q;
  logic bad_q;
  logic [IF_W-1:0] tid_q;
  RELEASE_T pkt_rel_q;

  logic out_free;
  logic rel_room;
  logic [1:0] emit_n;
  logic emit_last;
  logic [COUNT_W-1:0] remain;
  logic [OFFSET_W-1:0] job_bytes;
  logic [BEAT_W-1:0] job_last_beat;
  logic first_beat;
  logic last_beat;
  logic [2:0] quad_lo;
  logic [2:0] quad_hi;
  logic [2:0] quad_in;
  logic take;
  logic [BUF_QUADS-1:0][QUAD_BITS-1:0] buf_next;
  logic [3:0][QUAD_BITS-1:0] beat_quads;
  logic [5:0] last_bytes;

  RELEASE_T out_rel_q;
  logic rel_push;
  logic [$clog2(REL_DEPTH+1)-1:0] rel_count;
  logic [OFFSET_W-1:0] job_last_byte;
  logic [$clog2(JOB_DEPTH+1)-1:0] unused_job_count;
  logic [1:0] unused_rd_job_count;
  logic unused_rel_ready;
  logic unused_ok;

  // Accept a command once both job queues have room
  assign cmd_ready = run && job_in_ready && rd_job_in_ready;

  always_comb begin
    cmd_job = '0;
    cmd_job.out_if = cmd.desc.out_if;
    cmd_job.len = cmd.desc.len;
    cmd_job.nchunks = cmd.desc.nchunks;
    cmd_job.head = cmd.desc.head;
    cmd_rd_job = '0;
    cmd_rd_job.chunk = cmd.desc.head;
    cmd_rd_job.start = '0;
    cmd_rd_job.stop = stored_bytes(cmd.desc.len);
  end

  mzp_fifo #(
      .T    (line_job_t),
      .DEPTH(JOB_DEPTH)
  ) u_jobs (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cmd_valid && cmd_ready),
      .in_ready (job_in_ready),
      .in_data  (cmd_job),
      .out_valid(job_valid),
      .out_ready(job_pop),
      .out_data (job),
      .count    (unused_job_count)
  );

  mzp_fifo #(
      .T    (rd_job_t),
      .DEPTH(2)
  ) u_rd_jobs (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cmd_valid && cmd_ready),
      .in_ready (rd_job_in_ready),
      .in_data  (cmd_rd_job),
      .out_valid(rd_job_valid),
      .out_ready(rd_job_ready),
      .out_data (rd_job),
      .count    (unused_rd_job_count)
  );

  // Emit two quads per beat, or the last one alone
  assign out_free = !tx_tvalid || tx_tready;
  assign rel_room = (32'(rel_count) + 32'(tx_tvalid && tx_tlast)) < REL_DEPTH;
  always_comb begin
    emit_n = 2'd0;
    if (out_free) begin
      if (count_q >= COUNT_W'(2)) emit_n = 2'd2;
      else if ((count_q == COUNT_W'(1)) && tail_q) emit_n = 2'd1;
    end
    emit_last = tail_q && (emit_n != 2'd0) && (count_q == COUNT_W'(emit_n));
    if (emit_last && !rel_room) begin
      emit_n = 2'd0;
      emit_last = 1'b0;
    end
  end
  assign remain = count_q - COUNT_W'(emit_n);

  // Quads of the next beat, without the IH
  assign job_bytes = stored_bytes(job.len);
  assign job_last_byte = job_bytes - 1'b1;
  assign job_last_beat = BEAT_W'(job_last_byte >> 6);
  assign first_beat = (beat_q == '0);
  assign last_beat = (beat_q == job_last_beat);
  assign quad_lo = first_beat ? 3'd1 : 3'd0;
  assign quad_hi = last_beat ? {1'b0, job_last_byte[5:4]} + 3'd1 : 3'd4;
  assign quad_in = quad_hi - quad_lo;
  assign beat_quads = rd_data.data;

  // Start a packet only on an empty buffer, so packets never share a beat
  always_comb begin
    take = 1'b0;
    if (rd_data_valid && job_valid) begin
      if (first_beat) take = (remain == '0);
      else take = (32'(remain) + 32'(quad_in)) <= BUF_QUADS;
    end
  end
  assign rd_data_ready = take;
  assign job_pop = take && last_beat;

  // Shift out emitted quads and append the new ones
  always_comb begin
    for (int unsigned i = 0; i < BUF_QUADS; i++) begin
      int unsigned from;
      from = i + 32'(emit_n);
      buf_next[i] = (from < BUF_QUADS) ? buf_q[from] : '0;
      if (take && (i >= 32'(remain)) && (i < 32'(remain) + 32'(quad_in))) begin
        buf_next[i] = beat_quads[2'(32'(quad_lo)+i-32'(remain))];
      end
    end
  end

  always_ff @(posedge clk) begin
    buf_q <= buf_next;
  end

  // Track the packet held in the buffer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      beat_q <= '0;
      tail_q <= 1'b0;
      tail_bytes_q <= '0;
      bad_q <= 1'b0;
      tid_q <= '0;
      pkt_rel_q <= '0;
    end else if (!run) begin
      count_q <= '0;
      beat_q  <= '0;
      tail_q  <= 1'b0;
    end else begin
      count_q <= remain + (take ? COUNT_W'(quad_in) : '0);
      if (emit_last) tail_q <= 1'b0;
      if (take) begin
        beat_q <= last_beat ? '0 : beat_q + 1'b1;
        bad_q  <= (first_beat ? 1'b0 : bad_q) | rd_data.err;
        if (first_beat) begin
          tid_q <= job.out_if;
          pkt_rel_q <= '0;
          pkt_rel_q.head <= job.head;
          pkt_rel_q.nchunks <= job.nchunks;
        end
        if (last_beat) begin
          tail_q <= 1'b1;
          tail_bytes_q <= {1'b0, job_last_byte[3:0]} + 5'd1;
        end
      end
    end
  end

  // Output beat
  assign last_bytes = 6'(16 * (32'(emit_n) - 1)) + 6'(tail_bytes_q);
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_tvalid <= 1'b0;
      tx_tlast  <= 1'b0;
      tx_tuser  <= 1'b0;
      tx_tkeep  <= '0;
      tx_tid    <= '0;
      out_rel_q <= '0;
    end else if (!run) begin
      tx_tvalid <= 1'b0;
    end else if (out_free) begin
      tx_tvalid <= (emit_n != 2'd0);
      if (emit_n != 2'd0) begin
        tx_tlast <= emit_last;
        tx_tuser <= emit_last && bad_q;
        tx_tkeep <= emit_last ? KEEP_W'((33'h1 << last_bytes) - 1'b1) : '1;
        tx_tid <= tid_q;
        out_rel_q <= pkt_rel_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (out_free && (emit_n != 2'd0)) begin
      tx_tdata <= {(emit_n == 2'd2) ? buf_q[1] : '0, buf_q[0]};
    end
  end

  // Release after the last beat has gone
  assign rel_push = tx_tvalid && tx_tready && tx_tlast;

  mzp_fifo #(
      .T    (RELEASE_T),
      .DEPTH(REL_DEPTH)
  ) u_rel (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rel_push),
      .in_ready (unused_rel_ready),
      .in_data  (out_rel_q),
      .out_valid(rel_valid),
      .out_ready(rel_ready),
      .out_data (rel),
      .count    (rel_count)
  );

  assign evt_beat  = tx_tvalid && tx_tready;
  assign evt_pkt   = rel_push;
  assign evt_err   = rel_push && tx_tuser;

  // The command's queue and flow fields and the beat's last flag are not needed here
  assign unused_ok = ^{cmd, rd_data.last};

  // Assertions
  a_rd_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_data_valid && !rd_data_ready |=> rd_data_valid && $stable(
      rd_data
  ));
  a_tx_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_tvalid && !tx_tready |=> tx_tvalid && $stable(
      {tx_tdata, tx_tkeep, tx_tlast, tx_tid, tx_tuser}
  ));
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= COUNT_W'(BUF_QUADS));
  a_rel_room :
  assert property (@(posedge clk) disable iff (!rst_n) rel_push |-> 32'(rel_count) < REL_DEPTH);
  a_keep_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_tvalid |-> ((tx_tkeep & (tx_tkeep + 1'b1)) == '0) && tx_tkeep[0]);
  a_keep_full :
  assert property (@(posedge clk) disable iff (!rst_n) tx_tvalid && !tx_tlast |-> &tx_tkeep);
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {cmd_valid, rd_data_valid, tx_tready, rel_ready}
  ));

endmodule
