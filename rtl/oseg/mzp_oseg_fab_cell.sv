// Fabric cell formatter

module mzp_oseg_fab_cell #(
    parameter mzp_pkg::mzp_cfg_t CFG = mzp_pkg::MZP_CFG_DEFAULT,
    parameter type RD_DATA_T = mzp_pkg::mzp_rd_data_t,
    parameter type RELEASE_T = mzp_pkg::mzp_release_t,
    parameter int unsigned TAG_DEPTH = 32,
    localparam int unsigned NUM_PORTS = CFG.num_fab_ports,
    localparam int unsigned NUM_VOQ = CFG.num_fab_ports * CFG.num_classes,
    localparam int unsigned PORT_W = mzp_pkg::PORT_W,
    localparam int unsigned VOQ_W = mzp_oseg_pkg::VOQ_W,
    localparam int unsigned QUAD_W = mzp_oseg_pkg::QUAD_W,
    localparam int unsigned CELL_DATA_W = mzp_pkg::CELL_DATA_W,
    localparam int unsigned CELL_HDR_W = mzp_pkg::CELL_HDR_W
) (
    input logic              clk,
    input logic              rst_n,
    input logic              run,
    input logic [PORT_W-1:0] port_id,

    // Cell jobs in stream order
    input  logic                   job_valid,
    output logic                   job_ready,
    input  mzp_oseg_pkg::fab_job_t job,
    input  logic                   job_err,

    // Chunk of every read in request order, and the read data
    input  logic                tag_valid,
    output logic                tag_ready,
    input  mzp_pkg::mzp_chunk_t tag_chunk,
    input  logic                tag_end,
    input  logic                tag_stopped,
    input  logic                rd_data_valid,
    output logic                rd_data_ready,
    input  RD_DATA_T            rd_data,

    // Credits: destinations that hold one, cells that take one, cells given back
    input  logic [NUM_PORTS-1:0] credit_ok,
    output logic                 claim_valid,
    output logic [   PORT_W-1:0] claim_dst,
    output logic                 unclaimed_valid,
    output logic [   PORT_W-1:0] unclaimed_dst,
    output logic [   QUAD_W-1:0] unclaimed_cells,
    output logic                 spec_done_valid,
    output logic [   PORT_W-1:0] spec_done_dst,

    // Beats taken or dropped, and speculative packets that ended without a park
    output logic                 used_valid,
    output logic [   PORT_W-1:0] used_dst,
    output logic                 spec_whole_valid,
    output logic                 covered_done_valid,
    output logic                 stop_done_valid,

    // Parks and the packets that were planned behind a parked one
    output logic                                   park_valid,
    output logic                       [VOQ_W-1:0] park_voq,
    output mzp_oseg_pkg::park_word_t               park_word,
    output logic                                   stale_valid,
    output logic                       [VOQ_W-1:0] stale_voq,
    output mzp_oseg_pkg::follow_word_t             stale_word,

    // Control cell that goes ahead of data in this cycle
    input logic                   ctrl_take,
    input logic [ CELL_HDR_W-1:0] ctrl_hdr,
    input logic [CELL_DATA_W-1:0] ctrl_data,

    // Fabric transmit
    output logic                   tx_valid,
    output logic [ CELL_HDR_W-1:0] tx_hdr,
    output logic [CELL_DATA_W-1:0] tx_data,

    // Release of each copy after the cell with its last byte
    output logic     rel_valid,
    input  logic     rel_ready,
    output RELEASE_T rel,

    // Counter events
    output logic              evt_cell,
    output logic              evt_ctrl,
    output logic              evt_pkt,
    output logic              evt_err,
    output mzp_pkg::mzp_len_t evt_err_len
);

  import mzp_pkg::*;
  import mzp_oseg_pkg::*;

  localparam int unsigned BUF_QUADS = 8;
  localparam int unsigned COUNT_W = 4;
  localparam int unsigned BEAT_W = 8;
  localparam int unsigned CELL_ID_W = 8;
  localparam int unsigned REL_DEPTH = 8;
  localparam int unsigned VOQ_AW = (NUM_VOQ > 1) ? $clog2(NUM_VOQ) : 1;
  localparam int unsigned PORT_AW = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam int unsigned TAG_CW = $clog2(TAG_DEPTH + 1);

  typedef struct packed {
    logic bad;
    logic [CELL_ID_W-1:0] cell_id;
    mzp_len_t len;
    RELEASE_T rel;
  } rel_wait_t;

  typedef struct packed {
    logic end_of_job;
    logic stopped;
    mzp_chunk_t chunk;
  } tag_t;

  // Cell buffer and the stream it holds
  logic [BUF_QUADS-1:0][QUAD_BITS-1:0] buf_q;
  logic [BUF_QUADS-1:0] sop_q;
  logic [BUF_QUADS-1:0] bad_q;
  logic [COUNT_W-1:0] count_q;
  logic [SEQ_W-1:0] cell_seq_q;
  logic [PORT_W-1:0] cell_dst_q;
  logic [CLASS_W-1:0] cell_cls_q;
  logic [CELL_ID_W-1:0] cell_count_q;

  // Position in the current job
  logic [BEAT_W-1:0] beat_q;
  logic sticky_q;
  logic [QUAD_W-1:0] claimed_q;

  // State per VOQ
  logic [NUM_VOQ-1:0][SEQ_W-1:0] seq_q;
  logic [NUM_VOQ-1:0] park_err_q;
  logic [NUM_VOQ-1:0] dropping_q;

  logic emit_full;
  logic emit_pad;
  logic close_pop;
  logic [COUNT_W-1:0] emit_n;
  logic [COUNT_W-1:0] remain;
  logic [CELL_ID_W-1:0] cell_count_next;

  logic [QUAD_W-1:0] stop_quad;
  logic [BEAT_W-1:0] first_beat;
  logic [BEAT_W-1:0] last_beat;
  logic [BEAT_W-1:0] this_beat;
  logic job_first;
  logic job_last;
  logic [2:0] quad_lo;
  logic [2:0] quad_hi;
  logic [2:0] quad_in;
  logic [VOQ_AW-1:0] job_index;
  logic [PORT_W-1:0] job_dst;
  logic dropping;
  logic [COUNT_W-1:0] open_pos;
  logic opens;
  logic data_end;
  logic short;
  logic [COUNT_W-1:0] quad_keep;
  logic sticky_in;
  logic sticky_now;
  logic rel_push;
  logic rel_push_ready;
  logic take;
  logic drop_take;
  logic pop_data;
  logic claim;
  logic park;
  logic [QUAD_W-1:0] claimed_total;
  logic same_stream;
  logic [3:0][QUAD_BITS-1:0] beat_quads;
  logic [OFFSET_W-1:0] pkt_bytes;
  logic [QUAD_W-1:0] final_quad;
  logic [3:0] final_bytes;
  logic [COUNT_W-1:0] final_pos;

  logic [BUF_QUADS-1:0][QUAD_BITS-1:0] buf_next;
  logic [BUF_QUADS-1:0] sop_next;
  logic [BUF_QUADS-1:0] bad_next;
  mzp_cell_hdr_t cell_hdr;
  logic [3:0] cell_valid;

  logic tag_head_valid;
  tag_t tag_head;
  logic tag_pop;
  logic tag_in_ready;
  logic [TAG_CW-1:0] tag_count;

  rel_wait_t rel_in;
  rel_wait_t rel_head;
  logic rel_head_valid;
  logic [CELL_ID_W-1:0] rel_age;
  logic [$clog2(REL_DEPTH+1)-1:0] unused_rel_count;
  logic unused_ok;

  // Send a full cell, or pad out a cell that a close job ends
  assign emit_full = !ctrl_take && (count_q >= COUNT_W'(4));
  assign close_pop = !ctrl_take && !emit_full && job_valid && job.close;
  assign emit_pad = close_pop && (count_q != '0);
  assign emit_n = emit_full ? COUNT_W'(4) : (emit_pad ? count_q : '0);
  assign remain = count_q - emit_n;
  assign cell_count_next = cell_count_q + CELL_ID_W'(emit_full || emit_pad);

  // Locate the next beat inside the job, which always runs to the packet's end
  assign stop_quad = stored_quads(job.desc.len);
  assign first_beat = BEAT_W'(job.start_quad >> 2);
  assign last_beat = BEAT_W'((stop_quad - 1'b1) >> 2);
  assign this_beat = first_beat + beat_q;
  assign job_first = (beat_q == '0);
  assign job_last = (this_beat == last_beat);
  assign quad_lo = job_first ? {1'b0, job.start_quad[1:0]} : 3'd0;
  assign quad_hi = job_last ? {1'b0, 2'(stop_quad - 1'b1)} + 3'd1 : 3'd4;
  assign quad_in = quad_hi - quad_lo;

  // Drop the jobs of a parked VOQ until its resumed packet comes
  assign job_index = VOQ_AW'(job.voq);
  assign job_dst = PORT_W'(job.voq >> CLASS_W);
  assign dropping = dropping_q[job_index] && !(job_first && job.resume);

  // A quad that lands in slot 0 opens a cell, which needs a credit or parks the packet there
  assign open_pos = (remain + COUNT_W'(3)) & ~COUNT_W'(3);
  assign opens = (32'(open_pos) < 32'(remain) + 32'(quad_in));
  assign data_end = rd_data.last && tag_head.end_of_job && !job_last;
  assign short = opens && (!credit_ok[PORT_AW'(job_dst)] || data_end);
  assign quad_keep = short ? (open_pos - remain) : COUNT_W'(quad_in);

  // Find the packet's last quad and the bytes it holds
  assign pkt_bytes = stored_bytes(job.desc.len);
  assign final_quad = stop_quad - 1'b1;
  assign final_bytes = pkt_bytes[3:0];
  assign final_pos = remain + COUNT_W'(quad_in) - 1'b1;

  // Carry the packet's error from earlier beats and from before a park
  assign sticky_in = job_first ? (!job.pkt_start && park_err_q[job_index]) : sticky_q;
  assign sticky_now = sticky_in || rd_data.err || job_err;

  // Rebuild the IH and clear the bytes past the packet's end
  always_comb begin
    beat_quads = rd_data.data;
    if (job.pkt_start && (this_beat == '0)) begin
      beat_quads[0] = rebuild_ih(rd_data.data[QUAD_BITS-1:0], job.desc, job.qid, 1'b1);
    end
    if (job_last && (final_bytes != '0)) begin
      for (int unsigned byte_index = 0; byte_index < SLOT_BYTES; byte_index++) begin
        if (byte_index >= 32'(final_bytes)) begin
          beat_quads[final_quad[1:0]][8*byte_index+:8] = 8'h00;
        end
      end
    end
  end

  // Take a beat when it fits, starting another stream only on an empty buffer
  assign same_stream = (job.voq == VOQ_W'({cell_dst_q, cell_cls_q}));
  always_comb begin
    take = 1'b0;
    drop_take = 1'b0;
    if (run && rd_data_valid && job_valid && !job.close) begin
      if (dropping) begin
        drop_take = 1'b1;
      end else begin
        take = ((32'(remain) + 32'(quad_in)) <= BUF_QUADS) &&
            (!job_last || short || rel_push_ready) &&
            (!job_first || (remain == '0) || same_stream);
      end
    end
  end
  assign claim = take && opens && !short;
  assign park = take && short;
  assign pop_data = (take || drop_take) && rd_data.last && tag_head.end_of_job;
  assign rel_push = take && job_last && !short;
  assign rd_data_ready = take || drop_take;
  assign job_ready = pop_data || close_pop;
  assign tag_pop = (take || drop_take) && rd_data.last;

  // Credits and cells for the counters
  assign claimed_total = claimed_q + QUAD_W'(claim);
  assign claim_valid = claim;
  assign claim_dst = job_dst;
  assign unclaimed_cells = job.cells - claimed_total;
  assign unclaimed_valid = pop_data && (unclaimed_cells != '0);
  assign unclaimed_dst = job_dst;
  assign spec_done_valid = pop_data && job.spec;
  assign spec_done_dst = job_dst;
  assign used_valid = rd_data_ready;
  assign used_dst = job_dst;
  assign spec_whole_valid = rel_push && job.spec;
  assign covered_done_valid = pop_data && !job.spec;
  assign stop_done_valid = pop_data && tag_head.stopped;

  // Park the packet at the cell that found no credit
  assign park_valid = park;
  assign park_voq = job.voq;
  always_comb begin
    park_word = '0;
    park_word.quad = QUAD_W'({this_beat, 2'b00}) + QUAD_W'(quad_lo) + QUAD_W'(open_pos - remain);
    park_word.chunk = tag_head.chunk;
    park_word.desc = job.desc;
    park_word.qid = job.qid;
  end

  // Keep each packet that was planned behind the parked one
  assign stale_valid = drop_take && job_first && job.pkt_start;
  assign stale_voq   = job.voq;
  assign stale_word  = '{desc: job.desc, qid: job.qid};

  // Chunk of the beat at the head of the read data
  mzp_fifo #(
      .T    (tag_t),
      .DEPTH(TAG_DEPTH)
  ) u_tags (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (tag_valid),
      .in_ready (tag_in_ready),
      .in_data  ('{end_of_job: tag_end, stopped: tag_stopped, chunk: tag_chunk}),
      .out_valid(tag_head_valid),
      .out_ready(tag_pop),
      .out_data (tag_head),
      .count    (tag_count)
  );

  assign tag_ready = (tag_count != TAG_CW'(TAG_DEPTH));

  // Shift out the sent cell and append the new quads
  always_comb begin
    for (int unsigned i = 0; i < BUF_QUADS; i++) begin
      int unsigned from;
      from = i + 32'(emit_n);
      buf_next[i] = (from < BUF_QUADS) ? buf_q[from] : '0;
      sop_next[i] = (from < BUF_QUADS) ? sop_q[from] : 1'b0;
      bad_next[i] = (from < BUF_QUADS) ? bad_q[from] : 1'b0;
      if (take && (i >= 32'(remain)) && (i < 32'(remain) + 32'(quad_keep))) begin
        buf_next[i] = beat_quads[2'(32'(quad_lo)+i-32'(remain))];
        sop_next[i] = job.pkt_start && (this_beat == '0) && (i == 32'(remain));
        bad_next[i] = sticky_now;
      end
    end
  end

  always_ff @(posedge clk) begin
    buf_q <= buf_next;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sop_q <= '0;
      bad_q <= '0;
      count_q <= '0;
      beat_q <= '0;
      sticky_q <= 1'b0;
      claimed_q <= '0;
      cell_seq_q <= '0;
      cell_dst_q <= '0;
      cell_cls_q <= '0;
      cell_count_q <= '0;
      seq_q <= '0;
      park_err_q <= '0;
      dropping_q <= '0;
    end else if (!run) begin
      sop_q <= '0;
      bad_q <= '0;
      count_q <= '0;
      beat_q <= '0;
      sticky_q <= 1'b0;
      claimed_q <= '0;
      seq_q <= '0;
      park_err_q <= '0;
      dropping_q <= '0;
    end else begin
      sop_q <= sop_next;
      bad_q <= bad_next;
      count_q <= remain + (take ? quad_keep : '0);
      cell_count_q <= cell_count_next;
      if (emit_full || emit_pad) cell_seq_q <= cell_seq_q + 1'b1;
      if (take || drop_take) beat_q <= pop_data ? '0 : beat_q + 1'b1;
      if (take) sticky_q <= sticky_now;
      claimed_q <= pop_data ? '0 : claimed_total;
      if (claim) seq_q[job_index] <= seq_q[job_index] + 1'b1;
      if (take && job_first && (remain == '0)) begin
        cell_seq_q <= seq_q[job_index];
        cell_dst_q <= job_dst;
        cell_cls_q <= CLASS_W'(job.voq);
      end
      if (take && job_first && job.resume) dropping_q[job_index] <= 1'b0;
      if (park) begin
        dropping_q[job_index] <= 1'b1;
        park_err_q[job_index] <= sticky_now;
      end
    end
  end

  // Cell header
  always_comb begin
    cell_valid = '0;
    for (int unsigned i = 0; i < 4; i++) cell_valid[i] = (i < 32'(count_q));
    cell_hdr = '0;
    cell_hdr.ctype = CELL_DATA;
    cell_hdr.dst = cell_dst_q;
    cell_hdr.src = port_id;
    cell_hdr.cls = cell_cls_q;
    cell_hdr.seq = cell_seq_q;
    cell_hdr.err = |(bad_q[3:0] & cell_valid);
    for (int i = 3; i >= 0; i--) begin
      if (sop_q[i] && cell_valid[i]) begin
        cell_hdr.sop = 1'b1;
        cell_hdr.sop_slot = 2'(i);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_valid <= 1'b0;
      tx_hdr   <= '0;
    end else begin
      tx_valid <= run && (ctrl_take || emit_full || emit_pad);
      tx_hdr   <= ctrl_take ? ctrl_hdr : CELL_HDR_W'(cell_hdr);
    end
  end

  always_ff @(posedge clk) begin
    if (ctrl_take) begin
      tx_data <= ctrl_data;
    end else begin
      for (int unsigned i = 0; i < 4; i++) begin
        tx_data[i*QUAD_BITS+:QUAD_BITS] <= cell_valid[i] ? buf_q[i] : '0;
      end
    end
  end

  // Hold each release until the cell with the packet's last quad has gone
  always_comb begin
    rel_in = '0;
    rel_in.bad = sticky_now;
    rel_in.cell_id = cell_count_next + CELL_ID_W'(final_pos >= COUNT_W'(4));
    rel_in.rel.head = job.desc.head;
    rel_in.rel.nchunks = job.desc.nchunks;
    rel_in.len = job.desc.len;
  end

  mzp_fifo #(
      .T    (rel_wait_t),
      .DEPTH(REL_DEPTH)
  ) u_rel (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rel_push),
      .in_ready (rel_push_ready),
      .in_data  (rel_in),
      .out_valid(rel_head_valid),
      .out_ready(rel_valid && rel_ready),
      .out_data (rel_head),
      .count    (unused_rel_count)
  );

  assign rel_age = cell_count_q - rel_head.cell_id;
  assign rel_valid = rel_head_valid && (rel_age != '0) && !rel_age[CELL_ID_W-1];
  assign rel = rel_head.rel;

  assign evt_cell = emit_full || emit_pad;
  assign evt_ctrl = ctrl_take;
  assign evt_pkt = rel_valid && rel_ready;
  assign evt_err = rel_valid && rel_ready && rel_head.bad;
  assign evt_err_len = rel_head.len;

  // The tag queue is never offered more than tag_ready allows
  assign unused_ok = ^{pkt_bytes, final_quad, tag_in_ready};

  // Assertions
  a_rd_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_data_valid && !rd_data_ready |=> rd_data_valid && $stable(
      rd_data
  ));
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= COUNT_W'(BUF_QUADS));
  a_one_start :
  assert property (@(posedge clk) disable iff (!rst_n) emit_full || emit_pad |-> $onehot0(
      sop_q[3:0] & cell_valid
  ));
  a_run_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && job_first && (remain != '0) |-> job.voq == VOQ_W'({cell_dst_q, cell_cls_q}));
  a_rel_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rel_valid && !rel_ready |=> rel_valid && $stable(
      rel
  ));
  a_tag_for_data :
  assert property (@(posedge clk) disable iff (!rst_n) take || drop_take |-> tag_head_valid);
  a_end_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && job_last |-> rd_data.last && tag_head.end_of_job);
  a_stop_parks :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && data_end |-> opens && job.spec);
  a_tag_room :
  assert property (@(posedge clk) disable iff (!rst_n) tag_valid |-> tag_ready);
  a_cells_as_planned :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && job_last && !short |-> claimed_total == job.cells);
  a_park_speculative :
  assert property (@(posedge clk) disable iff (!rst_n) park |-> job.spec);
  a_resume_on_cell :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && job_first && job.resume |-> remain[1:0] == 2'd0);
  a_stale_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      drop_take && job_first |-> job.pkt_start && !job.resume);
  a_close_after_park :
  assert property (@(posedge clk) disable iff (!rst_n)
      close_pop && dropping_q[job_index] |-> count_q == '0);
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {job_valid, rd_data_valid, ctrl_take, rel_ready, tag_valid}
  ));

endmodule
