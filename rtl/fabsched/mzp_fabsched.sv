// Fabric scheduler

module mzp_fabsched #(
    parameter mzp_pkg::mzp_cfg_t CFG = mzp_pkg::MZP_CFG_DEFAULT,
    parameter type deq_req_t = mzp_pkg::mzp_deq_req_t,
    parameter type deq_rsp_t = mzp_pkg::mzp_deq_rsp_t,
    parameter type qevent_t = mzp_pkg::mzp_qevent_t,
    parameter type seg_cmd_t = mzp_pkg::mzp_seg_cmd_t,
    parameter int unsigned RAM_ID_BASE = mzp_pkg::RAMID_FABSCHED_BASE,
    localparam int unsigned NUM_RAMS = 1,
    localparam int unsigned NUM_PORTS = CFG.num_fab_ports,
    localparam int unsigned NUM_VOQ = CFG.num_fab_ports * 8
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

    // VOQ events from the queue manager
    input  logic    evt_valid,
    output logic    evt_ready,
    input  qevent_t evt,

    // Dequeue requests and their responses
    output logic     deq_valid,
    input  logic     deq_ready,
    output deq_req_t deq,
    input  logic     rsp_valid,
    input  deq_rsp_t rsp,

    // Output segmentation, fabric stream
    output logic                     cmd_valid,
    input  logic                     cmd_ready,
    output seg_cmd_t                 cmd,
    input  logic     [NUM_PORTS-1:0] dst_credit_ok,
    input  logic     [  NUM_VOQ-1:0] voq_parked
);

  import mzp_pkg::*;

  localparam int unsigned VOQ_IDX_W = $clog2(NUM_VOQ);
  localparam int unsigned FIFO_DEPTH = 4;
  localparam int unsigned FIFO_CW = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned MAX_INFLIGHT = 2;
  localparam int unsigned OUT_W = $clog2(MAX_INFLIGHT + 1);
  localparam int unsigned BUDGET_W = 17;
  localparam logic [15:0] BURST_DEFAULT = 16'd4096;
  localparam logic [1:0] PICK_SETTLE = 2'd3;

  // Cycles after an accepted resume during which the same VOQ is not resumed again, unless its
  // parked flag falls first
  localparam logic [5:0] RESUME_HOLD = 6'd63;

  // Register offsets
  localparam logic [11:0] REG_BURST_BYTES = 12'h000;
  localparam logic [11:0] REG_BURSTS = 12'h010;
  localparam logic [11:0] REG_PKTS = 12'h014;
  localparam logic [11:0] REG_BYTES = 12'h018;
  localparam logic [11:0] REG_RESUMES = 12'h01C;
  localparam logic [11:0] REG_EMPTY_DEQS = 12'h020;

  typedef enum logic {
    BURST_PICK,
    BURST_SERVE
  } burst_state_e;

  logic [NUM_VOQ-1:0] voq_active;
  logic [NUM_VOQ-1:0] voq_credit;
  logic [NUM_VOQ-1:0] pace_ok;
  logic [NUM_VOQ-1:0] serve_req;
  logic [NUM_VOQ-1:0] resume_req;
  logic [15:0] burst_bytes;

  // Burst of the current VOQ
  burst_state_e burst_state;
  logic [VOQ_IDX_W-1:0] cur_voq;
  logic [BUDGET_W-1:0] budget;
  logic [1:0] settle;
  logic [VOQ_IDX_W-1:0] voq_ptr;
  logic serve_pick_valid;
  logic [VOQ_IDX_W-1:0] serve_pick;
  logic burst_start;
  logic burst_open;
  logic first_open;
  logic [OUT_W-1:0] outstanding;
  logic [OUT_W-1:0] outstanding_next;
  logic burst_open_next;

  // Dequeues of the burst
  logic rsp_member;
  logic rsp_extra;
  logic spec_inflight;
  logic [BUDGET_W-1:0] rsp_len;
  logic first_fits;
  logic [BUDGET_W-1:0] left_now;
  logic [BUDGET_W:0] next_diff;
  logic [BUDGET_W-1:0] left_next;
  logic voq_ok;
  logic deq_free;
  logic room;
  logic burst_more;
  logic issue_member;
  logic issue_spec_now;
  logic issue_spec_later;
  logic issue;

  // Resumes
  logic [VOQ_IDX_W-1:0] resume_ptr;
  logic resume_pick_valid;
  logic [VOQ_IDX_W-1:0] resume_pick;
  logic resume_want;
  logic [5:0] resume_hold;
  logic [VOQ_IDX_W-1:0] resume_voq;

  // Commands
  seg_cmd_t rsp_cmd;
  logic fifo_in_ready;
  logic fifo_out_valid;
  logic fifo_out_ready;
  seg_cmd_t fifo_out;
  logic [FIFO_CW-1:0] fifo_count;
  logic cmd_free;
  logic load_resume;
  logic load_packet;
  logic head_parked;
  logic evt_go;

  logic [31:0] bursts;
  logic [31:0] pkts;
  logic [31:0] bytes_sent;
  logic [31:0] resumes;
  logic [31:0] empty_deqs;

  // Inputs kept for pacing and the rate exchange
  logic unused;
  assign unused = ^{ram_ctl, evt.head_len, evt.head_nchunks, rsp.next_nchunks, RAM_ID_BASE};

  // No RAMs yet
  assign init_done = 1'b1;
  assign ram_err = '0;
  assign irq_evt = '0;

  assign evt_ready = run;
  assign evt_go = evt_valid && evt_ready;

  // Pacing is not built yet, so every VOQ may be served
  assign pace_ok = '1;

  always_comb begin
    for (int v = 0; v < NUM_VOQ; v++) voq_credit[v] = dst_credit_ok[v/8];
  end
  assign serve_req  = voq_active & voq_credit & ~voq_parked;
  assign resume_req = voq_parked & voq_credit;

  // Pick the next VOQ to serve and the next parked VOQ to resume
  mzp_rr_pick #(
      .N(NUM_VOQ)
  ) u_serve_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (serve_req),
      .mask      (pace_ok),
      .ptr       (voq_ptr),
      .pick_valid(serve_pick_valid),
      .pick      (serve_pick)
  );

  mzp_rr_pick #(
      .N(NUM_VOQ)
  ) u_resume_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (resume_req),
      .mask      ({NUM_VOQ{1'b1}}),
      .ptr       (resume_ptr),
      .pick_valid(resume_pick_valid),
      .pick      (resume_pick)
  );

  // Start a burst on a picked VOQ that is still eligible
  assign burst_start = (burst_state == BURST_PICK) && run && (settle == '0) && serve_pick_valid &&
      serve_req[serve_pick] && pace_ok[serve_pick] && (fifo_count == '0) && (!deq_valid || deq_ready);

  // Sort the response into the running burst or a packet dequeued after it ended
  assign rsp_member = rsp_valid && burst_open;
  assign rsp_extra = rsp_valid && !burst_open;
  assign spec_inflight = (outstanding == OUT_W'(MAX_INFLIGHT));

  // Charge the first packet, whose length only its own response gives
  assign rsp_len = first_open ? BUDGET_W'(rsp.desc.len) : '0;
  assign first_fits = (budget >= rsp_len);
  assign left_now = budget - rsp_len;
  assign next_diff = {1'b0, left_now} - (BUDGET_W + 1)'(rsp.next_len);
  assign left_next = next_diff[BUDGET_W-1:0];

  // Check the VOQ and the room for every response still to come
  assign voq_ok = run && voq_credit[cur_voq] && !voq_parked[cur_voq] && pace_ok[cur_voq];
  assign deq_free = !deq_valid || deq_ready;
  assign room = (32'(fifo_count) + 32'(outstanding)) < FIFO_DEPTH;

  // Take the new head into the burst while it fits, then keep one dequeue ahead of it
  assign burst_more = rsp_member && rsp.next_valid && first_fits && !next_diff[BUDGET_W] &&
      voq_ok && (spec_inflight || room);
  assign issue_member = burst_more && !spec_inflight;
  assign issue_spec_now = burst_more && spec_inflight && (left_next != '0) && deq_free && room;
  assign issue_spec_later = burst_open && !rsp_valid && !first_open &&
      (outstanding == OUT_W'(1)) && (budget != '0) && voq_ok && deq_free && room;
  assign issue = burst_start || issue_member || issue_spec_now || issue_spec_later;

  assign outstanding_next = outstanding + OUT_W'(issue) - OUT_W'(rsp_valid);
  assign burst_open_next = burst_start || (burst_open && !(rsp_member && !burst_more));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_state <= BURST_PICK;
      cur_voq <= '0;
      budget <= '0;
      settle <= '0;
      voq_ptr <= VOQ_IDX_W'(NUM_VOQ - 1);
      burst_open <= 1'b0;
      first_open <= 1'b0;
      outstanding <= '0;
      deq_valid <= 1'b0;
      deq <= '0;
    end else begin
      if (settle != '0) settle <= settle - 1'b1;

      if (burst_start) begin
        cur_voq <= serve_pick;
        budget <= BUDGET_W'(burst_bytes);
        voq_ptr <= serve_pick;
        settle <= PICK_SETTLE;
        first_open <= 1'b1;
        deq.qid.kind <= QK_VOQ;
        deq.qid.index <= QIDX_W'(serve_pick);
      end else if (rsp_member) begin
        first_open <= 1'b0;
        if (burst_more) budget <= left_next;
      end

      if (issue) deq_valid <= 1'b1;
      else if (deq_ready) deq_valid <= 1'b0;

      outstanding <= outstanding_next;
      burst_open  <= burst_open_next;

      // Leave the burst once it has ended and its last response is in
      if (burst_start) burst_state <= BURST_SERVE;
      else if (!burst_open_next && outstanding_next == '0) burst_state <= BURST_PICK;
    end
  end

  // Learn VOQ state from events, then from the newer responses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      voq_active <= '0;
    end else begin
      if (evt_go && evt.qid.kind == QK_VOQ && 32'(evt.qid.index) < NUM_VOQ) begin
        voq_active[evt.qid.index[VOQ_IDX_W-1:0]] <= evt.nonempty;
      end
      if (rsp_valid && 32'(rsp.qid.index) < NUM_VOQ) begin
        voq_active[rsp.qid.index[VOQ_IDX_W-1:0]] <= rsp.next_valid;
      end
    end
  end

  // Queue each packet with burst_last on the burst's final one
  always_comb begin
    rsp_cmd = '0;
    rsp_cmd.desc = rsp.desc;
    rsp_cmd.qid = rsp.qid;
    rsp_cmd.burst_last = rsp_extra || !burst_more;
  end

  mzp_fifo #(
      .T    (seg_cmd_t),
      .DEPTH(FIFO_DEPTH)
  ) u_cmd_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rsp_valid && !rsp.err),
      .in_ready (fifo_in_ready),
      .in_data  (rsp_cmd),
      .out_valid(fifo_out_valid),
      .out_ready(fifo_out_ready),
      .out_data (fifo_out),
      .count    (fifo_count)
  );

  // Resume a parked VOQ ahead of queued packets, and hold a packet while its VOQ is parked
  assign cmd_free = !cmd_valid || cmd_ready;
  // A resume goes out only between bursts, so that it never splits the cells of a burst
  assign resume_want = run && resume_pick_valid && resume_req[resume_pick] &&
      (burst_state == BURST_PICK) && (!fifo_out_valid || head_parked) &&
      !(resume_hold != '0 && resume_voq == resume_pick);
  assign load_resume = cmd_free && resume_want;
  assign head_parked = voq_parked[fifo_out.qid.index[VOQ_IDX_W-1:0]];
  assign load_packet = cmd_free && !load_resume && fifo_out_valid && !head_parked;
  assign fifo_out_ready = load_packet;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_valid <= 1'b0;
      cmd <= '0;
      resume_hold <= '0;
      resume_voq <= '0;
      resume_ptr <= VOQ_IDX_W'(NUM_VOQ - 1);
    end else begin
      if (load_resume) begin
        cmd_valid <= 1'b1;
        cmd <= '0;
        cmd.resume <= 1'b1;
        cmd.burst_last <= 1'b1;
        cmd.qid.kind <= QK_VOQ;
        cmd.qid.index <= QIDX_W'(resume_pick);
        resume_voq <= resume_pick;
        resume_ptr <= resume_pick;
        resume_hold <= RESUME_HOLD;
      end else if (load_packet) begin
        cmd_valid <= 1'b1;
        cmd <= fifo_out;
      end else if (cmd_ready) begin
        cmd_valid <= 1'b0;
      end
      // Count the hold down only once the resume has left, and end it when the VOQ unparks
      if (!load_resume && resume_hold != '0 && !(cmd_valid && cmd.resume && !cmd_ready)) begin
        resume_hold <= voq_parked[resume_voq] ? resume_hold - 1'b1 : '0;
      end
    end
  end

  // Count bursts, packets and resumes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bursts <= '0;
      pkts <= '0;
      bytes_sent <= '0;
      resumes <= '0;
      empty_deqs <= '0;
    end else begin
      if (rsp_valid && !rsp.err && rsp_cmd.burst_last) bursts <= bursts + 1'b1;
      if (rsp_valid && !rsp.err) begin
        pkts <= pkts + 1'b1;
        bytes_sent <= bytes_sent + 32'(rsp.desc.len);
      end
      if (rsp_valid && rsp.err) empty_deqs <= empty_deqs + 1'b1;
      if (cmd_valid && cmd_ready && cmd.resume) resumes <= resumes + 1'b1;
    end
  end

  // Register access
  logic csr_hit;
  logic [31:0] csr_rdata;
  logic csr_decoded;

  assign csr_hit = csr_req.valid && (csr_req.addr[15:12] == CSR_BLK_FABSCHED);

  always_comb begin
    csr_decoded = 1'b1;
    csr_rdata   = '0;
    case (csr_req.addr[11:0])
      REG_BURST_BYTES: csr_rdata = 32'(burst_bytes);
      REG_BURSTS: csr_rdata = bursts;
      REG_PKTS: csr_rdata = pkts;
      REG_BYTES: csr_rdata = bytes_sent;
      REG_RESUMES: csr_rdata = resumes;
      REG_EMPTY_DEQS: csr_rdata = empty_deqs;
      default: csr_decoded = 1'b0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_rsp <= '0;
      burst_bytes <= BURST_DEFAULT;
    end else begin
      csr_rsp.ack   <= csr_hit;
      csr_rsp.err   <= csr_hit && !csr_decoded;
      csr_rsp.rdata <= (csr_hit && !csr_req.we) ? csr_rdata : '0;
      if (csr_hit && csr_req.we && csr_req.addr[11:0] == REG_BURST_BYTES) begin
        burst_bytes <= csr_req.wdata[15:0];
      end
    end
  end

  // Assertions
  a_deq_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      deq_valid && !deq_ready |=> deq_valid && $stable(
      deq
  ));
  a_cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && !cmd_ready |=> cmd_valid && $stable(
      cmd
  ));
  a_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid && !rsp.err |-> fifo_in_ready);
  a_room_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(fifo_count) + 32'(outstanding) <= FIFO_DEPTH);
  a_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid |-> outstanding != '0 && rsp.qid.kind == QK_VOQ && rsp.qid.index == QIDX_W'(cur_voq));
  a_inflight_limit :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(outstanding) <= MAX_INFLIGHT);
  a_open_has_deq :
  assert property (@(posedge clk) disable iff (!rst_n) burst_open |-> outstanding != '0);
  a_serve_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      (burst_open || outstanding != '0) |-> burst_state == BURST_SERVE);
  a_deq_voq :
  assert property (@(posedge clk) disable iff (!rst_n)
      deq_valid |-> deq.qid.kind == QK_VOQ && deq.qid.index == QIDX_W'(cur_voq));
  a_hold_until_run :
  assert property (@(posedge clk) disable iff (!rst_n) !run |-> !evt_ready && !deq_valid);

endmodule
