// Queue manager order check

module mzp_qm_order_check #(
    parameter int unsigned NUM_PORTS = 1,
    parameter int unsigned NUM_FLOWS = 2,
    parameter int unsigned NUM_IF = 2,
    parameter int unsigned NUM_PROC = 1,
    parameter int unsigned NUM_DESC = 8,
    parameter int unsigned COUNT_W = 10,
    localparam mzp_pkg::mzp_cfg_t CFG = qm_cfg(NUM_PORTS, NUM_FLOWS, NUM_IF, NUM_PROC, NUM_DESC),
    localparam int unsigned VOQ_W = $clog2(NUM_PORTS * 8),
    localparam int unsigned LATENCY = 6
) (
    input logic clk,
    input logic rst_n,
    input logic enq_valid,
    input mzp_pkg::mzp_enq_t enq,
    input logic line_deq_valid,
    input mzp_pkg::mzp_qid_t line_deq,
    input logic fab_deq_valid,
    input mzp_pkg::mzp_qid_t fab_deq,
    input logic line_evt_ready,
    input logic fab_evt_ready,
    input mzp_pkg::mzp_chunk_t track,
    input mzp_pkg::mzp_qid_t track_qid
);

  import mzp_pkg::*;

  function automatic mzp_cfg_t qm_cfg(int unsigned ports, int unsigned flows, int unsigned ifs,
                                      int unsigned procs, int unsigned descs);
    mzp_cfg_t cfg;
    cfg = MZP_CFG_DEFAULT;
    cfg.num_fab_ports = ports;
    cfg.num_flows = flows;
    cfg.num_if = ifs;
    cfg.num_proc_queues = procs;
    cfg.num_desc = descs;
    return cfg;
  endfunction

  mzp_ram_ctl_t ram_ctl;
  mzp_ram_err_t [5:0] ram_err;
  logic init_done;
  mzp_csr_rsp_t csr_rsp;
  logic [NUM_IRQ-1:0] irq_evt;
  logic tbl_req_ready;
  logic tbl_rsp_valid;
  mzp_tbl_rsp_t tbl_rsp;
  logic tbl_barrier_done;
  logic enq_ready;
  logic line_deq_ready;
  logic line_rsp_valid;
  mzp_deq_rsp_t line_rsp;
  logic line_evt_valid;
  mzp_qevent_t line_evt;
  logic fab_deq_ready;
  logic fab_rsp_valid;
  mzp_deq_rsp_t fab_rsp;
  logic fab_evt_valid;
  mzp_qevent_t fab_evt;
  logic [1:0] backlog_valid;
  logic [1:0][VOQ_W-1:0] backlog_voq;
  logic [1:0][mzp_qm_pkg::QM_BACKLOG_W-1:0] backlog_bytes;
  logic rel_valid;
  mzp_release_t rel;
  mzp_stat_evt_t [3:0] stat_discard;
  mzp_stat_evt_t [7:0] stat_admit;
  mzp_stat_evt_t stat_pushout;
  mzp_stat_evt_t stat_desc_err;
  mzp_stat_evt_t stat_link_err;
  mzp_stat_evt_t stat_leak_desc;
  mzp_stat_evt_t stat_leak_chunk;

  logic started = 1'b0;
  logic in_reset_q;
  logic enq_held;
  mzp_enq_t enq_q;
  logic line_held;
  mzp_qid_t line_deq_q;
  logic fab_held;
  mzp_qid_t fab_deq_q;
  mzp_chunk_t track_q;
  mzp_qid_t track_qid_q;

  // Arrivals to the tracked queue, packets out of it, and the tracked packet's place
  logic [COUNT_W-1:0] arrivals;
  logic [COUNT_W-1:0] departures;
  logic [COUNT_W-1:0] held;
  logic [COUNT_W-1:0] arrivals_at_slot[LATENCY];
  logic track_in;
  logic track_out;
  logic [COUNT_W-1:0] track_place;

  logic enq_fire;
  logic track_arrives;
  logic rsp_valid;
  mzp_deq_rsp_t rsp;
  logic rsp_packet;
  logic rsp_empty;
  logic rsp_tracked;

  always_comb begin
    ram_ctl = '0;
    ram_ctl.init_start = rst_n && in_reset_q;
  end

  mzp_qm #(
      .CFG(CFG)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .run             (1'b1),
      .ram_ctl         (ram_ctl),
      .ram_err         (ram_err),
      .init_done       (init_done),
      .csr_req         ('0),
      .csr_rsp         (csr_rsp),
      .irq_evt         (irq_evt),
      .tbl_req_valid   (1'b0),
      .tbl_req_ready   (tbl_req_ready),
      .tbl_req         ('0),
      .tbl_rsp_valid   (tbl_rsp_valid),
      .tbl_rsp         (tbl_rsp),
      .tbl_barrier_req (1'b0),
      .tbl_barrier_done(tbl_barrier_done),
      .buf_status      ('1),
      .enq_valid       (enq_valid),
      .enq_ready       (enq_ready),
      .enq             (enq),
      .line_deq_valid  (line_deq_valid),
      .line_deq_ready  (line_deq_ready),
      .line_deq        (line_deq),
      .line_rsp_valid  (line_rsp_valid),
      .line_rsp        (line_rsp),
      .line_evt_valid  (line_evt_valid),
      .line_evt_ready  (line_evt_ready),
      .line_evt        (line_evt),
      .fab_deq_valid   (fab_deq_valid),
      .fab_deq_ready   (fab_deq_ready),
      .fab_deq         (fab_deq),
      .fab_rsp_valid   (fab_rsp_valid),
      .fab_rsp         (fab_rsp),
      .fab_evt_valid   (fab_evt_valid),
      .fab_evt_ready   (fab_evt_ready),
      .fab_evt         (fab_evt),
      .backlog_valid   (backlog_valid),
      .backlog_voq     (backlog_voq),
      .backlog_bytes   (backlog_bytes),
      .rel_valid       (rel_valid),
      .rel_ready       (1'b1),
      .rel             (rel),
      .stat_discard    (stat_discard),
      .stat_admit      (stat_admit),
      .stat_pushout    (stat_pushout),
      .stat_desc_err   (stat_desc_err),
      .stat_link_err   (stat_link_err),
      .stat_leak_desc  (stat_leak_desc),
      .stat_leak_chunk (stat_leak_chunk)
  );

  // Pick the response of the tracked queue's port
  assign enq_fire = enq_valid && enq_ready;
  assign track_arrives = enq_fire && (enq.desc.head == track);
  assign rsp_valid = (track_qid.kind == QK_VOQ) ? fab_rsp_valid : line_rsp_valid;
  assign rsp = (track_qid.kind == QK_VOQ) ? fab_rsp : line_rsp;
  assign rsp_tracked = rsp_valid && (rsp.qid == track_qid);
  assign rsp_packet = rsp_tracked && !rsp.err;
  assign rsp_empty = rsp_tracked && rsp.err;

  // Count arrivals and departures of the tracked queue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_reset_q <= 1'b1;
      arrivals <= '0;
      departures <= '0;
      held <= '0;
      track_in <= 1'b0;
      track_out <= 1'b0;
      track_place <= '0;
      for (int i = 0; i < LATENCY; i++) arrivals_at_slot[i] <= '0;
    end else begin
      in_reset_q <= 1'b0;
      if (enq_fire && (enq.qid == track_qid)) arrivals <= arrivals + 1'b1;
      if (rsp_packet) departures <= departures + 1'b1;
      if (track_arrives) begin
        track_in <= 1'b1;
        track_place <= arrivals;
      end
      if (rsp_packet && (rsp.desc.head == track)) track_out <= 1'b1;
      held <= held + COUNT_W'(enq_fire) - COUNT_W'(line_rsp_valid && !line_rsp.err) -
          COUNT_W'(fab_rsp_valid && !fab_rsp.err);
      arrivals_at_slot[0] <= arrivals;
      for (int i = 1; i < LATENCY; i++) arrivals_at_slot[i] <= arrivals_at_slot[i-1];
    end
  end

  always_ff @(posedge clk) begin
    started <= 1'b1;
    track_q <= track;
    track_qid_q <= track_qid;
    enq_held <= rst_n && enq_valid && !enq_ready;
    enq_q <= enq;
    line_held <= rst_n && line_deq_valid && !line_deq_ready;
    line_deq_q <= line_deq;
    fab_held <= rst_n && fab_deq_valid && !fab_deq_ready;
    fab_deq_q <= fab_deq;
  end

  // Environment: legal queues, requests held until taken, the tracked packet once and on its
  // queue, and fewer packets held than descriptors, so that no arrival is discarded
`ifdef FORMAL
  always_comb begin
    if (!started) assume (!rst_n);
    if (started) assume (track == track_q);
    if (started) assume (track_qid == track_qid_q);
    assume (qid_legal(track_qid));
    assume (!enq_valid || qid_legal(enq.qid));
    assume (!line_deq_valid || (qid_legal(line_deq) && (line_deq.kind != QK_VOQ)));
    assume (!fab_deq_valid || (qid_legal(fab_deq) && (fab_deq.kind == QK_VOQ)));
    if (started && enq_held) assume (enq_valid && (enq == enq_q));
    if (started && line_held) assume (line_deq_valid && (line_deq == line_deq_q));
    if (started && fab_held) assume (fab_deq_valid && (fab_deq == fab_deq_q));
    assume (!enq_valid || (enq.desc.head != track) || (!track_in && (enq.qid == track_qid)));
    assume (!enq_valid || (32'(held) < NUM_DESC - 1));
  end
`endif

  function automatic logic qid_legal(mzp_qid_t qid);
    case (qid.kind)
      QK_VOQ:  return 32'(qid.index) < NUM_PORTS * 8;
      QK_FLOW: return 32'(qid.index) < NUM_FLOWS;
      QK_BE:   return 32'(qid.index) < NUM_IF * 4;
      default: return 32'(qid.index) < NUM_PROC;
    endcase
  endfunction

  // Properties, in the one-expression form the proof tools take
  p_next_in_order :
  assert property (@(posedge clk) !(started && rst_n && rsp_packet && track_in && !track_out &&
      (departures == track_place)) || (rsp.desc.head == track));
  p_once_in_place :
  assert property (@(posedge clk) !(started && rst_n && rsp_packet && (rsp.desc.head == track)) ||
      (track_in && !track_out && (departures == track_place)));
  p_empty_only_when_empty :
  assert property (@(posedge clk) !(started && rst_n && rsp_empty) ||
      (departures == arrivals_at_slot[LATENCY-1]));
  p_packet_only_when_held :
  assert property (@(posedge clk) !(started && rst_n && rsp_packet) ||
      (departures < arrivals_at_slot[LATENCY-1]));
  p_no_release :
  assert property (@(posedge clk) !(started && rst_n) || !rel_valid);

  // The same properties as implications, for the simulator
`ifndef FORMAL
  a_next_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_packet && track_in && !track_out && (departures == track_place) |->
      rsp.desc.head == track);
  a_once_in_place :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_packet && (rsp.desc.head == track) |->
      track_in && !track_out && (departures == track_place));
  a_empty_only_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_empty |->
      departures == arrivals_at_slot[LATENCY-1]);
  a_packet_only_when_held :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_packet |->
      departures < arrivals_at_slot[LATENCY-1]);
  a_no_release :
  assert property (@(posedge clk) disable iff (!rst_n) !rel_valid);
`endif

endmodule
