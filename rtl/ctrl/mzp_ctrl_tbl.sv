// Indirect table window

module mzp_ctrl_tbl #(
    parameter type csr_req_t = mzp_pkg::mzp_csr_req_t,
    parameter type tbl_req_t = mzp_pkg::mzp_tbl_req_t,
    parameter type tbl_rsp_t = mzp_pkg::mzp_tbl_rsp_t,
    parameter logic [mzp_pkg::NUM_TBL_OWN-1:0] OWNERS = '0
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

    output logic done_evt
);

  import mzp_pkg::*;

  localparam int unsigned OFFSET_W = 12;
  localparam int unsigned WORDS = TBL_DATA_W / CSR_DATA_W;

  // Register offsets
  localparam logic [OFFSET_W-1:0] REG_TBL_ID = 12'h100;
  localparam logic [OFFSET_W-1:0] REG_TBL_ADDR = 12'h104;
  localparam logic [OFFSET_W-1:0] REG_TBL_CMD = 12'h108;
  localparam logic [OFFSET_W-1:0] REG_TBL_STATUS = 12'h10C;
  localparam logic [OFFSET_W-1:0] REG_TBL_DATA = 12'h140;
  localparam logic [OFFSET_W-1:0] REG_TBL_DATA_END = 12'h140 + 12'(WORDS * 4);

  typedef enum logic [1:0] {
    TBL_IDLE,
    TBL_HOLD,
    TBL_REQ,
    TBL_RSP
  } tbl_state_e;

  tbl_state_e state;
  logic [TBL_ID_W-1:0] table_id;
  logic [TBL_ADDR_W-1:0] table_addr;
  logic [WORDS-1:0][CSR_DATA_W-1:0] data;
  logic op_write;
  logic failed;

  logic [OFFSET_W-1:0] offset;
  logic busy;
  logic write;
  logic data_hit;
  logic [$clog2(WORDS)-1:0] data_index;
  logic [NUM_TBL_OWN-1:0] owner;
  logic owner_present;
  logic req_done;
  logic rsp_done;
  tbl_rsp_t rsp;

  assign offset = {csr_req.addr[OFFSET_W-1:2], 2'b00};
  assign busy = (state != TBL_IDLE);
  assign data_hit = (offset >= REG_TBL_DATA) && (offset < REG_TBL_DATA_END);
  assign data_index = $clog2(WORDS)'((offset - REG_TBL_DATA) >> 2);

  // Map table identifier ranges to their owners
  always_comb begin
    owner = '0;
    if (table_id >= TBL_FABSCHED_BASE) begin
      owner[TBL_OWN_FABSCHED] = 1'b1;
    end else if (table_id >= TBL_SCHED_BASE) begin
      owner[TBL_OWN_SCHED] = 1'b1;
    end else if (table_id >= TBL_RESOLVE_BASE) begin
      owner[TBL_OWN_RESOLVE] = 1'b1;
    end else if (table_id >= TBL_GFILTER_BASE) begin
      owner[TBL_OWN_GFILTER] = 1'b1;
    end else if (table_id >= TBL_EXACT_BASE) begin
      owner[TBL_OWN_EXACT] = 1'b1;
    end else if (table_id >= TBL_QM_QCFG) begin
      owner[TBL_OWN_QM] = 1'b1;
    end else begin
      owner[TBL_OWN_ROUTE] = 1'b1;
    end
  end

  assign owner_present = |(owner & OWNERS);

  // Decode and read, refusing window writes while an access is busy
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
        REG_TBL_STATUS: csr_rdata = {30'd0, failed, busy};
        default: csr_hit = 1'b0;
      endcase
    end
    if (csr_hit && csr_req.we && busy && offset != REG_TBL_STATUS) csr_err = 1'b1;
  end

  assign write = csr_req.valid && csr_req.we && !csr_err;

  // Take the handshakes of the selected owner
  always_comb begin
    rsp = '0;
    for (int unsigned i = 0; i < NUM_TBL_OWN; i++) begin
      if (owner[i]) rsp = tbl_rsp[i];
    end
  end

  assign req_done = (state == TBL_REQ) && |(tbl_req_ready & owner);
  assign rsp_done = (state == TBL_RSP) && |(tbl_rsp_valid & owner);

  // Hold the window registers and run one access
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state      <= TBL_IDLE;
      table_id   <= '0;
      table_addr <= '0;
      data       <= '0;
      op_write   <= 1'b0;
      failed     <= 1'b0;
      done_evt   <= 1'b0;
    end else begin
      done_evt <= 1'b0;
      if (write) begin
        if (data_hit) data[data_index] <= csr_req.wdata;
        if (offset == REG_TBL_ID) table_id <= csr_req.wdata[TBL_ID_W-1:0];
        if (offset == REG_TBL_ADDR) table_addr <= csr_req.wdata[TBL_ADDR_W-1:0];
      end
      case (state)
        TBL_IDLE: begin
          if (write && offset == REG_TBL_CMD) begin
            state    <= TBL_HOLD;
            op_write <= csr_req.wdata[0];
            failed   <= 1'b0;
          end
        end

        // Wait for initialization, then fail an identifier that no owner holds
        TBL_HOLD: begin
          if (run) begin
            if (owner_present) begin
              state <= TBL_REQ;
            end else begin
              state    <= TBL_IDLE;
              failed   <= 1'b1;
              done_evt <= 1'b1;
            end
          end
        end

        TBL_REQ: begin
          if (req_done) state <= TBL_RSP;
        end

        TBL_RSP: begin
          if (rsp_done) begin
            state    <= TBL_IDLE;
            failed   <= rsp.err;
            done_evt <= 1'b1;
            if (!op_write && !rsp.err) data <= rsp.rdata;
          end
        end

        default: state <= TBL_IDLE;
      endcase
    end
  end

  // Drive the selected owner
  always_comb begin
    tbl_req_valid = (state == TBL_REQ) ? owner : '0;
    tbl_req = '0;
    tbl_req.we = op_write;
    tbl_req.table_id = table_id;
    tbl_req.addr = table_addr;
    tbl_req.wdata = data;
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
      (tbl_rsp_valid & OWNERS) != '0 |-> state == TBL_RSP && (tbl_rsp_valid & ~owner) == '0);
  a_one_owner :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot(owner));

endmodule
