// Queue manager

module mzp_qm #(
    parameter mzp_pkg::mzp_cfg_t CFG = mzp_pkg::MZP_CFG_DEFAULT,
    parameter type enq_t = mzp_pkg::mzp_enq_t,
    parameter type deq_req_t = mzp_pkg::mzp_deq_req_t,
    parameter type deq_rsp_t = mzp_pkg::mzp_deq_rsp_t,
    parameter type qevent_t = mzp_pkg::mzp_qevent_t,
    parameter type release_t = mzp_pkg::mzp_release_t,
    parameter int unsigned RAM_ID_BASE = mzp_pkg::RAMID_QM_BASE,
    localparam int unsigned NUM_RAMS = 6,
    localparam int unsigned VOQ_W = $clog2(CFG.num_fab_ports * 8)
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         run,
    input  mzp_pkg::mzp_ram_ctl_t                        ram_ctl,
    output mzp_pkg::mzp_ram_err_t [        NUM_RAMS-1:0] ram_err,
    output logic                                         init_done,
    input  mzp_pkg::mzp_csr_req_t                        csr_req,
    output mzp_pkg::mzp_csr_rsp_t                        csr_rsp,
    output logic                  [mzp_pkg::NUM_IRQ-1:0] irq_evt,

    // Table window
    input  logic                  tbl_req_valid,
    output logic                  tbl_req_ready,
    input  mzp_pkg::mzp_tbl_req_t tbl_req,
    output logic                  tbl_rsp_valid,
    output mzp_pkg::mzp_tbl_rsp_t tbl_rsp,
    input  logic                  tbl_barrier_req,
    output logic                  tbl_barrier_done,

    // Buffer status for admission
    input mzp_pkg::mzp_buf_status_t buf_status,

    // Enqueue from resolution
    input  logic enq_valid,
    output logic enq_ready,
    input  enq_t enq,

    // Line scheduler
    input  logic     line_deq_valid,
    output logic     line_deq_ready,
    input  deq_req_t line_deq,
    output logic     line_rsp_valid,
    output deq_rsp_t line_rsp,
    output logic     line_evt_valid,
    input  logic     line_evt_ready,
    output qevent_t  line_evt,

    // Fabric scheduler
    input  logic     fab_deq_valid,
    output logic     fab_deq_ready,
    input  deq_req_t fab_deq,
    output logic     fab_rsp_valid,
    output deq_rsp_t fab_rsp,
    output logic     fab_evt_valid,
    input  logic     fab_evt_ready,
    output qevent_t  fab_evt,

    // Byte backlog of a VOQ after a change, lane 1 newer than lane 0
    output logic [mzp_qm_pkg::QM_BACKLOG_LANES-1:0]                               backlog_valid,
    output logic [mzp_qm_pkg::QM_BACKLOG_LANES-1:0][                   VOQ_W-1:0] backlog_voq,
    output logic [mzp_qm_pkg::QM_BACKLOG_LANES-1:0][mzp_qm_pkg::QM_BACKLOG_W-1:0] backlog_bytes,

    // Releases of discarded and dropped packets
    output logic     rel_valid,
    input  logic     rel_ready,
    output release_t rel,

    // Statistics events: discards at the queue limit, class limit, descriptor and chunk
    // reserves, push-outs, descriptor and link errors, leaked descriptors and chunks, and
    // discards at broken queues
    output mzp_pkg::mzp_stat_evt_t [3:0] stat_discard,
    output mzp_pkg::mzp_stat_evt_t [7:0] stat_admit,
    output mzp_pkg::mzp_stat_evt_t       stat_pushout,
    output mzp_pkg::mzp_stat_evt_t       stat_desc_err,
    output mzp_pkg::mzp_stat_evt_t       stat_link_err,
    output mzp_pkg::mzp_stat_evt_t       stat_leak_desc,
    output mzp_pkg::mzp_stat_evt_t       stat_leak_chunk,
    output mzp_pkg::mzp_stat_evt_t       stat_drop_broken
);

  import mzp_pkg::*;
  import mzp_qm_pkg::*;

  localparam int unsigned NUM_Q = CFG.num_fab_ports * 8 + CFG.num_flows + CFG.num_if * 4 +
      CFG.num_proc_queues;
  localparam int unsigned QAW = $clog2(NUM_Q);
  localparam int unsigned CNT_W = QM_CNT_W;
  localparam int unsigned FLOW_BASE = CFG.num_fab_ports * 8;
  localparam int unsigned BE_BASE = FLOW_BASE + CFG.num_flows;
  localparam int unsigned PROC_BASE = BE_BASE + CFG.num_if * 4;

  // An enqueue slot, arrival or table access, has finished six cycles after it was accepted
  localparam int unsigned SLOT_STAGES = 6;

  // Output FIFOs
  localparam int unsigned LINE_EVT_DEPTH = 32;
  localparam int unsigned FAB_EVT_DEPTH = 16;
  localparam int unsigned REL_DEPTH = 16;

  // A slot pushes its entries six cycles after it is accepted, and a push-out drop takes the
  // dequeue slot five cycles after its arrival even while no slot is accepted. Once acceptance
  // stops, the seven slots in flight can still push two events each, and the drops of the last five
  // of them one more line event each. A slot is accepted only while every FIFO has that much room
  // left. An arrival is either discarded or starts a drop, so releases need less.
  localparam int unsigned LINE_EVT_IN_FLIGHT = 19;
  localparam int unsigned FAB_EVT_IN_FLIGHT = 14;
  localparam int unsigned REL_IN_FLIGHT = 12;
  localparam int unsigned LINE_EVT_CW = $clog2(LINE_EVT_DEPTH + 1);
  localparam int unsigned FAB_EVT_CW = $clog2(FAB_EVT_DEPTH + 1);
  localparam int unsigned REL_CW = $clog2(REL_DEPTH + 1);

  // Register offsets
  localparam logic [11:0] REG_STATUS = 12'h000;
  localparam logic [11:0] REG_BE_LIMIT = 12'h004;
  localparam logic [11:0] REG_DESC_RESERVE = 12'h008;
  localparam logic [11:0] REG_CHUNK_RESERVE0 = 12'h00C;
  localparam logic [11:0] REG_CHUNK_RESERVE1 = 12'h010;
  localparam logic [11:0] REG_CLASS_LIMIT = 12'h020;
  localparam logic [11:0] REG_CLASS_OCC = 12'h040;
  localparam logic [11:0] REG_FREE_DESC = 12'h060;
  localparam logic [11:0] REG_QUEUED_DESC = 12'h064;
  localparam logic [11:0] REG_LEAKED_DESC = 12'h068;
  localparam logic [11:0] REG_COUNTERS = 12'h080;
  localparam int unsigned NUM_COUNTERS = 13;

  localparam int unsigned CNT_ENQ = 0;
  localparam int unsigned CNT_DEQ = 1;
  localparam int unsigned CNT_DEQ_EMPTY = 2;
  localparam int unsigned CNT_DROP_QLIMIT = 3;
  localparam int unsigned CNT_DROP_CLASS = 4;
  localparam int unsigned CNT_DROP_DESC = 5;
  localparam int unsigned CNT_DROP_CHUNK = 6;
  localparam int unsigned CNT_PUSHOUT = 7;
  localparam int unsigned CNT_DESC_ERR = 8;
  localparam int unsigned CNT_LINK_ERR = 9;
  localparam int unsigned CNT_LEAK_DESC = 10;
  localparam int unsigned CNT_LEAK_CHUNK = 11;
  localparam int unsigned CNT_DROP_BROKEN = 12;

  // Drops, errors and leaks are counted by the statistics engine alone
  localparam logic [NUM_COUNTERS-1:0] COUNTED = 13'b0_0000_0000_0111;
  localparam logic [15:0] COUNTED_VIEW = 16'(COUNTED);

  // Registers
  logic [CNT_W-1:0] be_limit;
  logic [CNT_W-1:0] desc_reserve;
  logic [CNT_W-1:0] chunk_reserve0;
  logic [CNT_W-1:0] chunk_reserve1;
  logic [7:0][CNT_W-1:0] class_limit;
  logic [NUM_COUNTERS-1:0][31:0] counters;

  // Pipeline connections
  logic slot_ok;
  logic slot_d_valid;
  logic [1:0] slot_d_src;
  mzp_qid_t slot_d_qid;
  logic [QAW-1:0] slot_d_q;
  logic slot_e_valid;
  logic [1:0] slot_e_op;
  mzp_qid_t slot_e_qid;
  logic [QAW-1:0] slot_e_q;
  logic slot_e_chunk_ok;
  logic slot_e_tbl_bad;
  logic drop_valid;
  mzp_qid_t drop_qid;
  logic [QAW-1:0] drop_q;
  logic rsp_valid;
  logic rsp_line;
  mzp_deq_rsp_t rsp;
  logic evt0_push, evt0_fab, evt1_push, evt1_fab;
  mzp_qevent_t evt0, evt1;
  logic rel0_push, rel1_push;
  mzp_release_t rel0, rel1;
  logic st_enq, st_deq, st_deq_empty, st_drop_qlimit, st_drop_class, st_drop_desc;
  logic st_drop_chunk, st_drop_broken, st_pushout, st_desc_err, st_link_err;
  logic [CNT_W-1:0] st_leak_desc, st_leak_chunk;
  logic [CLASS_W-1:0] st_drop_aclass;
  logic [LEN_W-1:0] st_drop_len;
  logic [LEN_W-1:0] st_pushout_len;
  logic [LEN_W-1:0] pushout_len;
  logic admit_drop;
  logic [CLASS_W-1:0] admit_aclass;
  logic [LEN_W-1:0] admit_len;
  logic [7:0][CNT_W-1:0] class_occ;
  logic [CNT_W-1:0] free_count;
  logic [CNT_W-1:0] queued_count;
  logic [CNT_W-1:0] leaked_count;
  logic [LINE_EVT_CW-1:0] line_evt_count;
  logic [FAB_EVT_CW-1:0] fab_evt_count;
  logic [REL_CW-1:0] rel_count;
  logic line_first;
  logic [2:0] tbl_wait;
  logic tbl_turn;
  logic tbl_go;
  logic [SLOT_STAGES-2:0] slot_stage;
  logic [SLOT_STAGES-1:0] barrier_wait;
  logic [SLOT_STAGES-1:0] barrier_left;
  logic line_go;
  logic fab_go;
  logic [5:0] join_pend;
  mzp_qid_t [5:0] join_pend_qid;
  logic join_queued;
  logic line_hold;
  mzp_qevent_t join_mask;
  mzp_qevent_t join_key;
  logic fab_match;
  logic rel_match;
  logic unused_match;

  // Map a queue identifier to its flat number
  function automatic logic [QAW-1:0] flat_queue(mzp_qid_t qid);
    case (qid.kind)
      QK_VOQ:  return QAW'(qid.index);
      QK_FLOW: return QAW'(FLOW_BASE) + QAW'(qid.index);
      QK_BE:   return QAW'(BE_BASE) + QAW'(qid.index);
      default: return QAW'(PROC_BASE) + QAW'(qid.index);
    endcase
  endfunction

  // Accept a slot only with room for everything in flight
  assign slot_ok = run && init_done &&
      (line_evt_count <= LINE_EVT_CW'(LINE_EVT_DEPTH - LINE_EVT_IN_FLIGHT)) &&
      (fab_evt_count <= FAB_EVT_CW'(FAB_EVT_DEPTH - FAB_EVT_IN_FLIGHT)) &&
      (rel_count <= REL_CW'(REL_DEPTH - REL_IN_FLIGHT));

  // Hold a reserved flow's dequeue while a join of that flow has not left the event FIFO, so
  // that the join reaches the line scheduler ahead of the response. Any arrival to the flow at
  // A, R or B counts, because whether it joins is decided at B.
  always_comb begin
    join_mask = '0;
    join_mask.join_valid = 1'b1;
    join_mask.qid = '1;
    join_key = '0;
    join_key.join_valid = 1'b1;
    join_key.qid = line_deq.qid;
  end

  always_comb begin
    line_hold = 1'b0;
    for (int i = 0; i < 6; i++) begin
      if (join_pend[i] && (join_pend_qid[i] == line_deq.qid)) line_hold = 1'b1;
    end
    if (join_queued) line_hold = 1'b1;
    if (line_deq.qid.kind != QK_FLOW) line_hold = 1'b0;
  end

  // Dequeue slot: a push-out drop first, then the schedulers in turn
  assign line_deq_ready = slot_ok && !drop_valid && !line_hold && (line_first || !fab_deq_valid);
  assign fab_deq_ready = slot_ok && !drop_valid && (!line_first || !line_deq_valid || line_hold);
  assign line_go = line_deq_valid && line_deq_ready;
  assign fab_go = fab_deq_valid && fab_deq_ready;

  always_comb begin
    slot_d_valid = drop_valid || line_go || fab_go;
    slot_d_src = SRC_DROP;
    slot_d_qid = drop_qid;
    slot_d_q = drop_q;
    if (!drop_valid && line_go) begin
      slot_d_src = SRC_LINE_DEQ;
      slot_d_qid = line_deq.qid;
      slot_d_q   = flat_queue(line_deq.qid);
    end else if (!drop_valid && fab_go) begin
      slot_d_src = SRC_FAB_DEQ;
      slot_d_qid = fab_deq.qid;
      slot_d_q   = flat_queue(fab_deq.qid);
    end
  end

  // Enqueue slot: the table window gets one slot in eight under traffic
  assign tbl_turn = tbl_req_valid && (tbl_wait == 3'd7);
  assign enq_ready = slot_ok && !tbl_turn;
  assign tbl_go = slot_ok && tbl_req_valid && (tbl_turn || !enq_valid);
  assign tbl_req_ready = tbl_go;

  always_comb begin
    slot_e_valid = (enq_valid && enq_ready) || tbl_go;
    slot_e_op = OP_ENQ;
    slot_e_qid = enq.qid;
    slot_e_q = flat_queue(enq.qid);
    slot_e_tbl_bad = 1'b0;
    if (tbl_go) begin
      slot_e_op = tbl_req.we ? OP_TBL_WR : OP_TBL_RD;
      slot_e_qid = '0;
      slot_e_tbl_bad = (tbl_req.table_id != TBL_QM_QCFG) || (32'(tbl_req.addr) >= NUM_Q);
      slot_e_q = slot_e_tbl_bad ? '0 : QAW'(tbl_req.addr);
    end
  end

  // Check the chunk reserves as the arrival is accepted
  assign slot_e_chunk_ok = (CNT_W'(buf_status.free_chan0) >= chunk_reserve0) &&
      (CNT_W'(buf_status.free_chan1) >= chunk_reserve1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_first <= 1'b1;
      tbl_wait   <= '0;
    end else begin
      if (line_go) line_first <= 1'b0;
      if (fab_go) line_first <= 1'b1;
      if (tbl_go || !tbl_req_valid) tbl_wait <= '0;
      else if (enq_valid && enq_ready && (tbl_wait != 3'd7)) tbl_wait <= tbl_wait + 1'b1;
    end
  end

  // Answer a barrier once every enqueue slot accepted up to its request has finished
  assign barrier_left = tbl_barrier_req ? {slot_stage, slot_e_valid} :
      {barrier_wait[SLOT_STAGES-2:0], 1'b0};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_stage       <= '0;
      barrier_wait     <= '0;
      tbl_barrier_done <= 1'b0;
    end else begin
      slot_stage       <= {slot_stage[SLOT_STAGES-3:0], slot_e_valid};
      barrier_wait     <= barrier_left;
      tbl_barrier_done <= (tbl_barrier_req || barrier_wait != '0) && barrier_left == '0;
    end
  end

  mzp_qm_pipe #(
      .CFG        (CFG),
      .RAM_ID_BASE(RAM_ID_BASE)
  ) u_pipe (
      .clk             (clk),
      .rst_n           (rst_n),
      .ram_ctl         (ram_ctl),
      .ram_err         (ram_err),
      .init_done       (init_done),
      .slot_d_valid    (slot_d_valid),
      .slot_d_src      (slot_d_src),
      .slot_d_qid      (slot_d_qid),
      .slot_d_q        (slot_d_q),
      .slot_e_valid    (slot_e_valid),
      .slot_e_op       (slot_e_op),
      .slot_e_qid      (slot_e_qid),
      .slot_e_q        (slot_e_q),
      .slot_e_desc     (enq.desc),
      .slot_e_chunk_ok (slot_e_chunk_ok),
      .slot_e_tbl_bad  (slot_e_tbl_bad),
      .slot_e_cfg_class(tbl_req.wdata[26:24]),
      .slot_e_cfg_limit(tbl_req.wdata[16:0]),
      .class_limit     (class_limit),
      .be_limit        (be_limit),
      .desc_reserve    (desc_reserve),
      .drop_valid      (drop_valid),
      .drop_qid        (drop_qid),
      .drop_q          (drop_q),
      .join_pend       (join_pend),
      .join_pend_qid   (join_pend_qid),
      .rsp_valid       (rsp_valid),
      .rsp_line        (rsp_line),
      .rsp             (rsp),
      .evt0_push       (evt0_push),
      .evt0_fab        (evt0_fab),
      .evt0            (evt0),
      .evt1_push       (evt1_push),
      .evt1_fab        (evt1_fab),
      .evt1            (evt1),
      .rel0_push       (rel0_push),
      .rel0            (rel0),
      .rel1_push       (rel1_push),
      .rel1            (rel1),
      .tbl_rsp_valid   (tbl_rsp_valid),
      .tbl_rsp         (tbl_rsp),
      .st_enq          (st_enq),
      .st_deq          (st_deq),
      .st_deq_empty    (st_deq_empty),
      .st_drop_qlimit  (st_drop_qlimit),
      .st_drop_class   (st_drop_class),
      .st_drop_desc    (st_drop_desc),
      .st_drop_chunk   (st_drop_chunk),
      .st_drop_broken  (st_drop_broken),
      .st_drop_aclass  (st_drop_aclass),
      .st_drop_len     (st_drop_len),
      .st_pushout      (st_pushout),
      .st_pushout_len  (st_pushout_len),
      .st_desc_err     (st_desc_err),
      .st_link_err     (st_link_err),
      .st_leak_desc    (st_leak_desc),
      .st_leak_chunk   (st_leak_chunk),
      .class_occ       (class_occ),
      .free_count      (free_count),
      .queued_count    (queued_count),
      .leaked_count    (leaked_count),
      .backlog_valid   (backlog_valid),
      .backlog_voq     (backlog_voq),
      .backlog_bytes   (backlog_bytes)
  );

  // Responses go straight to their scheduler
  assign line_rsp_valid = rsp_valid && rsp_line;
  assign fab_rsp_valid = rsp_valid && !rsp_line;
  assign line_rsp = rsp;
  assign fab_rsp = rsp;

  // Event FIFOs, one per scheduler
  mzp_qm_fifo2 #(
      .WIDTH($bits(mzp_qevent_t)),
      .DEPTH(LINE_EVT_DEPTH)
  ) u_line_evt (
      .clk       (clk),
      .rst_n     (rst_n),
      .push0     (evt0_push && !evt0_fab),
      .data0     (evt0),
      .push1     (evt1_push && !evt1_fab),
      .data1     (evt1),
      .out_valid (line_evt_valid),
      .out_ready (line_evt_ready),
      .out_data  (line_evt),
      .count     (line_evt_count),
      .match_mask(join_mask),
      .match_data(join_key),
      .match_hit (join_queued)
  );

  mzp_qm_fifo2 #(
      .WIDTH($bits(mzp_qevent_t)),
      .DEPTH(FAB_EVT_DEPTH)
  ) u_fab_evt (
      .clk       (clk),
      .rst_n     (rst_n),
      .push0     (evt0_push && evt0_fab),
      .data0     (evt0),
      .push1     (evt1_push && evt1_fab),
      .data1     (evt1),
      .out_valid (fab_evt_valid),
      .out_ready (fab_evt_ready),
      .out_data  (fab_evt),
      .count     (fab_evt_count),
      .match_mask('0),
      .match_data('0),
      .match_hit (fab_match)
  );

  mzp_qm_fifo2 #(
      .WIDTH($bits(mzp_release_t)),
      .DEPTH(REL_DEPTH)
  ) u_rel (
      .clk       (clk),
      .rst_n     (rst_n),
      .push0     (rel0_push),
      .data0     (rel0),
      .push1     (rel1_push),
      .data1     (rel1),
      .out_valid (rel_valid),
      .out_ready (rel_ready),
      .out_data  (rel),
      .count     (rel_count),
      .match_mask('0),
      .match_data('0),
      .match_hit (rel_match)
  );

  // Only the line events are searched
  assign unused_match = fab_match ^ rel_match;

  // Register the event strobes, then count them
  logic [NUM_COUNTERS-1:0][CNT_W-1:0] strobe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      strobe <= '0;
    end else begin
      strobe[CNT_ENQ] <= CNT_W'(st_enq);
      strobe[CNT_DEQ] <= CNT_W'(st_deq);
      strobe[CNT_DEQ_EMPTY] <= CNT_W'(st_deq_empty);
      strobe[CNT_DROP_QLIMIT] <= CNT_W'(st_drop_qlimit);
      strobe[CNT_DROP_CLASS] <= CNT_W'(st_drop_class);
      strobe[CNT_DROP_DESC] <= CNT_W'(st_drop_desc);
      strobe[CNT_DROP_CHUNK] <= CNT_W'(st_drop_chunk);
      strobe[CNT_PUSHOUT] <= CNT_W'(st_pushout);
      strobe[CNT_DESC_ERR] <= CNT_W'(st_desc_err);
      strobe[CNT_LINK_ERR] <= CNT_W'(st_link_err);
      strobe[CNT_LEAK_DESC] <= st_leak_desc;
      strobe[CNT_LEAK_CHUNK] <= st_leak_chunk;
      strobe[CNT_DROP_BROKEN] <= CNT_W'(st_drop_broken);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counters <= '0;
    end else begin
      for (int i = 0; i < NUM_COUNTERS; i++) begin
        if (COUNTED[i]) counters[i] <= counters[i] + 32'(strobe[i]);
      end
    end
  end

  // Register the admission class and length of a discard
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admit_drop <= 1'b0;
      admit_aclass <= '0;
      admit_len <= '0;
      pushout_len <= '0;
    end else begin
      admit_drop <= st_drop_qlimit || st_drop_class || st_drop_desc || st_drop_chunk;
      admit_aclass <= st_drop_aclass;
      admit_len <= st_drop_len;
      pushout_len <= st_pushout_len;
    end
  end

  // Report the registered strobes to the statistics
  always_comb begin
    stat_admit = '0;
    for (int c = 0; c < 8; c++) begin
      if (admit_drop && (admit_aclass == CLASS_W'(c))) begin
        stat_admit[c].packets = STAT_EVT_PKTS_W'(1);
        stat_admit[c].bytes   = STAT_EVT_BYTES_W'(admit_len);
      end
    end
    stat_discard = '0;
    stat_pushout = '0;
    stat_desc_err = '0;
    stat_link_err = '0;
    stat_leak_desc = '0;
    stat_leak_chunk = '0;
    stat_drop_broken = '0;
    for (int k = 0; k < 4; k++) begin
      stat_discard[k].packets = STAT_EVT_PKTS_W'(strobe[CNT_DROP_QLIMIT+k]);
      if (strobe[CNT_DROP_QLIMIT+k] != '0) stat_discard[k].bytes = STAT_EVT_BYTES_W'(admit_len);
    end
    stat_pushout.packets = STAT_EVT_PKTS_W'(strobe[CNT_PUSHOUT]);
    if (strobe[CNT_PUSHOUT] != '0) stat_pushout.bytes = STAT_EVT_BYTES_W'(pushout_len);
    stat_desc_err.packets = STAT_EVT_PKTS_W'(strobe[CNT_DESC_ERR]);
    stat_link_err.packets = STAT_EVT_PKTS_W'(strobe[CNT_LINK_ERR]);
    stat_leak_desc.packets = STAT_EVT_PKTS_W'(strobe[CNT_LEAK_DESC]);
    stat_leak_chunk.packets = STAT_EVT_PKTS_W'(strobe[CNT_LEAK_CHUNK]);
    stat_drop_broken.packets = STAT_EVT_PKTS_W'(strobe[CNT_DROP_BROKEN]);
    if (strobe[CNT_DROP_BROKEN] != '0) stat_drop_broken.bytes = STAT_EVT_BYTES_W'(admit_len);
  end

  // Raise interrupt events from the registered strobes
  always_comb begin
    irq_evt = '0;
    irq_evt[IRQ_QM_ERR] = (strobe[CNT_DESC_ERR] != '0) || (strobe[CNT_LINK_ERR] != '0);
    irq_evt[IRQ_QM_DROP] = (strobe[CNT_DROP_QLIMIT] != '0) || (strobe[CNT_DROP_CLASS] != '0) ||
        (strobe[CNT_DROP_DESC] != '0) || (strobe[CNT_DROP_CHUNK] != '0) ||
        (strobe[CNT_PUSHOUT] != '0) || (strobe[CNT_DROP_BROKEN] != '0);
  end

  // Register access
  logic csr_hit;
  logic [11:0] csr_offset;
  logic csr_known;
  logic [31:0] csr_rdata;
  logic [15:0][31:0] counter_view;

  // Pad the counters to the decoded range
  assign counter_view = 512'(counters);

  assign csr_hit = csr_req.valid && (csr_req.addr[15:12] == CSR_BLK_QM);
  assign csr_offset = {csr_req.addr[11:2], 2'b00};

  always_comb begin
    csr_known = 1'b1;
    csr_rdata = '0;
    if (csr_offset == REG_STATUS) begin
      csr_rdata[0] = init_done;
    end else if (csr_offset == REG_BE_LIMIT) begin
      csr_rdata = 32'(be_limit);
    end else if (csr_offset == REG_DESC_RESERVE) begin
      csr_rdata = 32'(desc_reserve);
    end else if (csr_offset == REG_CHUNK_RESERVE0) begin
      csr_rdata = 32'(chunk_reserve0);
    end else if (csr_offset == REG_CHUNK_RESERVE1) begin
      csr_rdata = 32'(chunk_reserve1);
    end else if ((csr_offset >= REG_CLASS_LIMIT) && (csr_offset < REG_CLASS_LIMIT + 12'h20)) begin
      csr_rdata = 32'(class_limit[csr_offset[4:2]]);
    end else if ((csr_offset >= REG_CLASS_OCC) && (csr_offset < REG_CLASS_OCC + 12'h20)) begin
      csr_rdata = 32'(class_occ[csr_offset[4:2]]);
    end else if (csr_offset == REG_FREE_DESC) begin
      csr_rdata = 32'(free_count);
    end else if (csr_offset == REG_QUEUED_DESC) begin
      csr_rdata = 32'(queued_count);
    end else if (csr_offset == REG_LEAKED_DESC) begin
      csr_rdata = 32'(leaked_count);
    end else if ((csr_offset >= REG_COUNTERS) &&
                 (csr_offset < REG_COUNTERS + 12'(NUM_COUNTERS * 4)) &&
                 COUNTED_VIEW[csr_offset[5:2]]) begin
      csr_rdata = counter_view[csr_offset[5:2]];
    end else begin
      csr_known = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_rsp <= '0;
      be_limit <= '1;
      desc_reserve <= '0;
      chunk_reserve0 <= '0;
      chunk_reserve1 <= '0;
      class_limit <= '1;
    end else begin
      csr_rsp.ack   <= csr_hit;
      csr_rsp.err   <= csr_hit && !csr_known;
      csr_rsp.rdata <= (csr_hit && !csr_req.we) ? csr_rdata : '0;
      if (csr_hit && csr_req.we) begin
        if (csr_offset == REG_BE_LIMIT) be_limit <= csr_req.wdata[CNT_W-1:0];
        if (csr_offset == REG_DESC_RESERVE) desc_reserve <= csr_req.wdata[CNT_W-1:0];
        if (csr_offset == REG_CHUNK_RESERVE0) chunk_reserve0 <= csr_req.wdata[CNT_W-1:0];
        if (csr_offset == REG_CHUNK_RESERVE1) chunk_reserve1 <= csr_req.wdata[CNT_W-1:0];
        if ((csr_offset >= REG_CLASS_LIMIT) && (csr_offset < REG_CLASS_LIMIT + 12'h20))
          class_limit[csr_offset[4:2]] <= csr_req.wdata[CNT_W-1:0];
      end
    end
  end

  // Assertions
  a_enq_stable :
  assert property (@(posedge clk) disable iff (!rst_n) enq_valid && !enq_ready |=> enq_valid)
  else $error("mzp_qm: enqueue valid dropped before ready");
  a_line_deq_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      line_deq_valid && !line_deq_ready |=> line_deq_valid && $stable(
      line_deq
  ));
  a_fab_deq_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      fab_deq_valid && !fab_deq_ready |=> fab_deq_valid && $stable(
      fab_deq
  ));
  a_enq_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n) enq_valid && !enq_ready |=> $stable(enq));
  a_rel_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rel_valid && !rel_ready |=> rel_valid && $stable(
      rel
  ));
  a_evt_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (line_evt_valid && !line_evt_ready |=> line_evt_valid && $stable(
      line_evt
  )) and(fab_evt_valid && !fab_evt_ready |=> fab_evt_valid && $stable(
      fab_evt
  )));
  a_ready_needs_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      !run |-> !enq_ready && !line_deq_ready && !fab_deq_ready && !tbl_req_ready);
  a_table_answered_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_go |-> ##[1:SLOT_STAGES] tbl_rsp_valid);
  a_one_dequeue :
  assert property (@(posedge clk) disable iff (!rst_n) !(line_go && fab_go));

  // Responses leave in request order, a fixed six cycles after the request
  a_line_rsp_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      line_go |-> ##6 line_rsp_valid && (line_rsp.qid == $past(
      line_deq.qid, 6
  )));
  a_fab_rsp_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      fab_go |-> ##6 fab_rsp_valid && (fab_rsp.qid == $past(
      fab_deq.qid, 6
  )));
  a_rsp_requested :
  assert property (@(posedge clk) disable iff (!rst_n) line_rsp_valid |-> $past(line_go, 6));

endmodule
