// Line scheduler lengths held ahead

module mzp_linesched_lens #(
    parameter mzp_pkg::mzp_cfg_t CFG = mzp_pkg::MZP_CFG_DEFAULT,
    parameter type deq_rsp_t = mzp_pkg::mzp_deq_rsp_t,
    parameter type qevent_t = mzp_pkg::mzp_qevent_t,
    parameter int unsigned RAM_ID = mzp_pkg::RAMID_LINESCHED_EXT_BASE,
    localparam int unsigned NUM_FLOWS = CFG.num_flows,
    localparam int unsigned FLOW_IDX_W = $clog2(NUM_FLOWS),
    localparam int unsigned CL_W = $clog2(CFG.num_flows + CFG.num_if)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  mzp_pkg::mzp_ram_ctl_t ram_ctl,
    output mzp_pkg::mzp_ram_err_t ram_err,
    output logic                  init_done,

    // Responses and events of reserved-flow queues
    input logic     rsp_valid,
    input deq_rsp_t rsp,
    input logic     evt_valid,
    input qevent_t  evt,

    // Pop or activation of the calendar, which waits for a cycle without the others
    input  logic            cal_req,
    input  logic            cal_peek,
    input  logic [CL_W-1:0] cal_flow,
    output logic            cal_grant,

    // A result of the next cycle can ask for a calendar command
    output logic may_push,

    // Result of every operation, a cycle after it, from the word as it was before
    output logic                                             res_valid,
    output mzp_linesched_pkg::lens_op_e                      res_op,
    output logic                        [    FLOW_IDX_W-1:0] res_flow,
    output logic                        [mzp_pkg::LEN_W-1:0] res_len,
    output logic                        [               1:0] res_count,
    output logic                        [mzp_pkg::LEN_W-1:0] res_head_len,
    output logic                        [mzp_pkg::LEN_W-1:0] res_next_len,
    output logic                        [mzp_pkg::LEN_W-1:0] res_third_len,
    output logic                                             res_waiting,
    output logic                                             res_stale,
    output logic                                             res_uncorr
);

  import mzp_pkg::*;
  import mzp_linesched_pkg::*;

  // A flow waits out of the calendar for the length of its next packet while its count is zero.
  // A word cleared or set anew since the last pop or read of the calendar is stale, so the next
  // tag that the flow's entry carries may come from lengths that are gone.
  typedef struct packed {
    logic stale;
    logic waiting;
    logic [1:0] count;
    logic [LEN_AHEAD-1:0][LEN_W-1:0] len;
  } lens_word_t;

  logic op_valid;
  lens_op_e op;
  logic [FLOW_IDX_W-1:0] op_flow;
  logic [LEN_W-1:0] op_len;
  logic op_q;
  lens_op_e op_kind_q;
  logic [FLOW_IDX_W-1:0] flow_q;
  logic [LEN_W-1:0] len_q;
  lens_word_t rdata;
  lens_word_t word;
  lens_word_t wdata;
  logic forward;
  logic wr_q;
  logic [FLOW_IDX_W-1:0] wr_flow_q;
  lens_word_t wr_data_q;
  logic rd_uncorr;
  logic unused_rvalid;
  logic unused_corr;

  // Take responses first, then events, then the calendar
  always_comb begin
    op_valid = 1'b0;
    op = LENS_APPEND;
    op_flow = FLOW_IDX_W'(rsp.qid.index);
    op_len = rsp.ahead_len;
    if (rsp_valid && 32'(rsp.qid.index) < NUM_FLOWS) begin
      if (!rsp.next_valid) begin
        op_valid = 1'b1;
        op = LENS_CLEAR;
      end else if (rsp.ahead_valid) begin
        op_valid = 1'b1;
      end
    end else if (evt_valid && 32'(evt.qid.index) < NUM_FLOWS) begin
      op_valid = 1'b1;
      op_flow  = FLOW_IDX_W'(evt.qid.index);
      if (!evt.nonempty) begin
        op = LENS_CLEAR;
      end else if (evt.join_valid) begin
        op_len = evt.join_len;
      end else begin
        op = LENS_SET;
        op_len = evt.head_len;
      end
    end else if (cal_req) begin
      op_valid = 1'b1;
      op = cal_peek ? LENS_PEEK : LENS_POP;
      op_flow = FLOW_IDX_W'(cal_flow);
    end
  end
  assign cal_grant = cal_req && op_valid && (op == LENS_POP || op == LENS_PEEK);

  // Read the flow's word, modify it in the next cycle and write it in the cycle after, which keeps
  // the decoder and the encoder out of one cycle. The word of the operation just before is
  // forwarded from its register, and the wrapper forwards the one written in the cycle of a read.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      may_push <= 1'b0;
      op_q <= 1'b0;
      op_kind_q <= LENS_APPEND;
      flow_q <= '0;
      len_q <= '0;
    end else begin
      may_push <= op_valid && (op == LENS_APPEND || op == LENS_CLEAR || op == LENS_SET);
      op_q <= op_valid;
      if (op_valid) begin
        op_kind_q <= op;
        flow_q <= op_flow;
        len_q <= op_len;
      end
    end
  end

  // Take an uncorrectable word as empty
  assign forward = wr_q && (wr_flow_q == flow_q);
  always_comb begin
    word = rd_uncorr ? '0 : rdata;
    if (forward) word = wr_data_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_q <= 1'b0;
      wr_flow_q <= '0;
      wr_data_q <= '0;
    end else begin
      wr_q <= op_q;
      if (op_q) begin
        wr_flow_q <= flow_q;
        wr_data_q <= wdata;
      end
    end
  end

  // Apply the operation
  always_comb begin
    wdata = word;
    case (op_kind_q)
      LENS_APPEND: begin
        if (word.count < 2'(LEN_AHEAD)) begin
          wdata.len[word.count] = len_q;
          wdata.count = word.count + 1'b1;
        end
        wdata.waiting = 1'b0;
      end
      LENS_POP: begin
        for (int i = 0; i < LEN_AHEAD - 1; i++) wdata.len[i] = word.len[i+1];
        wdata.len[LEN_AHEAD-1] = '0;
        wdata.count = (word.count != '0) ? word.count - 1'b1 : '0;
        wdata.waiting = (word.count == 2'd1);
        wdata.stale = 1'b0;
      end
      LENS_SET: begin
        wdata = '0;
        wdata.len[0] = len_q;
        wdata.count = 2'd1;
        wdata.stale = 1'b1;
      end
      LENS_CLEAR: begin
        wdata = '0;
        wdata.stale = 1'b1;
      end
      default: wdata.stale = 1'b0;
    endcase
  end

  assign res_valid = op_q;
  assign res_op = op_kind_q;
  assign res_flow = flow_q;
  assign res_len = len_q;
  assign res_count = word.count;
  assign res_head_len = word.len[0];
  assign res_next_len = word.len[1];
  assign res_third_len = word.len[2];
  assign res_waiting = word.waiting;
  assign res_stale = word.stale;
  assign res_uncorr = op_q && rd_uncorr && !forward;

  mzp_ram_tp #(
      .DATA_W($bits(lens_word_t)),
      .DEPTH (NUM_FLOWS),
      .RAM_ID(RAM_ID)
  ) u_lens (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_en      (wr_q),
      .wr_addr    (wr_flow_q),
      .wr_data    (wr_data_q),
      .rd_en      (op_valid),
      .rd_addr    (op_flow),
      .rvalid     (unused_rvalid),
      .rdata      (rdata),
      .rerr_corr  (unused_corr),
      .rerr_uncorr(rd_uncorr),
      .ctl        (ram_ctl),
      .err        (ram_err),
      .init_done  (init_done)
  );

  logic unused;
  assign unused = ^{unused_rvalid, unused_corr, rsp, evt, cal_flow};

  // Assertions
  a_append_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_q && op_kind_q == LENS_APPEND |-> word.count < 2'(LEN_AHEAD));
  a_waiting_empty :
  assert property (@(posedge clk) disable iff (!rst_n) op_q && word.waiting |-> word.count == '0);

endmodule
