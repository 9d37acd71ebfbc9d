// Exact match entry bank

module mzp_exact_bank #(
    parameter mzp_pkg::mzp_cfg_t CFG = mzp_pkg::MZP_CFG_DEFAULT,
    parameter int unsigned RAM_ID = mzp_pkg::RAMID_EXACT_BASE + 1,
    localparam int unsigned SLOTS = mzp_exact_pkg::SLOTS,
    localparam int unsigned SLOT_W = mzp_exact_pkg::SLOT_W,
    localparam int unsigned HOP_W = mzp_exact_pkg::HOP_W,
    localparam int unsigned ENTRY_W = $bits(mzp_exact_pkg::mzp_exact_entry_t),
    localparam int unsigned DEPTH = CFG.num_flows / mzp_exact_pkg::NUM_BANKS,
    localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  mzp_pkg::mzp_ram_ctl_t ram_ctl,
    output mzp_pkg::mzp_ram_err_t ram_err,
    output logic                  init_done,

    // Walk read
    input logic                       rd_valid,
    input logic [         SLOT_W-1:0] rd_slot,
    input logic [mzp_pkg::FLOW_W-1:0] rd_ptr,
    input logic [          HOP_W-1:0] rd_hops,

    // Keys of the walks, by slot
    input mzp_exact_pkg::mzp_exact_match_t [SLOTS-1:0] slot_match,

    // Window access, granted only in a cycle without a walk read
    input  logic               win_grant,
    input  logic               win_we,
    input  logic [     AW-1:0] win_addr,
    input  logic [ENTRY_W-1:0] win_wdata,
    output logic [ENTRY_W-1:0] win_rdata,
    output logic               win_uncorr,

    // Outcome of the entry read
    output logic                                                 step_valid,
    output logic                           [         SLOT_W-1:0] step_slot,
    output mzp_exact_pkg::mzp_exact_step_e                       step_kind,
    output logic                           [mzp_pkg::FLOW_W-1:0] step_ptr,
    output logic                           [          HOP_W-1:0] step_hops,
    output mzp_pkg::mzp_action_t                                 step_action
);

  import mzp_pkg::*;
  import mzp_exact_pkg::*;

  typedef struct packed {
    logic              valid;
    logic [SLOT_W-1:0] slot;
    logic [FLOW_W-1:0] ptr;
    logic [HOP_W-1:0]  hops;
  } read_t;

  typedef struct packed {
    logic              valid;
    logic [SLOT_W-1:0] slot;
    logic [FLOW_W-1:0] ptr;
    logic [HOP_W-1:0]  hops;
    mzp_exact_entry_t  word;
    logic              uncorr;
    mzp_exact_match_t  match;
  } landed_t;

  read_t read_q;
  read_t code_q;
  landed_t landed_q;
  logic ram_req;
  logic [AW-1:0] ram_addr;
  logic [ENTRY_W-1:0] rdata;
  logic rvalid;
  logic rerr_corr;
  logic rerr_uncorr;
  logic key_equal;
  logic [HOP_W-1:0] hops_now;
  logic next_bad;
  logic unused_corr;

  assign ram_req  = rd_valid || win_grant;
  assign ram_addr = win_grant ? win_addr : AW'(rd_ptr >> BANK_SEL_W);

  mzp_ram_sp #(
      .DATA_W  (ENTRY_W),
      .DEPTH   (DEPTH),
      .RAM_ID  (RAM_ID),
      .READ_REG(1'b1)
  ) u_ram (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (ram_req),
      .we         (win_grant && win_we),
      .addr       (ram_addr),
      .wdata      (win_wdata),
      .rvalid     (rvalid),
      .rdata      (rdata),
      .rerr_corr  (rerr_corr),
      .rerr_uncorr(rerr_uncorr),
      .ctl        (ram_ctl),
      .err        (ram_err),
      .init_done  (init_done)
  );

  // Corrected words need no action here, the wrapper reports them on ram_err
  assign unused_corr = rerr_corr;

  assign win_rdata   = rdata;
  assign win_uncorr  = rerr_uncorr;

  // Follow the read through the macro and the codeword register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= '0;
      code_q <= '0;
    end else begin
      read_q.valid <= rd_valid;
      if (rd_valid) begin
        read_q.slot <= rd_slot;
        read_q.ptr  <= rd_ptr;
        read_q.hops <= rd_hops;
      end
      code_q.valid <= read_q.valid;
      if (read_q.valid) begin
        code_q.slot <= read_q.slot;
        code_q.ptr  <= read_q.ptr;
        code_q.hops <= read_q.hops;
      end
    end
  end

  // Register the corrected word and the walk's key before the compare
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      landed_q <= '0;
    end else begin
      landed_q.valid <= code_q.valid;
      if (code_q.valid) begin
        landed_q.slot   <= code_q.slot;
        landed_q.ptr    <= code_q.ptr;
        landed_q.hops   <= code_q.hops;
        landed_q.word   <= mzp_exact_entry_t'(rdata);
        landed_q.uncorr <= rerr_uncorr;
        landed_q.match  <= slot_match[code_q.slot];
      end
    end
  end

  // Compare the key and pick the walk's next step
  assign key_equal = (landed_q.word.key == landed_q.match.key) &&
      (landed_q.word.egress == landed_q.match.egress);
  assign hops_now = landed_q.hops + 1'b1;
  assign next_bad = 32'(landed_q.word.next) >= CFG.num_flows;

  always_comb begin
    step_kind = STEP_MISS;
    if (landed_q.uncorr) begin
      step_kind = STEP_ERR;
    end else if (key_equal) begin
      step_kind = STEP_HIT;
    end else if (!landed_q.word.next_valid) begin
      step_kind = STEP_MISS;
    end else if (32'(hops_now) >= WALK_LIMIT) begin
      step_kind = STEP_LIMIT;
    end else if (next_bad) begin
      step_kind = STEP_ERR;
    end else begin
      step_kind = STEP_NEXT;
    end
  end

  assign step_valid = landed_q.valid;
  assign step_slot = landed_q.slot;
  assign step_ptr = (step_kind == STEP_NEXT) ? landed_q.word.next : landed_q.ptr;
  assign step_hops = hops_now;
  assign step_action = landed_q.word.action;

  // Assertions
  a_read_or_window :
  assert property (@(posedge clk) disable iff (!rst_n) !(rd_valid && win_grant));
  a_read_returns :
  assert property (@(posedge clk) disable iff (!rst_n) code_q.valid |-> rvalid);
  a_ptr_in_table :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> (32'(rd_ptr) < CFG.num_flows));
  a_hops_range :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> (32'(rd_hops) < WALK_LIMIT));
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({rd_valid, win_grant}));

endmodule
