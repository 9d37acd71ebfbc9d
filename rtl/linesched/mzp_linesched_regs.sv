// Line scheduler registers and counters

module mzp_linesched_regs #(
    parameter mzp_pkg::mzp_cfg_t CFG = mzp_pkg::MZP_CFG_DEFAULT,
    localparam int unsigned NUM_PQ = CFG.num_proc_queues,
    localparam int unsigned PQ_IDX_W = (NUM_PQ > 1) ? $clog2(NUM_PQ) : 1,
    localparam int unsigned WINDOW_W = 8
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  mzp_pkg::mzp_csr_req_t csr_req,
    output mzp_pkg::mzp_csr_rsp_t csr_rsp,

    // Events of the line stream
    input logic                      line_pkt,
    input logic                      flow_pkt,
    input logic [mzp_pkg::LEN_W-1:0] line_len,
    input logic                      empty_deq,
    input logic                      turn,
    input logic                      flow_event,
    input logic                      broken_evt,
    input logic [               7:0] broken_iface,

    // Processor port
    input  logic [        31:0] proc_pkts,
    input  logic [        31:0] proc_credits,
    input  logic [        31:0] credit_events,
    input  logic [WINDOW_W-1:0] window_rdata,
    input  logic [WINDOW_W-1:0] outstanding_rdata,
    output logic [         3:0] round_shift,
    output logic                csr_credit,
    output logic                window_wr,
    output logic [PQ_IDX_W-1:0] window_queue
);

  import mzp_pkg::*;

  localparam logic [11:0] REG_LINE_PKTS = 12'h000;
  localparam logic [11:0] REG_LINE_BYTES = 12'h004;
  localparam logic [11:0] REG_PROC_PKTS = 12'h008;
  localparam logic [11:0] REG_EMPTY_DEQS = 12'h00C;
  localparam logic [11:0] REG_TURNS = 12'h010;
  localparam logic [11:0] REG_PROC_CREDITS = 12'h014;
  localparam logic [11:0] REG_CREDIT_EVENTS = 12'h018;
  localparam logic [11:0] REG_FLOW_EVENTS = 12'h01C;
  localparam logic [11:0] REG_PROC_CREDIT = 12'h024;
  localparam logic [11:0] REG_FLOW_PKTS = 12'h028;
  localparam logic [11:0] REG_LINE_ROUND = 12'h02C;
  localparam logic [11:0] REG_BROKEN_IFACES = 12'h030;
  localparam logic [11:0] REG_BROKEN_LAST = 12'h034;
  localparam logic [11:0] REG_PROC_WINDOW = 12'h800;
  localparam logic [11:0] REG_PROC_OUTSTANDING = 12'hC00;

  logic csr_hit;
  logic [11:0] csr_offset;
  logic csr_window;
  logic csr_outstanding;
  logic [31:0] csr_rdata;
  logic csr_decoded;
  logic [31:0] line_pkts;
  logic [31:0] line_bytes;
  logic [31:0] empty_deqs;
  logic [31:0] turns;
  logic [31:0] flow_events;
  logic [31:0] flow_pkts;
  logic [31:0] broken_ifaces;
  logic [7:0] broken_last;

  // Count packets, turns and events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_pkts <= '0;
      line_bytes <= '0;
      empty_deqs <= '0;
      turns <= '0;
      flow_events <= '0;
      flow_pkts <= '0;
      broken_ifaces <= '0;
      broken_last <= '0;
    end else begin
      if (line_pkt) begin
        line_pkts  <= line_pkts + 1'b1;
        line_bytes <= line_bytes + 32'(line_len);
      end
      if (flow_pkt) flow_pkts <= flow_pkts + 1'b1;
      if (empty_deq) empty_deqs <= empty_deqs + 1'b1;
      if (turn) turns <= turns + 1'b1;
      if (flow_event) flow_events <= flow_events + 1'b1;
      if (broken_evt) begin
        broken_ifaces <= broken_ifaces + 1'b1;
        broken_last   <= broken_iface;
      end
    end
  end

  // Decode the block's offsets
  assign csr_hit = csr_req.valid && (csr_req.addr[15:12] == CSR_BLK_LINESCHED);
  assign csr_offset = csr_req.addr[11:0];
  assign csr_window = (csr_offset >= REG_PROC_WINDOW) &&
      (32'(csr_offset - REG_PROC_WINDOW) < NUM_PQ * 4) && (csr_offset[1:0] == 2'b00);
  assign csr_outstanding = (csr_offset >= REG_PROC_OUTSTANDING) &&
      (32'(csr_offset - REG_PROC_OUTSTANDING) < NUM_PQ * 4) && (csr_offset[1:0] == 2'b00);
  assign window_queue = PQ_IDX_W'(csr_offset[11:2]);
  assign window_wr = csr_hit && csr_req.we && csr_window;
  assign csr_credit = csr_hit && csr_req.we && (csr_offset == REG_PROC_CREDIT);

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
      REG_PROC_CREDIT: csr_rdata = '0;
      REG_FLOW_PKTS: csr_rdata = flow_pkts;
      REG_LINE_ROUND: csr_rdata = 32'(round_shift);
      REG_BROKEN_IFACES: csr_rdata = broken_ifaces;
      REG_BROKEN_LAST: csr_rdata = 32'(broken_last);
      default: begin
        if (csr_window) csr_rdata = 32'(window_rdata);
        else if (csr_outstanding) csr_rdata = 32'(outstanding_rdata);
        else csr_decoded = 1'b0;
      end
    endcase
  end

  // Round length for quanta from the shaper rates
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) round_shift <= '0;
    else if (csr_hit && csr_req.we && csr_offset == REG_LINE_ROUND)
      round_shift <= csr_req.wdata[3:0];
  end

  // Answer one cycle after the request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_rsp <= '0;
    end else begin
      csr_rsp.ack   <= csr_hit;
      csr_rsp.err   <= csr_hit && !csr_decoded;
      csr_rsp.rdata <= (csr_hit && !csr_req.we) ? csr_rdata : '0;
    end
  end

  logic unused;
  assign unused = ^csr_req.wdata[31:4];

  // Assertions
  a_one_answer :
  assert property (@(posedge clk) disable iff (!rst_n) csr_rsp.ack |-> !csr_rsp.err || csr_rsp.rdata == '0);
  a_credit_decoded :
  assert property (@(posedge clk) disable iff (!rst_n) csr_credit |-> !window_wr);

endmodule
