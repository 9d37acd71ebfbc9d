// Line scheduler processor port

module mzp_linesched_proc #(
    parameter mzp_pkg::mzp_cfg_t CFG = mzp_pkg::MZP_CFG_DEFAULT,
    parameter type deq_rsp_t = mzp_pkg::mzp_deq_rsp_t,
    parameter type qevent_t = mzp_pkg::mzp_qevent_t,
    parameter type seg_cmd_t = mzp_pkg::mzp_seg_cmd_t,
    localparam int unsigned NUM_PQ = CFG.num_proc_queues,
    localparam int unsigned PQ_IDX_W = (NUM_PQ > 1) ? $clog2(NUM_PQ) : 1,
    localparam int unsigned WINDOW_W = 8
) (
    input logic clk,
    input logic rst_n,
    input logic run,

    // Events and responses of every queue kind, of which this port takes its own
    input logic     evt_go,
    input qevent_t  evt,
    input logic     rsp_valid,
    input deq_rsp_t rsp,

    // Dequeue of the picked queue, granted by the dequeue port
    output logic                proc_want,
    output logic [PQ_IDX_W-1:0] proc_pick,
    input  logic                proc_issue,

    // Window credits from resolution and from the register
    input  logic                     proc_credit_valid,
    output logic                     proc_credit_ready,
    input  logic [mzp_pkg::PQ_W-1:0] proc_credit_queue,
    input  logic [              3:0] proc_credit_count,
    input  logic                     csr_credit,
    input  logic [              5:0] csr_credit_queue,
    input  logic [              7:0] csr_credit_count,

    // Window registers
    input  logic                window_wr,
    input  logic [PQ_IDX_W-1:0] window_queue,
    input  logic [WINDOW_W-1:0] window_wdata,
    output logic [WINDOW_W-1:0] window_rdata,
    output logic [WINDOW_W-1:0] outstanding_rdata,

    // Processor stream of output segmentation
    output logic     proc_cmd_valid,
    input  logic     proc_cmd_ready,
    output seg_cmd_t proc_cmd,

    // Counters
    output logic [31:0] proc_pkts,
    output logic [31:0] proc_credits,
    output logic [31:0] credit_events,

    // Credits beyond the packets outstanding, in the cycle they arrive
    output logic [WINDOW_W:0] excess_evt
);

  import mzp_pkg::*;

  localparam int unsigned PROC_DEPTH = 2;
  localparam int unsigned INFLIGHT_W = 2;
  localparam int unsigned FIFO_DEPTH = 4;
  localparam int unsigned FIFO_CW = $clog2(FIFO_DEPTH + 1);

  logic [NUM_PQ-1:0] proc_active;
  logic [NUM_PQ-1:0] proc_busy;
  logic [PQ_IDX_W-1:0] proc_ptr;
  logic proc_pick_valid;
  logic [NUM_PQ-1:0][WINDOW_W-1:0] window;
  logic [NUM_PQ-1:0][WINDOW_W-1:0] outstanding;
  logic [NUM_PQ-1:0] open_window;
  logic [INFLIGHT_W-1:0] proc_inflight;
  logic [INFLIGHT_W-1:0] proc_inflight_now;
  logic rsp_proc;
  logic rsp_good;
  seg_cmd_t rsp_cmd;
  logic fifo_in_ready;
  logic [FIFO_CW-1:0] fifo_count;
  logic credit_go;
  logic [PQ_IDX_W-1:0] credit_queue;
  logic [WINDOW_W-1:0] credit_count;
  logic [WINDOW_W:0] credit_base;
  logic [WINDOW_W:0] credit_excess;
  logic proc_back;
  logic [PQ_IDX_W-1:0] proc_back_queue;

  assign rsp_proc = rsp_valid && (rsp.qid.kind == QK_PROC);
  assign rsp_good = rsp_valid && !rsp.err;
  assign proc_credit_ready = run && !csr_credit;

  // Pick the next queue with a packet, no request in flight and an open window
  always_comb begin
    for (int q = 0; q < NUM_PQ; q++) begin
      open_window[q] = (window[q] == '0) || (outstanding[q] < window[q]);
    end
  end

  mzp_rr_pick #(
      .N(NUM_PQ)
  ) u_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (proc_active),
      .mask      (~proc_busy & open_window),
      .ptr       (proc_ptr),
      .pick_valid(proc_pick_valid),
      .pick      (proc_pick)
  );

  // Ask for the dequeue port while a slot and room for the response are free
  assign proc_inflight_now = proc_inflight - INFLIGHT_W'(rsp_proc);
  assign proc_want = run && proc_pick_valid && proc_active[proc_pick] && !proc_busy[proc_pick] &&
      open_window[proc_pick] && (32'(proc_inflight_now) < PROC_DEPTH) &&
      (32'(fifo_count) + 32'(proc_inflight) < FIFO_DEPTH);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      proc_inflight <= '0;
      proc_ptr <= PQ_IDX_W'(NUM_PQ - 1);
    end else begin
      proc_inflight <= proc_inflight_now + INFLIGHT_W'(proc_issue);
      if (proc_issue) proc_ptr <= proc_pick;
    end
  end

  // Learn queue state from events, then from the newer responses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      proc_active <= '0;
      proc_busy   <= '0;
    end else begin
      if (evt_go && evt.qid.kind == QK_PROC && 32'(evt.qid.index) < NUM_PQ) begin
        proc_active[evt.qid.index[PQ_IDX_W-1:0]] <= evt.nonempty;
      end
      if (rsp_proc && 32'(rsp.qid.index) < NUM_PQ) begin
        proc_active[rsp.qid.index[PQ_IDX_W-1:0]] <= rsp.next_valid;
        proc_busy[rsp.qid.index[PQ_IDX_W-1:0]]   <= 1'b0;
      end
      if (proc_issue) proc_busy[proc_pick] <= 1'b1;
    end
  end

  // Take credits and returned packets one cycle after they arrive
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      proc_back <= 1'b0;
      proc_back_queue <= '0;
      credit_go <= 1'b0;
      credit_queue <= '0;
      credit_count <= '0;
    end else begin
      proc_back <= rsp_proc && !rsp_good;
      proc_back_queue <= rsp.qid.index[PQ_IDX_W-1:0];
      credit_go <= csr_credit || (proc_credit_valid && proc_credit_ready);
      credit_queue <= csr_credit ? PQ_IDX_W'(csr_credit_queue) : PQ_IDX_W'(proc_credit_queue);
      credit_count <= csr_credit ? csr_credit_count : WINDOW_W'(proc_credit_count);
    end
  end

  // Count of the credited queue once a returned packet is given back
  always_comb begin
    credit_base = {1'b0, outstanding[credit_queue]};
    if (proc_back && proc_back_queue == credit_queue && outstanding[credit_queue] != '0) begin
      credit_base = credit_base - 1'b1;
    end
    credit_excess = ({1'b0, credit_count} > credit_base) ? {1'b0, credit_count} - credit_base : '0;
  end

  assign excess_evt = credit_go ? credit_excess : '0;

  // Count packets out against each window: a returned packet, then a credit, then a dequeue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      for (int q = 0; q < NUM_PQ; q++) begin
        logic [WINDOW_W:0] count;
        count = {1'b0, outstanding[q]};
        if (proc_back && 32'(proc_back_queue) == q && outstanding[q] != '0) begin
          count = count - 1'b1;
        end
        if (credit_go && 32'(credit_queue) == q) begin
          count = (credit_excess != '0) ? '0 : count - {1'b0, credit_count};
        end
        if (proc_issue && 32'(proc_pick) == q && count != {1'b0, {WINDOW_W{1'b1}}}) begin
          count = count + 1'b1;
        end
        outstanding[q] <= WINDOW_W'(count);
      end
    end
  end

  // Window registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) window <= '0;
    else if (window_wr) window[window_queue] <= window_wdata;
  end

  assign window_rdata = window[window_queue];
  assign outstanding_rdata = outstanding[window_queue];

  // Command FIFO toward output segmentation
  always_comb begin
    rsp_cmd = '0;
    rsp_cmd.desc = rsp.desc;
    rsp_cmd.qid = rsp.qid;
  end

  mzp_fifo #(
      .T    (seg_cmd_t),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rsp_proc && rsp_good),
      .in_ready (fifo_in_ready),
      .in_data  (rsp_cmd),
      .out_valid(proc_cmd_valid),
      .out_ready(proc_cmd_ready),
      .out_data (proc_cmd),
      .count    (fifo_count)
  );

  // Count packets and credits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      proc_pkts <= '0;
      proc_credits <= '0;
      credit_events <= '0;
    end else begin
      if (rsp_proc && rsp_good) proc_pkts <= proc_pkts + 1'b1;
      if (proc_credit_valid && proc_credit_ready) begin
        proc_credits  <= proc_credits + 32'(proc_credit_count);
        credit_events <= credit_events + 1'b1;
      end
    end
  end

  // Head lengths, which this port does not need
  logic unused;
  assign unused = ^{evt.head_len, evt.head_nchunks, rsp.next_len, rsp.next_nchunks, rsp.ahead_len,
                    rsp.ahead_valid, evt.join_valid, evt.join_len};

  // Assertions
  a_cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      proc_cmd_valid && !proc_cmd_ready |=> proc_cmd_valid && $stable(
      proc_cmd
  ));
  a_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_proc && rsp_good |-> fifo_in_ready);
  a_inflight :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(proc_inflight_now) + 32'(proc_issue) <= PROC_DEPTH && !(rsp_proc && proc_inflight == '0));
  a_issue_wanted :
  assert property (@(posedge clk) disable iff (!rst_n) proc_issue |-> proc_want);
  a_window_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      proc_issue |-> window[proc_pick] == '0 || outstanding[proc_pick] < window[proc_pick]);
  a_hold_until_run :
  assert property (@(posedge clk) disable iff (!rst_n) !run |-> !proc_credit_ready && !proc_want);

endmodule
