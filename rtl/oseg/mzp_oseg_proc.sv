// Processor formatter

module mzp_oseg_proc #(
    parameter type SEG_CMD_T = mzp_pkg::mzp_seg_cmd_t,
    parameter type RD_DATA_T = mzp_pkg::mzp_rd_data_t,
    parameter type RELEASE_T = mzp_pkg::mzp_release_t,
    parameter int unsigned JOB_DEPTH = 16,
    localparam int unsigned DATA_W = mzp_pkg::PROC_DATA_W,
    localparam int unsigned KEEP_W = mzp_pkg::PROC_KEEP_W
) (
    input logic clk,
    input logic rst_n,
    input logic run,

    // Commands from the processor port scheduler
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

    // Processor transmit
    output logic              tx_tvalid,
    input  logic              tx_tready,
    output logic [DATA_W-1:0] tx_tdata,
    output logic [KEEP_W-1:0] tx_tkeep,
    output logic              tx_tlast,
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

  localparam int unsigned BEAT_W = 8;
  localparam int unsigned REL_DEPTH = 4;
  localparam int unsigned WORDS = MEM_DATA_W / DATA_W;

  typedef struct packed {
    mzp_desc_t desc;
    mzp_qid_t  qid;
  } proc_job_t;

  proc_job_t cmd_job;
  rd_job_t cmd_rd_job;
  logic job_in_ready;
  logic rd_job_in_ready;
  logic job_valid;
  logic job_pop;
  proc_job_t job;

  logic [MEM_DATA_W-1:0] beat_q;
  logic beat_valid_q;
  logic [2:0] word_q;
  logic [2:0] last_word_q;
  logic beat_last_q;
  logic [3:0] tail_bytes_q;
  logic [BEAT_W-1:0] beat_index_q;
  logic bad_q;
  RELEASE_T pkt_rel_q;

  logic out_free;
  logic rel_room;
  logic emit;
  logic emit_last;
  logic take;
  logic [OFFSET_W-1:0] job_bytes;
  logic first_beat;
  logic last_beat;
  logic [MEM_DATA_W-1:0] take_data;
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
    cmd_job.desc = cmd.desc;
    cmd_job.qid = cmd.qid;
    cmd_rd_job = '0;
    cmd_rd_job.chunk = cmd.desc.head;
    cmd_rd_job.start = '0;
    cmd_rd_job.stop = stored_bytes(cmd.desc.len);
  end

  mzp_fifo #(
      .T    (proc_job_t),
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

  // Emit one word per cycle from the held beat
  assign out_free = !tx_tvalid || tx_tready;
  assign rel_room = (32'(rel_count) + 32'(tx_tvalid && tx_tlast)) < REL_DEPTH;
  always_comb begin
    emit_last = beat_valid_q && beat_last_q && (word_q == last_word_q);
    emit = out_free && beat_valid_q && (!emit_last || rel_room);
    if (!emit) emit_last = 1'b0;
  end

  // Take the next beat when the held one is used up
  assign job_bytes = stored_bytes(job.desc.len);
  assign job_last_byte = job_bytes - 1'b1;
  assign first_beat = (beat_index_q == '0);
  assign last_beat = (beat_index_q == BEAT_W'(job_last_byte >> 6));
  assign take = rd_data_valid && job_valid && (!beat_valid_q || (emit && (word_q == last_word_q)));
  assign rd_data_ready = take;
  assign job_pop = take && last_beat;

  // Put the rebuilt IH in place of the stored one
  always_comb begin
    take_data = rd_data.data;
    if (first_beat) begin
      take_data[QUAD_BITS-1:0] = rebuild_ih(rd_data.data[QUAD_BITS-1:0], job.desc, job.qid, 1'b0);
    end
  end

  always_ff @(posedge clk) begin
    if (take) beat_q <= take_data;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
      word_q <= '0;
      last_word_q <= '0;
      beat_last_q <= 1'b0;
      tail_bytes_q <= '0;
      beat_index_q <= '0;
      bad_q <= 1'b0;
      pkt_rel_q <= '0;
    end else if (!run) begin
      beat_valid_q <= 1'b0;
      word_q <= '0;
      beat_index_q <= '0;
    end else begin
      if (emit) word_q <= word_q + 1'b1;
      if (emit && (word_q == last_word_q) && !take) beat_valid_q <= 1'b0;
      if (take) begin
        beat_valid_q <= 1'b1;
        word_q <= '0;
        beat_last_q <= last_beat;
        last_word_q <= last_beat ? job_last_byte[5:3] : 3'(WORDS - 1);
        tail_bytes_q <= {1'b0, job_last_byte[2:0]} + 4'd1;
        beat_index_q <= last_beat ? '0 : beat_index_q + 1'b1;
        bad_q <= (first_beat ? 1'b0 : bad_q) | rd_data.err;
        if (first_beat) begin
          pkt_rel_q <= '0;
          pkt_rel_q.head <= job.desc.head;
          pkt_rel_q.nchunks <= job.desc.nchunks;
        end
      end
    end
  end

  // Output beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_tvalid <= 1'b0;
      tx_tlast  <= 1'b0;
      tx_tuser  <= 1'b0;
      tx_tkeep  <= '0;
      out_rel_q <= '0;
    end else if (!run) begin
      tx_tvalid <= 1'b0;
    end else if (out_free) begin
      tx_tvalid <= emit;
      if (emit) begin
        tx_tlast  <= emit_last;
        tx_tuser  <= emit_last && bad_q;
        tx_tkeep  <= emit_last ? KEEP_W'((9'h1 << tail_bytes_q) - 1'b1) : '1;
        out_rel_q <= pkt_rel_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (emit) tx_tdata <= beat_q[32'(word_q)*DATA_W+:DATA_W];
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

  // The command's burst flags and the beat's last flag are not needed here
  assign unused_ok = ^{cmd.resume, cmd.burst_last, rd_data.last};

  // Assertions
  a_rd_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_data_valid && !rd_data_ready |=> rd_data_valid && $stable(
      rd_data
  ));
  a_tx_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_tvalid && !tx_tready |=> tx_tvalid && $stable(
      {tx_tdata, tx_tkeep, tx_tlast, tx_tuser}
  ));
  a_rel_room :
  assert property (@(posedge clk) disable iff (!rst_n) rel_push |-> 32'(rel_count) < REL_DEPTH);
  a_keep_full :
  assert property (@(posedge clk) disable iff (!rst_n) tx_tvalid && !tx_tlast |-> &tx_tkeep);
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {cmd_valid, rd_data_valid, tx_tready, rel_ready}
  ));

endmodule
