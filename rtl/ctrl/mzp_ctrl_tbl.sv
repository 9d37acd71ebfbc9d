// Table window and table-update sequencer

module mzp_ctrl_tbl #(
    parameter type csr_req_t = mzp_pkg::mzp_csr_req_t,
    parameter type tbl_req_t = mzp_pkg::mzp_tbl_req_t,
    parameter type tbl_rsp_t = mzp_pkg::mzp_tbl_rsp_t,
    parameter type cmd_t = mzp_ctrl_pkg::mzp_seq_cmd_t,
    parameter logic [mzp_pkg::NUM_TBL_OWN-1:0] OWNERS = '0,
    // Seven 540-bit commands stay under the 4,096-bit limit of a flop array
    parameter int unsigned QUEUE_DEPTH = 7
) (
    input logic clk,
    input logic rst_n,
    input logic run,

    // Register access of this cycle, valid when it is for the block
    input  csr_req_t                           csr_req,
    output logic                               csr_hit,
    output logic                               csr_err,
    output logic     [mzp_pkg::CSR_DATA_W-1:0] csr_rdata,

    // Table owners
    output logic     [mzp_pkg::NUM_TBL_OWN-1:0] tbl_req_valid,
    input  logic     [mzp_pkg::NUM_TBL_OWN-1:0] tbl_req_ready,
    output tbl_req_t                            tbl_req,
    input  logic     [mzp_pkg::NUM_TBL_OWN-1:0] tbl_rsp_valid,
    input  tbl_rsp_t [mzp_pkg::NUM_TBL_OWN-1:0] tbl_rsp,
    output logic     [mzp_pkg::NUM_TBL_OWN-1:0] tbl_barrier_req,
    input  logic     [mzp_pkg::NUM_TBL_OWN-1:0] tbl_barrier_done,

    output logic done_evt
);

  import mzp_pkg::*;
  import mzp_ctrl_pkg::*;

  localparam int unsigned OFFSET_W = 12;
  localparam int unsigned WORDS = TBL_DATA_W / CSR_DATA_W;
  localparam int unsigned COUNT_W = $clog2(QUEUE_DEPTH + 1);

  // Register offsets
  localparam logic [OFFSET_W-1:0] REG_TBL_ID = 12'h100;
  localparam logic [OFFSET_W-1:0] REG_TBL_ADDR = 12'h104;
  localparam logic [OFFSET_W-1:0] REG_TBL_CMD = 12'h108;
  localparam logic [OFFSET_W-1:0] REG_TBL_STATUS = 12'h10C;
  localparam logic [OFFSET_W-1:0] REG_SEQ_PUSH = 12'h110;
  localparam logic [OFFSET_W-1:0] REG_SEQ_STATUS = 12'h114;
  localparam logic [OFFSET_W-1:0] REG_SEQ_CTRL = 12'h118;
  localparam logic [OFFSET_W-1:0] REG_SEQ_BARRIERS = 12'h11C;
  localparam logic [OFFSET_W-1:0] REG_SEQ_ERR = 12'h120;
  localparam logic [OFFSET_W-1:0] REG_TBL_DATA = 12'h140;
  localparam logic [OFFSET_W-1:0] REG_TBL_DATA_END = 12'h140 + 12'(WORDS * 4);

  // Field positions
  localparam int unsigned CTRL_RESUME_BIT = 0;
  localparam int unsigned CTRL_FLUSH_BIT = 1;
  localparam int unsigned STATUS_HALTED_BIT = 8;
  localparam int unsigned STATUS_OVERFLOW_BIT = 9;
  localparam int unsigned STATUS_BARRIER_BIT = 10;
  localparam int unsigned STATUS_FULL_BIT = 11;

  typedef enum logic [1:0] {
    EX_IDLE,
    EX_REQ,
    EX_RSP,
    EX_BARRIER
  } ex_state_e;

  typedef struct packed {
    logic valid;
    logic no_owner;
    logic [TBL_ID_W-1:0] table_id;
    logic [TBL_ADDR_W-1:0] addr;
  } seq_err_t;

  ex_state_e state;
  logic [TBL_ID_W-1:0] table_id;
  logic [TBL_ADDR_W-1:0] table_addr;
  logic [WORDS-1:0][CSR_DATA_W-1:0] data;
  logic window_pending;
  logic window_write;
  logic failed;
  logic from_window;
  logic [COUNT_W-1:0] ahead;
  logic [COUNT_W-1:0] flush_left;
  logic halted;
  logic overflow;
  logic [NUM_TBL_OWN-1:0] barrier_seen;
  logic [CSR_DATA_W-1:0] barriers;
  seq_err_t seq_err;

  logic [OFFSET_W-1:0] offset;
  logic write;
  logic data_hit;
  logic [$clog2(WORDS)-1:0] data_index;
  logic window_busy;
  logic window_reg;
  logic push_bad_op;
  logic push_full;
  logic push;
  logic start_window;
  logic resume;
  logic flush;

  cmd_t push_cmd;
  cmd_t head;
  logic head_valid;
  logic queue_ready;
  logic pop;
  logic [COUNT_W-1:0] queued;

  logic [NUM_TBL_OWN-1:0] window_owner;
  logic [NUM_TBL_OWN-1:0] head_owner;
  logic [NUM_TBL_OWN-1:0] owner;
  logic [NUM_TBL_OWN-1:0] barrier_now;
  logic window_go;
  logic queue_go;
  logic flush_go;
  logic req_done;
  logic rsp_done;
  logic barrier_complete;
  tbl_rsp_t rsp;

  // Map table identifier ranges to their owners
  function automatic logic [NUM_TBL_OWN-1:0] owner_of(logic [TBL_ID_W-1:0] id);
    logic [NUM_TBL_OWN-1:0] hit;
    hit = '0;
    if (id >= TBL_FABSCHED_BASE) begin
      hit[TBL_OWN_FABSCHED] = 1'b1;
    end else if (id >= TBL_SCHED_BASE) begin
      hit[TBL_OWN_SCHED] = 1'b1;
    end else if (id >= TBL_RESOLVE_BASE) begin
      hit[TBL_OWN_RESOLVE] = 1'b1;
    end else if (id >= TBL_GFILTER_BASE) begin
      hit[TBL_OWN_GFILTER] = 1'b1;
    end else if (id >= TBL_EXACT_BASE) begin
      hit[TBL_OWN_EXACT] = 1'b1;
    end else if (id >= TBL_QM_QCFG) begin
      hit[TBL_OWN_QM] = 1'b1;
    end else begin
      hit[TBL_OWN_ROUTE] = 1'b1;
    end
    return hit;
  endfunction

  assign offset = {csr_req.addr[OFFSET_W-1:2], 2'b00};
  assign window_busy = window_pending;
  assign data_hit = (offset >= REG_TBL_DATA) && (offset < REG_TBL_DATA_END);
  assign data_index = $clog2(WORDS)'((offset - REG_TBL_DATA) >> 2);
  assign window_reg = data_hit || offset == REG_TBL_ID || offset == REG_TBL_ADDR ||
      offset == REG_TBL_CMD;
  assign push_bad_op = (csr_req.wdata[1:0] != SEQ_OP_WRITE) &&
      (csr_req.wdata[1:0] != SEQ_OP_BARRIER);
  assign push_full = (queued == COUNT_W'(QUEUE_DEPTH));

  // Decode and read, refusing window writes while busy and pushes to a full queue
  always_comb begin
    csr_hit   = 1'b1;
    csr_err   = 1'b0;
    csr_rdata = '0;
    if (data_hit) begin
      csr_rdata = data[data_index];
    end else begin
      case (offset)
        REG_TBL_ID: csr_rdata = 32'(table_id);
        REG_TBL_ADDR: csr_rdata = 32'(table_addr);
        REG_TBL_CMD: ;
        REG_TBL_STATUS: csr_rdata = {30'd0, failed, window_busy};
        REG_SEQ_PUSH: ;
        REG_SEQ_STATUS: begin
          csr_rdata[COUNT_W-1:0] = queued;
          csr_rdata[STATUS_HALTED_BIT] = halted;
          csr_rdata[STATUS_OVERFLOW_BIT] = overflow;
          csr_rdata[STATUS_BARRIER_BIT] = (state == EX_BARRIER);
          csr_rdata[STATUS_FULL_BIT] = push_full;
        end
        REG_SEQ_CTRL: ;
        REG_SEQ_BARRIERS: csr_rdata = barriers;
        REG_SEQ_ERR:
        csr_rdata = {seq_err.valid, seq_err.no_owner, 4'd0, seq_err.table_id, seq_err.addr};
        default: csr_hit = 1'b0;
      endcase
    end
    if (csr_req.we && window_reg && window_busy) csr_err = 1'b1;
    if (csr_req.we && offset == REG_SEQ_PUSH && (push_full || push_bad_op)) csr_err = 1'b1;
  end

  assign write = csr_req.valid && csr_req.we && !csr_err;
  assign push = write && (offset == REG_SEQ_PUSH);
  assign start_window = write && (offset == REG_TBL_CMD);
  assign resume = write && (offset == REG_SEQ_CTRL) && csr_req.wdata[CTRL_RESUME_BIT] && halted;
  assign flush = write && (offset == REG_SEQ_CTRL) && csr_req.wdata[CTRL_FLUSH_BIT] && halted;

  // Queue a command built from the window registers
  always_comb begin
    push_cmd.op = mzp_seq_op_e'(csr_req.wdata[1:0]);
    push_cmd.table_id = table_id;
    push_cmd.addr = table_addr;
    push_cmd.data = data;
  end

  mzp_fifo #(
      .T    (cmd_t),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push),
      .in_ready (queue_ready),
      .in_data  (push_cmd),
      .out_valid(head_valid),
      .out_ready(pop),
      .out_data (head),
      .count    (queued)
  );

  // Pick the next access: a flush first, then a window access with nothing queued ahead of it
  assign window_owner = owner_of(table_id);
  assign head_owner = owner_of(head.table_id);
  assign owner = from_window ? window_owner : head_owner;
  assign flush_go = (state == EX_IDLE) && (flush_left != '0);
  assign window_go = (state == EX_IDLE) && run && !flush_go && window_pending && (ahead == '0);
  assign queue_go = (state == EX_IDLE) && run && !flush_go && !window_go && !halted && head_valid;

  always_comb begin
    rsp = '0;
    for (int unsigned i = 0; i < NUM_TBL_OWN; i++) begin
      if (owner[i]) rsp = tbl_rsp[i];
    end
  end

  assign req_done = (state == EX_REQ) && |(tbl_req_ready & owner);
  assign rsp_done = (state == EX_RSP) && |(tbl_rsp_valid & owner);
  assign barrier_now = barrier_seen | (tbl_barrier_done & OWNERS);
  assign barrier_complete = (state == EX_BARRIER) && (barrier_now == OWNERS);

  // Remove a queued command once it is done, failed or flushed
  always_comb begin
    pop = flush_go;
    if (queue_go && head.op == SEQ_OP_WRITE && !(|(head_owner & OWNERS))) pop = 1'b1;
    if (rsp_done && !from_window) pop = 1'b1;
    if (barrier_complete) pop = 1'b1;
  end

  // Run the window access and the queued commands on one table bus
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state           <= EX_IDLE;
      table_id        <= '0;
      table_addr      <= '0;
      data            <= '0;
      window_pending  <= 1'b0;
      window_write    <= 1'b0;
      failed          <= 1'b0;
      from_window     <= 1'b0;
      ahead           <= '0;
      flush_left      <= '0;
      halted          <= 1'b0;
      overflow        <= 1'b0;
      barrier_seen    <= '0;
      barriers        <= '0;
      seq_err         <= '0;
      tbl_barrier_req <= '0;
      done_evt        <= 1'b0;
    end else begin
      done_evt        <= 1'b0;
      tbl_barrier_req <= '0;

      // Window registers
      if (write) begin
        if (data_hit) data[data_index] <= csr_req.wdata;
        if (offset == REG_TBL_ID) table_id <= csr_req.wdata[TBL_ID_W-1:0];
        if (offset == REG_TBL_ADDR) table_addr <= csr_req.wdata[TBL_ADDR_W-1:0];
      end

      // Start a window access behind the commands already queued
      if (start_window) begin
        window_pending <= 1'b1;
        window_write   <= csr_req.wdata[0];
        failed         <= 1'b0;
        ahead          <= queued - COUNT_W'(pop);
      end else if (pop && ahead != '0) begin
        ahead <= ahead - 1'b1;
      end

      // Queue status and control
      if (csr_req.valid && csr_req.we && offset == REG_SEQ_PUSH && push_full) overflow <= 1'b1;
      if (write && offset == REG_SEQ_STATUS && csr_req.wdata[STATUS_OVERFLOW_BIT]) begin
        overflow <= 1'b0;
      end
      if (resume || flush) begin
        halted        <= 1'b0;
        seq_err.valid <= 1'b0;
      end
      if (flush) flush_left <= queued;
      else if (flush_go) flush_left <= flush_left - 1'b1;

      case (state)
        EX_IDLE: begin
          if (window_go) begin
            from_window <= 1'b1;
            if (|(window_owner & OWNERS)) begin
              state <= EX_REQ;
            end else begin
              window_pending <= 1'b0;
              failed         <= 1'b1;
              done_evt       <= 1'b1;
            end
          end else if (queue_go) begin
            from_window <= 1'b0;
            if (head.op == SEQ_OP_BARRIER) begin
              state           <= EX_BARRIER;
              barrier_seen    <= '0;
              tbl_barrier_req <= OWNERS;
            end else if (|(head_owner & OWNERS)) begin
              state <= EX_REQ;
            end else begin
              halted   <= 1'b1;
              seq_err  <= '{valid: 1'b1, no_owner: 1'b1, table_id: head.table_id, addr: head.addr};
              done_evt <= 1'b1;
            end
          end
        end

        EX_REQ: begin
          if (req_done) state <= EX_RSP;
        end

        // Take the answer, and stop the queue on an owner's error
        EX_RSP: begin
          if (rsp_done) begin
            state <= EX_IDLE;
            if (from_window) begin
              window_pending <= 1'b0;
              failed         <= rsp.err;
              done_evt       <= 1'b1;
              if (!window_write && !rsp.err) data <= rsp.rdata;
            end else if (rsp.err) begin
              halted   <= 1'b1;
              seq_err  <= '{valid: 1'b1, no_owner: 1'b0, table_id: head.table_id, addr: head.addr};
              done_evt <= 1'b1;
            end
          end
        end

        // Wait for every owner to answer the barrier
        EX_BARRIER: begin
          barrier_seen <= barrier_now;
          if (barrier_complete) begin
            state    <= EX_IDLE;
            barriers <= barriers + 1'b1;
            done_evt <= 1'b1;
          end
        end

        default: state <= EX_IDLE;
      endcase
    end
  end

  // Drive the selected owner
  always_comb begin
    tbl_req_valid = (state == EX_REQ) ? owner : '0;
    tbl_req = '0;
    if (from_window) begin
      tbl_req.we = window_write;
      tbl_req.table_id = table_id;
      tbl_req.addr = table_addr;
      tbl_req.wdata = data;
    end else begin
      tbl_req.we = 1'b1;
      tbl_req.table_id = head.table_id;
      tbl_req.addr = head.addr;
      tbl_req.wdata = head.data;
    end
  end

  // Assertions
  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      |(tbl_req_valid & ~tbl_req_ready) |=> $stable(
      tbl_req_valid
  ) && $stable(
      tbl_req
  ));
  a_req_only_present :
  assert property (@(posedge clk) disable iff (!rst_n) (tbl_req_valid & ~OWNERS) == '0);
  a_req_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) |tbl_req_valid |-> run);
  a_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      (tbl_rsp_valid & OWNERS) != '0 |-> state == EX_RSP && (tbl_rsp_valid & ~owner) == '0);
  a_barrier_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      (tbl_barrier_done & OWNERS) != '0 |-> state == EX_BARRIER);
  a_barrier_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == EX_BARRIER |-> (tbl_barrier_done & barrier_seen) == '0);
  a_one_owner :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot(owner));
  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !push_full && queue_ready);
  a_pop_queued :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_valid);
  a_ahead_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) ahead <= queued);
  a_command_executes_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state == EX_REQ || state == EX_RSP) && !from_window |-> head_valid && $stable(
      head
  ));

endmodule
