// Fabric cell formatter

module mzp_oseg_fab_cell #(
    parameter mzp_pkg::mzp_cfg_t CFG = mzp_pkg::MZP_CFG_DEFAULT,
    parameter type RD_DATA_T = mzp_pkg::mzp_rd_data_t,
    parameter type RELEASE_T = mzp_pkg::mzp_release_t,
    localparam int unsigned NUM_VOQ = CFG.num_fab_ports * CFG.num_classes,
    localparam int unsigned PORT_W = mzp_pkg::PORT_W,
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

    // Read data in request order
    input  logic     rd_data_valid,
    output logic     rd_data_ready,
    input  RD_DATA_T rd_data,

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
    output logic evt_cell,
    output logic evt_ctrl,
    output logic evt_pkt,
    output logic evt_err
);

  import mzp_pkg::*;
  import mzp_oseg_pkg::*;

  localparam int unsigned BUF_QUADS = 8;
  localparam int unsigned COUNT_W = 4;
  localparam int unsigned BEAT_W = 8;
  localparam int unsigned CELL_ID_W = 8;
  localparam int unsigned REL_DEPTH = 8;
  localparam int unsigned VOQ_AW = (NUM_VOQ > 1) ? $clog2(NUM_VOQ) : 1;

  typedef struct packed {
    logic bad;
    logic [CELL_ID_W-1:0] cell_id;
    RELEASE_T rel;
  } rel_wait_t;

  logic [BUF_QUADS-1:0][QUAD_BITS-1:0] buf_q;
  logic [BUF_QUADS-1:0] sop_q;
  logic [BUF_QUADS-1:0] bad_q;
  logic [COUNT_W-1:0] count_q;
  logic [BEAT_W-1:0] beat_q;
  logic sticky_q;
  logic [SEQ_W-1:0] cell_seq_q;
  logic [PORT_W-1:0] cell_dst_q;
  logic [CLASS_W-1:0] cell_cls_q;
  logic [CELL_ID_W-1:0] cell_count_q;
  logic [NUM_VOQ-1:0] park_err_q;

  logic emit_full;
  logic emit_pad;
  logic close_pop;
  logic [COUNT_W-1:0] emit_n;
  logic [COUNT_W-1:0] remain;
  logic [CELL_ID_W-1:0] cell_count_next;

  logic [BEAT_W-1:0] first_beat;
  logic [BEAT_W-1:0] last_beat;
  logic [BEAT_W-1:0] this_beat;
  logic job_first;
  logic job_last;
  logic [2:0] quad_lo;
  logic [2:0] quad_hi;
  logic [2:0] quad_in;
  logic sticky_in;
  logic sticky_now;
  logic rel_push;
  logic rel_push_ready;
  logic take;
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

  // Locate the next beat inside the job
  assign first_beat = BEAT_W'(job.start_quad >> 2);
  assign last_beat = BEAT_W'((job.stop_quad - 1'b1) >> 2);
  assign this_beat = first_beat + beat_q;
  assign job_first = (beat_q == '0);
  assign job_last = (this_beat == last_beat);
  assign quad_lo = job_first ? {1'b0, job.start_quad[1:0]} : 3'd0;
  assign quad_hi = job_last ? {1'b0, 2'(job.stop_quad - 1'b1)} + 3'd1 : 3'd4;
  assign quad_in = quad_hi - quad_lo;

  // Find the packet's last quad and the bytes it holds
  assign pkt_bytes = stored_bytes(job.desc.len);
  assign final_quad = stored_quads(job.desc.len) - 1'b1;
  assign final_bytes = pkt_bytes[3:0];
  assign final_pos = remain + COUNT_W'(quad_in) - 1'b1;

  // Carry the packet's error from earlier beats and from before a park
  assign sticky_in = job_first ? (!job.pkt_start && park_err_q[VOQ_AW'(job.voq)]) : sticky_q;
  assign sticky_now = sticky_in || rd_data.err || job_err;

  // Rebuild the IH and clear the bytes past the packet's end
  always_comb begin
    beat_quads = rd_data.data;
    if (job.pkt_start && (this_beat == '0)) begin
      beat_quads[0] = rebuild_ih(rd_data.data[QUAD_BITS-1:0], job.desc, job.qid, 1'b1);
    end
    if (job.pkt_end && job_last && (final_bytes != '0)) begin
      for (int unsigned byte_index = 0; byte_index < SLOT_BYTES; byte_index++) begin
        if (byte_index >= 32'(final_bytes)) begin
          beat_quads[final_quad[1:0]][8*byte_index+:8] = 8'h00;
        end
      end
    end
  end

  // Take a beat when it fits, starting another stream only on an empty buffer
  assign same_stream = (job.voq == VOQ_W'({cell_dst_q, cell_cls_q}));
  assign rel_push = take && job_last && job.pkt_end;
  always_comb begin
    take = 1'b0;
    if (run && rd_data_valid && job_valid && !job.close) begin
      take = ((32'(remain) + 32'(quad_in)) <= BUF_QUADS) &&
          (!job_last || !job.pkt_end || rel_push_ready) &&
          (!job_first || (remain == '0) || same_stream);
    end
  end
  assign rd_data_ready = take;
  assign job_ready = (take && job_last) || close_pop;

  // Shift out the sent cell and append the new quads
  always_comb begin
    for (int unsigned i = 0; i < BUF_QUADS; i++) begin
      int unsigned from;
      from = i + 32'(emit_n);
      buf_next[i] = (from < BUF_QUADS) ? buf_q[from] : '0;
      sop_next[i] = (from < BUF_QUADS) ? sop_q[from] : 1'b0;
      bad_next[i] = (from < BUF_QUADS) ? bad_q[from] : 1'b0;
      if (take && (i >= 32'(remain)) && (i < 32'(remain) + 32'(quad_in))) begin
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
      cell_seq_q <= '0;
      cell_dst_q <= '0;
      cell_cls_q <= '0;
      cell_count_q <= '0;
      park_err_q <= '0;
    end else if (!run) begin
      sop_q <= '0;
      bad_q <= '0;
      count_q <= '0;
      beat_q <= '0;
      sticky_q <= 1'b0;
      park_err_q <= '0;
    end else begin
      sop_q <= sop_next;
      bad_q <= bad_next;
      count_q <= remain + (take ? COUNT_W'(quad_in) : '0);
      cell_count_q <= cell_count_next;
      if (emit_full || emit_pad) cell_seq_q <= cell_seq_q + 1'b1;
      if (take) begin
        beat_q   <= job_last ? '0 : beat_q + 1'b1;
        sticky_q <= sticky_now;
        if (job_first && (remain == '0)) begin
          cell_seq_q <= job.seq;
          cell_dst_q <= PORT_W'(job.voq >> CLASS_W);
          cell_cls_q <= CLASS_W'(job.voq);
        end
        if (job_last && job.park) park_err_q[VOQ_AW'(job.voq)] <= sticky_now;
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

  // Beat boundaries come from the job, not from the last flag
  assign unused_ok = ^{rd_data.last, pkt_bytes, final_quad};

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
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {job_valid, rd_data_valid, ctrl_take, rel_ready}
  ));

endmodule
