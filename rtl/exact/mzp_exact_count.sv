// Exact match flow counters

module mzp_exact_count #(
    parameter mzp_pkg::mzp_cfg_t CFG = mzp_pkg::MZP_CFG_DEFAULT,
    parameter int unsigned RAM_ID = mzp_pkg::RAMID_EXACT_BASE + 5,
    localparam int unsigned COUNT_PAIR_W = $bits(mzp_exact_pkg::mzp_exact_count_t),
    localparam int unsigned AW = (CFG.num_flows > 1) ? $clog2(CFG.num_flows) : 1,
    localparam int unsigned QUEUE_DEPTH = 4,
    localparam int unsigned QW = $clog2(QUEUE_DEPTH + 1)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  mzp_pkg::mzp_ram_ctl_t ram_ctl,
    output mzp_pkg::mzp_ram_err_t ram_err,
    output logic                  init_done,

    // Hits to count
    input  logic                      hit_valid,
    input  logic [            AW-1:0] hit_flow,
    input  logic [mzp_pkg::LEN_W-1:0] hit_len,
    output logic                      queue_empty,
    output logic                      queue_room,

    // Window access, which takes the pipeline in place of a queued hit
    input  logic                    win_grant,
    input  logic                    win_we,
    input  logic [          AW-1:0] win_addr,
    input  logic [COUNT_PAIR_W-1:0] win_wdata,
    output logic                    win_rsp_valid,
    output logic [COUNT_PAIR_W-1:0] win_rsp_data,
    output logic                    win_rsp_err,

    // A queued hit has been counted or dropped
    output logic retire,
    // A hit found its counter word uncorrectable and was dropped
    output logic dropped
);

  import mzp_pkg::*;
  import mzp_exact_pkg::*;

  // Sums not yet in the RAM when a later read of the same word was made
  localparam int unsigned HISTORY = 3;

  typedef struct packed {
    logic [AW-1:0]    addr;
    logic [LEN_W-1:0] len;
  } hit_t;

  typedef struct packed {
    logic                valid;
    logic                window;
    mzp_exact_count_op_e op;
    logic [AW-1:0]       addr;
    logic [LEN_W-1:0]    len;
  } op_t;

  typedef struct packed {
    logic             valid;
    logic [AW-1:0]    addr;
    mzp_exact_count_t value;
  } sum_t;

  logic [QW-1:0] queue_count;
  hit_t queue_in;
  hit_t queue_head;
  logic queue_valid;
  logic queue_pop;
  logic queue_in_ready;

  op_t issue;
  op_t read_q;
  op_t code_q;
  op_t landed_q;
  mzp_exact_count_t set_q;
  mzp_exact_count_t landed_data_q;
  logic landed_uncorr_q;
  sum_t [HISTORY-1:0] history_q;
  logic [HISTORY-1:0] forward_q;
  logic sum_valid;

  logic rd_en;
  logic [COUNT_PAIR_W-1:0] rdata;
  logic rvalid;
  logic rerr_corr;
  logic rerr_uncorr;
  logic unused_corr;

  mzp_exact_count_t base;
  logic base_bad;
  mzp_exact_count_t sum;
  logic write_back;

  // Queue hits until the pipeline takes them
  assign queue_in.addr = hit_flow;
  assign queue_in.len  = hit_len;

  mzp_fifo #(
      .T    (hit_t),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (hit_valid),
      .in_ready (queue_in_ready),
      .in_data  (queue_in),
      .out_valid(queue_valid),
      .out_ready(queue_pop),
      .out_data (queue_head),
      .count    (queue_count)
  );

  assign queue_empty = (queue_count == '0);
  assign queue_room  = (32'(queue_count) < QUEUE_DEPTH);

  // Issue a window access or the oldest hit
  assign queue_pop   = queue_valid && !win_grant;

  always_comb begin
    issue = '0;
    if (win_grant) begin
      issue.valid  = 1'b1;
      issue.window = 1'b1;
      issue.op     = win_we ? COUNT_SET : COUNT_READ;
      issue.addr   = win_addr;
    end else if (queue_valid) begin
      issue.valid = 1'b1;
      issue.op    = COUNT_ADD;
      issue.addr  = queue_head.addr;
      issue.len   = queue_head.len;
    end
  end

  // A set needs no read, because it replaces the whole word
  assign rd_en = issue.valid && (issue.op != COUNT_SET);

  mzp_ram_tp #(
      .DATA_W  (COUNT_PAIR_W),
      .DEPTH   (CFG.num_flows),
      .RAM_ID  (RAM_ID),
      .READ_REG(1'b1)
  ) u_ram (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_en      (history_q[0].valid),
      .wr_addr    (history_q[0].addr),
      .wr_data    (history_q[0].value),
      .rd_en      (rd_en),
      .rd_addr    (issue.addr),
      .rvalid     (rvalid),
      .rdata      (rdata),
      .rerr_corr  (rerr_corr),
      .rerr_uncorr(rerr_uncorr),
      .ctl        (ram_ctl),
      .err        (ram_err),
      .init_done  (init_done)
  );

  assign unused_corr = rerr_corr;

  // Follow the read through the macro and the codeword register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q          <= '0;
      code_q          <= '0;
      landed_q        <= '0;
      landed_uncorr_q <= 1'b0;
    end else begin
      read_q   <= issue;
      code_q   <= read_q;
      landed_q <= code_q;
      if (code_q.valid) landed_uncorr_q <= (code_q.op != COUNT_SET) && rerr_uncorr;
    end
  end

  // Carry the set value and land the corrected word
  always_ff @(posedge clk) begin
    if (win_grant) set_q <= mzp_exact_count_t'(win_wdata);
    if (code_q.valid) landed_data_q <= (code_q.op == COUNT_SET) ? set_q : mzp_exact_count_t'(rdata);
  end

  // Compare addresses a cycle ahead, against the sums that will be in the history when the read
  // lands, which keeps the compare off the adder's path
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forward_q <= '0;
    end else begin
      forward_q[0] <= sum_valid && (landed_q.addr == code_q.addr);
      for (int h = 1; h < HISTORY; h++) begin
        forward_q[h] <= history_q[h-1].valid && (history_q[h-1].addr == code_q.addr);
      end
    end
  end

  // Take the newest sum of the same word that the RAM did not yet hold at the read
  always_comb begin
    base = landed_data_q;
    base_bad = landed_uncorr_q;
    for (int h = HISTORY - 1; h >= 0; h--) begin
      if (forward_q[h]) begin
        base = history_q[h].value;
        base_bad = 1'b0;
      end
    end
  end

  // Add the hit, or take the set value
  always_comb begin
    sum = base;
    write_back = 1'b0;
    case (landed_q.op)
      COUNT_ADD: begin
        sum.packets = base.packets + 1'b1;
        sum.bytes   = base.bytes + COUNT_W'(landed_q.len);
        write_back  = !base_bad;
      end
      COUNT_SET: begin
        sum = landed_data_q;
        write_back = 1'b1;
      end
      default: ;
    endcase
  end

  assign sum_valid = landed_q.valid && write_back;

  // Shift the sums on their way into the RAM. history_q[0] is written this cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_q <= '0;
    end else begin
      for (int h = HISTORY - 1; h > 0; h--) history_q[h] <= history_q[h-1];
      history_q[0].valid <= sum_valid;
      history_q[0].addr  <= landed_q.addr;
      history_q[0].value <= sum;
    end
  end

  // Answer the window and report the hits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_rsp_valid <= 1'b0;
      win_rsp_data  <= '0;
      win_rsp_err   <= 1'b0;
      retire        <= 1'b0;
      dropped       <= 1'b0;
    end else begin
      win_rsp_valid <= landed_q.valid && landed_q.window;
      win_rsp_data  <= (landed_q.op == COUNT_READ && !base_bad) ? base : '0;
      win_rsp_err   <= landed_q.op == COUNT_READ && base_bad;
      retire        <= landed_q.valid && !landed_q.window;
      dropped       <= landed_q.valid && landed_q.op == COUNT_ADD && base_bad;
    end
  end

  // Assertions
  a_queue_space :
  assert property (@(posedge clk) disable iff (!rst_n) hit_valid |-> queue_in_ready);
  a_read_returns :
  assert property (@(posedge clk) disable iff (!rst_n)
      code_q.valid && code_q.op != COUNT_SET |-> rvalid);
  a_addr_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue.valid |-> (32'(issue.addr) < CFG.num_flows));
  for (genvar h = 0; h < HISTORY; h++) begin : g_assert_forward
    a_forward_same_word :
    assert property (@(posedge clk) disable iff (!rst_n)
        landed_q.valid && forward_q[h] |-> history_q[h].valid &&
        history_q[h].addr == landed_q.addr);
    a_forward_complete :
    assert property (@(posedge clk) disable iff (!rst_n)
        landed_q.valid && history_q[h].valid && history_q[h].addr == landed_q.addr |->
        forward_q[h]);
  end
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({hit_valid, win_grant}));

endmodule
