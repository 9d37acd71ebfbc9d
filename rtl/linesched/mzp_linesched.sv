// Line scheduler

module mzp_linesched #(
    parameter mzp_pkg::mzp_cfg_t CFG = mzp_pkg::MZP_CFG_DEFAULT,
    parameter type deq_req_t = mzp_pkg::mzp_deq_req_t,
    parameter type deq_rsp_t = mzp_pkg::mzp_deq_rsp_t,
    parameter type qevent_t = mzp_pkg::mzp_qevent_t,
    parameter type seg_cmd_t = mzp_pkg::mzp_seg_cmd_t,
    parameter int unsigned RAM_ID_BASE = mzp_pkg::RAMID_LINESCHED_BASE,
    localparam int unsigned NUM_RAMS = 1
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

    // Queue events from the queue manager
    input  logic    evt_valid,
    output logic    evt_ready,
    input  qevent_t evt,

    // Dequeue requests and their responses
    output logic     deq_valid,
    input  logic     deq_ready,
    output deq_req_t deq,
    input  logic     rsp_valid,
    input  deq_rsp_t rsp,

    // Output segmentation, line and processor streams
    output logic     line_cmd_valid,
    input  logic     line_cmd_ready,
    output seg_cmd_t line_cmd,
    output logic     proc_cmd_valid,
    input  logic     proc_cmd_ready,
    output seg_cmd_t proc_cmd,

    // Processor window credits from resolution
    input  logic                     proc_credit_valid,
    output logic                     proc_credit_ready,
    input  logic [mzp_pkg::PQ_W-1:0] proc_credit_queue,
    input  logic [              3:0] proc_credit_count
);

  import mzp_pkg::*;

  localparam int unsigned NUM_IF = CFG.num_if;
  localparam int unsigned NUM_BEQ = NUM_IF * 4;
  localparam int unsigned NUM_PQ = CFG.num_proc_queues;
  localparam int unsigned IF_IDX_W = (NUM_IF > 1) ? $clog2(NUM_IF) : 1;
  localparam int unsigned PQ_IDX_W = (NUM_PQ > 1) ? $clog2(NUM_PQ) : 1;
  localparam int unsigned BEQ_IDX_W = $clog2(NUM_BEQ);

  // Requests in flight and command FIFO depths per stream
  localparam int unsigned LINE_DEPTH = 3;
  localparam int unsigned PROC_DEPTH = 2;
  localparam int unsigned MAX_INFLIGHT = (LINE_DEPTH > PROC_DEPTH) ? LINE_DEPTH : PROC_DEPTH;
  localparam int unsigned INFLIGHT_W = $clog2(MAX_INFLIGHT + 1);
  localparam int unsigned FIFO_DEPTH = 4;
  localparam int unsigned FIFO_CW = $clog2(FIFO_DEPTH + 1);

  localparam int unsigned QUANTUM_W = 16;
  localparam int unsigned CARRY_W = 16;
  localparam int unsigned DEFICIT_W = 19;
  localparam logic [QUANTUM_W-1:0] QUANTUM_DEFAULT = 16'd9216;
  localparam logic signed [DEFICIT_W-1:0] MAX_OVERDRAFT = DEFICIT_W'(LINE_DEPTH * MAX_PKT_BYTES);

  // Picker latency plus one, so that a pick sees the pointer of the last turn
  localparam logic [1:0] PICK_SETTLE = 2'd3;

  // Register offsets
  localparam logic [11:0] REG_LINE_PKTS = 12'h000;
  localparam logic [11:0] REG_LINE_BYTES = 12'h004;
  localparam logic [11:0] REG_PROC_PKTS = 12'h008;
  localparam logic [11:0] REG_EMPTY_DEQS = 12'h00C;
  localparam logic [11:0] REG_TURNS = 12'h010;
  localparam logic [11:0] REG_PROC_CREDITS = 12'h014;
  localparam logic [11:0] REG_CREDIT_EVENTS = 12'h018;
  localparam logic [11:0] REG_FLOW_EVENTS = 12'h01C;
  localparam logic [11:0] REG_QUANTUM = 12'h400;

  typedef enum logic [1:0] {
    TURN_PICK,
    TURN_SERVE
  } turn_state_e;

  // Queue state
  logic [NUM_BEQ-1:0] be_active;
  logic [NUM_PQ-1:0] proc_active;
  logic [NUM_PQ-1:0] proc_busy;
  logic [NUM_IF-1:0] backlogged;

  // Interface state
  logic [NUM_IF-1:0][QUANTUM_W-1:0] quantum;
  logic [NUM_IF-1:0][CARRY_W-1:0] carry;
  logic [NUM_IF-1:0][1:0] queue_ptr;

  // Turn of the current interface
  turn_state_e turn_state;
  logic [IF_IDX_W-1:0] cur_if;
  logic signed [DEFICIT_W-1:0] deficit;
  logic [1:0] settle;
  logic [IF_IDX_W-1:0] if_ptr;
  logic if_pick_valid;
  logic [IF_IDX_W-1:0] if_pick;
  logic [3:0] cur_active;
  logic turn_start;
  logic turn_end;
  logic [1:0] cur_queue;
  logic [INFLIGHT_W-1:0] line_inflight;
  logic [INFLIGHT_W-1:0] proc_inflight;
  logic [INFLIGHT_W-1:0] line_inflight_now;
  logic [INFLIGHT_W-1:0] proc_inflight_now;
  logic signed [DEFICIT_W-1:0] deficit_now;

  // Processor queue selection
  logic [PQ_IDX_W-1:0] proc_ptr;
  logic proc_pick_valid;
  logic [PQ_IDX_W-1:0] proc_pick;

  // Dequeue issue
  logic line_want;
  logic proc_want;
  logic line_issue;
  logic proc_issue;
  logic deq_free;
  logic prefer_proc;
  logic [QIDX_W-1:0] line_qindex;

  // Responses
  logic rsp_be;
  logic rsp_proc;
  logic rsp_good;
  seg_cmd_t rsp_cmd;
  logic line_fifo_in_ready;
  logic proc_fifo_in_ready;
  logic [FIFO_CW-1:0] line_fifo_count;
  logic [FIFO_CW-1:0] proc_fifo_count;
  logic evt_go;

  // Counters
  logic [31:0] line_pkts;
  logic [31:0] line_bytes;
  logic [31:0] proc_pkts;
  logic [31:0] empty_deqs;
  logic [31:0] turns;
  logic [31:0] proc_credits;
  logic [31:0] credit_events;
  logic [31:0] flow_events;

  // Inputs kept for the shapers, SCFQ and the processor window
  logic unused;
  assign unused = ^{ram_ctl, evt.head_len, evt.head_nchunks, rsp.next_len, rsp.next_nchunks,
                    proc_credit_queue, RAM_ID_BASE};

  // No RAMs yet
  assign init_done = 1'b1;
  assign ram_err = '0;
  assign irq_evt = '0;

  // Hold every input until run
  assign evt_ready = run;
  assign proc_credit_ready = run;
  assign evt_go = evt_valid && evt_ready;

  always_comb begin
    for (int i = 0; i < NUM_IF; i++) backlogged[i] = |be_active[i*4+:4];
  end

  // Pick the next backlogged interface
  mzp_rr_pick #(
      .N(NUM_IF)
  ) u_if_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (backlogged),
      .mask      ({NUM_IF{1'b1}}),
      .ptr       (if_ptr),
      .pick_valid(if_pick_valid),
      .pick      (if_pick)
  );

  // Pick the next processor queue with a packet and no request in flight
  mzp_rr_pick #(
      .N(NUM_PQ)
  ) u_proc_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (proc_active),
      .mask      (~proc_busy),
      .ptr       (proc_ptr),
      .pick_valid(proc_pick_valid),
      .pick      (proc_pick)
  );

  // Start a turn on a picked interface that is still backlogged
  assign turn_start = (turn_state == TURN_PICK) && (settle == '0) && run && if_pick_valid &&
      backlogged[if_pick];
  assign cur_active = be_active[cur_if*4+:4];

  // End the turn once its deficit is spent or its queues are empty and nothing is in flight
  assign turn_end = (turn_state == TURN_SERVE) && (line_inflight == '0) &&
      ((deficit <= 0) || (cur_active == '0));

  // Serve the interface's four queues in turn
  always_comb begin
    logic [1:0] candidate;
    cur_queue = queue_ptr[cur_if];
    for (int k = 3; k >= 0; k--) begin
      candidate = queue_ptr[cur_if] + 2'(k);
      if (cur_active[candidate]) cur_queue = candidate;
    end
  end

  // Count a response of this cycle as done, so that its slot is reused at once
  assign line_inflight_now = line_inflight - INFLIGHT_W'(rsp_be);
  assign proc_inflight_now = proc_inflight - INFLIGHT_W'(rsp_proc);
  assign deficit_now = deficit - ((rsp_be && rsp_good) ? DEFICIT_W'(rsp.desc.len) : '0);

  // Decide which stream issues a dequeue this cycle
  assign deq_free = !deq_valid || deq_ready;
  assign line_want = (turn_state == TURN_SERVE) && run && (deficit_now > 0) && (cur_active != '0) &&
      (32'(line_inflight_now) < LINE_DEPTH) &&
      (32'(line_fifo_count) + 32'(line_inflight) < FIFO_DEPTH);
  assign proc_want = run && proc_pick_valid && proc_active[proc_pick] && !proc_busy[proc_pick] &&
      (32'(proc_inflight_now) < PROC_DEPTH) &&
      (32'(proc_fifo_count) + 32'(proc_inflight) < FIFO_DEPTH);
  assign line_issue = deq_free && line_want && !(proc_want && prefer_proc);
  assign proc_issue = deq_free && proc_want && !line_issue;
  assign line_qindex = QIDX_W'(cur_if) * QIDX_W'(4) + QIDX_W'(cur_queue);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deq_valid <= 1'b0;
      deq <= '0;
      prefer_proc <= 1'b0;
    end else begin
      if (line_issue) begin
        deq_valid <= 1'b1;
        deq.qid.kind <= QK_BE;
        deq.qid.index <= line_qindex;
        prefer_proc <= 1'b1;
      end else if (proc_issue) begin
        deq_valid <= 1'b1;
        deq.qid.kind <= QK_PROC;
        deq.qid.index <= QIDX_W'(proc_pick);
        prefer_proc <= 1'b0;
      end else if (deq_ready) begin
        deq_valid <= 1'b0;
      end
    end
  end

  // Sort responses by queue kind
  assign rsp_be   = rsp_valid && (rsp.qid.kind == QK_BE);
  assign rsp_proc = rsp_valid && (rsp.qid.kind == QK_PROC);
  assign rsp_good = rsp_valid && !rsp.err;
  always_comb begin
    rsp_cmd = '0;
    rsp_cmd.desc = rsp.desc;
    rsp_cmd.qid = rsp.qid;
  end

  // Track the turn, its deficit and the requests in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_state <= TURN_PICK;
      cur_if <= '0;
      deficit <= '0;
      settle <= '0;
      if_ptr <= IF_IDX_W'(NUM_IF - 1);
      line_inflight <= '0;
      proc_inflight <= '0;
      proc_ptr <= PQ_IDX_W'(NUM_PQ - 1);
      carry <= '0;
      queue_ptr <= '0;
    end else begin
      if (settle != '0) settle <= settle - 1'b1;

      if (turn_start) begin
        turn_state <= TURN_SERVE;
        cur_if <= if_pick;
        deficit <= DEFICIT_W'(quantum[if_pick]) - DEFICIT_W'(carry[if_pick]);
      end else if (turn_end) begin
        // Keep an overdraft for the next round, and forget unused credit
        turn_state <= TURN_PICK;
        carry[cur_if] <= (deficit < 0) ? CARRY_W'(-deficit) : '0;
        if_ptr <= cur_if;
        settle <= PICK_SETTLE;
      end else if (rsp_be && rsp_good) begin
        deficit <= deficit - DEFICIT_W'(rsp.desc.len);
      end

      if (line_issue) queue_ptr[cur_if] <= cur_queue + 2'd1;
      if (proc_issue) proc_ptr <= proc_pick;

      line_inflight <= line_inflight_now + INFLIGHT_W'(line_issue);
      proc_inflight <= proc_inflight_now + INFLIGHT_W'(proc_issue);
    end
  end

  // Learn queue state from events, then from the newer responses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      be_active   <= '0;
      proc_active <= '0;
      proc_busy   <= '0;
    end else begin
      if (evt_go && evt.qid.kind == QK_BE && 32'(evt.qid.index) < NUM_BEQ) begin
        be_active[evt.qid.index[BEQ_IDX_W-1:0]] <= evt.nonempty;
      end
      if (evt_go && evt.qid.kind == QK_PROC && 32'(evt.qid.index) < NUM_PQ) begin
        proc_active[evt.qid.index[PQ_IDX_W-1:0]] <= evt.nonempty;
      end
      if (rsp_be && 32'(rsp.qid.index) < NUM_BEQ) begin
        be_active[rsp.qid.index[BEQ_IDX_W-1:0]] <= rsp.next_valid;
      end
      if (rsp_proc && 32'(rsp.qid.index) < NUM_PQ) begin
        proc_active[rsp.qid.index[PQ_IDX_W-1:0]] <= rsp.next_valid;
        proc_busy[rsp.qid.index[PQ_IDX_W-1:0]]   <= 1'b0;
      end
      if (proc_issue) proc_busy[proc_pick] <= 1'b1;
    end
  end

  // Command FIFOs toward output segmentation
  mzp_fifo #(
      .T    (seg_cmd_t),
      .DEPTH(FIFO_DEPTH)
  ) u_line_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rsp_be && rsp_good),
      .in_ready (line_fifo_in_ready),
      .in_data  (rsp_cmd),
      .out_valid(line_cmd_valid),
      .out_ready(line_cmd_ready),
      .out_data (line_cmd),
      .count    (line_fifo_count)
  );

  mzp_fifo #(
      .T    (seg_cmd_t),
      .DEPTH(FIFO_DEPTH)
  ) u_proc_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rsp_proc && rsp_good),
      .in_ready (proc_fifo_in_ready),
      .in_data  (rsp_cmd),
      .out_valid(proc_cmd_valid),
      .out_ready(proc_cmd_ready),
      .out_data (proc_cmd),
      .count    (proc_fifo_count)
  );

  // Count packets, turns and events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_pkts <= '0;
      line_bytes <= '0;
      proc_pkts <= '0;
      empty_deqs <= '0;
      turns <= '0;
      proc_credits <= '0;
      credit_events <= '0;
      flow_events <= '0;
    end else begin
      if (rsp_be && rsp_good) begin
        line_pkts  <= line_pkts + 1'b1;
        line_bytes <= line_bytes + 32'(rsp.desc.len);
      end
      if (rsp_proc && rsp_good) proc_pkts <= proc_pkts + 1'b1;
      if (rsp_valid && rsp.err) empty_deqs <= empty_deqs + 1'b1;
      if (turn_start) turns <= turns + 1'b1;
      if (proc_credit_valid && proc_credit_ready) begin
        proc_credits  <= proc_credits + 32'(proc_credit_count);
        credit_events <= credit_events + 1'b1;
      end
      if (evt_go && evt.qid.kind == QK_FLOW) flow_events <= flow_events + 1'b1;
    end
  end

  // Register access
  logic csr_hit;
  logic [11:0] csr_offset;
  logic csr_quantum;
  logic [IF_IDX_W-1:0] csr_if;
  logic [31:0] csr_rdata;
  logic csr_decoded;

  assign csr_hit = csr_req.valid && (csr_req.addr[15:12] == CSR_BLK_LINESCHED);
  assign csr_offset = csr_req.addr[11:0];
  assign csr_quantum = (csr_offset >= REG_QUANTUM) && (32'(csr_offset - REG_QUANTUM) < NUM_IF * 4) &&
      (csr_offset[1:0] == 2'b00);
  assign csr_if = IF_IDX_W'((csr_offset - REG_QUANTUM) >> 2);

  always_comb begin
    csr_decoded = 1'b1;
    csr_rdata   = '0;
    case (csr_offset)
      REG_LINE_PKTS: csr_rdata = line_pkts;
      REG_LINE_BYTES: csr_rdata = line_bytes;
      REG_PROC_PKTS: csr_rdata = proc_pkts;
      REG_EMPTY_DEQS: csr_rdata = empty_deqs;
      REG_TURNS: csr_rdata = turns;
      REG_PROC_CREDITS: csr_rdata = proc_credits;
      REG_CREDIT_EVENTS: csr_rdata = credit_events;
      REG_FLOW_EVENTS: csr_rdata = flow_events;
      default: begin
        if (csr_quantum) csr_rdata = 32'(quantum[csr_if]);
        else csr_decoded = 1'b0;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_rsp <= '0;
      quantum <= {NUM_IF{QUANTUM_DEFAULT}};
    end else begin
      csr_rsp.ack   <= csr_hit;
      csr_rsp.err   <= csr_hit && !csr_decoded;
      csr_rsp.rdata <= (csr_hit && !csr_req.we) ? csr_rdata : '0;
      if (csr_hit && csr_req.we && csr_quantum) quantum[csr_if] <= csr_req.wdata[QUANTUM_W-1:0];
    end
  end

  // Assertions
  a_deq_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      deq_valid && !deq_ready |=> deq_valid && $stable(
      deq
  ));
  a_line_cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      line_cmd_valid && !line_cmd_ready |=> line_cmd_valid && $stable(
      line_cmd
  ));
  a_proc_cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      proc_cmd_valid && !proc_cmd_ready |=> proc_cmd_valid && $stable(
      proc_cmd
  ));
  a_line_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_be && rsp_good |-> line_fifo_in_ready);
  a_proc_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_proc && rsp_good |-> proc_fifo_in_ready);
  a_rsp_kind :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> rsp_be || rsp_proc);
  a_line_inflight :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(line_inflight_now) + 32'(line_issue) <= LINE_DEPTH && !(rsp_be && line_inflight == '0));
  a_proc_inflight :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(proc_inflight_now) + 32'(proc_issue) <= PROC_DEPTH && !(rsp_proc && proc_inflight == '0));
  a_overdraft :
  assert property (@(posedge clk) disable iff (!rst_n) turn_end |-> deficit > -MAX_OVERDRAFT);
  a_hold_until_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      !run |-> !evt_ready && !proc_credit_ready && !deq_valid);

endmodule
