// Route lookup

module mzp_route #(
    parameter mzp_pkg::mzp_cfg_t CFG = mzp_pkg::MZP_CFG_DEFAULT,
    parameter type req_t = mzp_pkg::mzp_route_req_t,
    parameter type rsp_t = mzp_pkg::mzp_route_rsp_t,
    parameter type result_t = mzp_pkg::mzp_route_result_t,
    parameter type tbl_req_t = mzp_pkg::mzp_tbl_req_t,
    parameter type tbl_rsp_t = mzp_pkg::mzp_tbl_rsp_t,
    parameter int unsigned RAM_ID_BASE = mzp_pkg::RAMID_ROUTE_BASE,
    localparam int unsigned NUM_RAMS = 9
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
    input  logic     tbl_req_valid,
    output logic     tbl_req_ready,
    input  tbl_req_t tbl_req,
    output logic     tbl_rsp_valid,
    output tbl_rsp_t tbl_rsp,

    // Barrier of the table-update sequencer
    input  logic tbl_barrier_req,
    output logic tbl_barrier_done,

    // Lookups
    input  logic req_valid,
    output logic req_ready,
    input  req_t req,
    output logic rsp_valid,
    input  logic rsp_ready,
    output rsp_t rsp
);

  import mzp_pkg::*;

  localparam int unsigned NUM_BANKS = 6;
  localparam int unsigned WALKS = 24;
  localparam int unsigned WALK_W = 5;
  localparam int unsigned ROOT_BITS = CFG.route_root_bits;
  localparam int unsigned ROOT_WORDS = 1 << ROOT_BITS;
  localparam int unsigned ROOT_AW = ROOT_BITS;
  localparam int unsigned KEY_W = 128 - ROOT_BITS;
  localparam int unsigned PTR_W = 16;
  localparam int unsigned ROOT_W = 2 * PTR_W + 2;
  localparam int unsigned NODE_W = 64;
  localparam int unsigned NODE_WORDS = CFG.route_node_words;
  localparam int unsigned NODE_AW = (NODE_WORDS > 1) ? $clog2(NODE_WORDS) : 1;
  localparam int unsigned RESULT_WORDS = CFG.route_node_words;
  localparam int unsigned RESULT_AW = (RESULT_WORDS > 1) ? $clog2(RESULT_WORDS) : 1;
  localparam int unsigned RESULT_W = $bits(result_t);
  localparam int unsigned ENTRY_DEPTH = 6;
  localparam int unsigned RSP_DEPTH = 6;
  localparam int unsigned WAIT_LIMIT = 7;

  // RAM order in ram_err and RAM identifiers
  localparam int unsigned RAM_ROOT4 = 0;
  localparam int unsigned RAM_ROOT6 = 1;
  localparam int unsigned RAM_BANK0 = 2;
  localparam int unsigned RAM_RESULT = 8;

  typedef enum logic [3:0] {
    TGT_ROOT4  = 4'd0,
    TGT_ROOT6  = 4'd1,
    TGT_BANK0  = 4'd2,
    TGT_BANK1  = 4'd3,
    TGT_BANK2  = 4'd4,
    TGT_BANK3  = 4'd5,
    TGT_BANK4  = 4'd6,
    TGT_BANK5  = 4'd7,
    TGT_RESULT = 4'd8,
    TGT_NONE   = 4'd15
  } target_e;

  typedef struct packed {
    logic             result_valid;
    logic [PTR_W-1:0] result;
    logic             child_valid;
    logic [PTR_W-1:0] child;
  } root_word_t;

  typedef struct packed {
    logic [WALK_W-1:0] id;
    logic              v6;
    logic [KEY_W-1:0]  key;
    logic [PTR_W-1:0]  child;
    logic              best_valid;
    logic [PTR_W-1:0]  best;
  } entry_t;

  typedef struct packed {
    logic              valid;
    logic [WALK_W-1:0] id;
    logic              v6;
    logic [KEY_W-1:0]  key;
  } root_walk_t;

  typedef struct packed {
    logic              valid;
    logic [WALK_W-1:0] id;
    logic              v6;
    logic [KEY_W-1:0]  key;
    root_word_t        word;
    logic              uncorr;
  } root_data_t;

  typedef struct packed {
    logic                  valid;
    logic                  we;
    target_e               target;
    logic [TBL_ADDR_W-1:0] addr;
    logic [NODE_W-1:0]     wdata;
    logic [2:0]            wait_count;
  } window_t;

  // Walk slots
  logic [WALKS-1:0] busy_q;
  logic [WALKS-1:0] alloc;
  logic [WALKS-1:0] release_walk;
  logic [WALK_W-1:0] free_id;
  logic free_any;
  logic accept;
  logic req_ready_base;

  // Root stage
  logic root_init_done4;
  logic root_init_done6;
  logic result_init_done;
  logic ring_init_done;
  logic root_req4;
  logic root_req6;
  logic [ROOT_AW-1:0] root_addr4;
  logic [ROOT_AW-1:0] root_addr6;
  logic [ROOT_W-1:0] root_rdata4;
  logic [ROOT_W-1:0] root_rdata6;
  logic root_rvalid4;
  logic root_rvalid6;
  logic root_corr4;
  logic root_corr6;
  logic root_uncorr4;
  logic root_uncorr6;
  root_walk_t root_q;
  root_walk_t root_code_q;
  root_data_t root_data_q;
  logic root_corr;
  root_word_t root_word;
  logic root_uncorr;
  logic root_leave;
  logic root_bad;

  // Entry queue
  entry_t entry_in;
  entry_t entry_head;
  logic entry_push;
  logic entry_valid;
  logic entry_ready;
  logic entry_in_ready;
  logic [$clog2(ENTRY_DEPTH+1)-1:0] entry_count;

  // Rotation
  logic [NUM_BANKS-1:0] bank_idle;
  logic [NUM_BANKS-1:0] bank_grant;
  logic [NUM_BANKS-1:0][NODE_W-1:0] bank_rdata;
  logic [NUM_BANKS-1:0] bank_uncorr;
  logic [NUM_BANKS-1:0] leave_valid;
  logic [NUM_BANKS-1:0][WALK_W-1:0] leave_id;
  logic [NUM_BANKS-1:0] leave_hit;
  logic [NUM_BANKS-1:0][PTR_W-1:0] leave_best;
  logic [NUM_BANKS-1:0] leave_err;
  logic [NUM_BANKS-1:0] node_corr;
  logic [4:0] occupied;

  // Result stage
  logic pick_waiting;
  result_t result_rdata;
  logic result_uncorr;
  logic result_corr_walk;
  logic lookup_done;
  logic lookup_hit;
  logic lookup_err;

  // Window
  window_t window_q;
  window_t window_in;
  logic window_force;
  logic window_grant;
  logic window_grant_root4;
  logic window_grant_root6;
  logic window_grant_result;
  logic window_rd_q;
  logic window_done_q;
  logic window_rd_code_q;
  logic window_done_code_q;
  target_e window_target_code_q;
  tbl_rsp_t window_rsp;
  target_e window_target_q;
  logic [NODE_W-1:0] window_rdata;
  logic window_uncorr;

  // Barrier
  logic barrier_pending;
  logic [WALKS-1:0] barrier_mask;
  logic [WALKS-1:0] barrier_left;

  assign init_done = root_init_done4 && root_init_done6 && result_init_done && ring_init_done;

  // Find a free walk slot
  always_comb begin
    free_any = 1'b0;
    free_id  = '0;
    for (int i = WALKS - 1; i >= 0; i--) begin
      if (!busy_q[i]) begin
        free_any = 1'b1;
        free_id  = WALK_W'(i);
      end
    end
  end

  // Accept a lookup when a slot, a root read and entry space are certain
  assign req_ready_base = run && init_done && free_any &&
      ((32'(entry_count) + 32'(root_q.valid) + 32'(root_code_q.valid) +
      32'(root_data_q.valid)) < ENTRY_DEPTH);
  assign req_ready = req_ready_base && !(window_force &&
      (window_q.target == TGT_ROOT4 || window_q.target == TGT_ROOT6));
  assign accept = req_valid && req_ready;
  assign alloc = accept ? (WALKS'(1) << free_id) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= '0;
    end else begin
      busy_q <= (busy_q | alloc) & ~release_walk;
    end
  end

  // Read the direct root of the address family
  assign root_req4  = (accept && !req.v6) || window_grant_root4;
  assign root_req6  = (accept && req.v6) || window_grant_root6;
  assign root_addr4 = window_grant_root4 ? ROOT_AW'(window_q.addr) : req.addr[127-:ROOT_BITS];
  assign root_addr6 = window_grant_root6 ? ROOT_AW'(window_q.addr) : req.addr[127-:ROOT_BITS];

  mzp_ram_sp #(
      .DATA_W  (ROOT_W),
      .DEPTH   (ROOT_WORDS),
      .RAM_ID  (RAM_ID_BASE + RAM_ROOT4),
      .READ_REG(1'b1)
  ) u_root4 (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (root_req4),
      .we         (window_grant_root4 && window_q.we),
      .addr       (root_addr4),
      .wdata      (window_q.wdata[ROOT_W-1:0]),
      .rvalid     (root_rvalid4),
      .rdata      (root_rdata4),
      .rerr_corr  (root_corr4),
      .rerr_uncorr(root_uncorr4),
      .ctl        (ram_ctl),
      .err        (ram_err[RAM_ROOT4]),
      .init_done  (root_init_done4)
  );

  mzp_ram_sp #(
      .DATA_W  (ROOT_W),
      .DEPTH   (ROOT_WORDS),
      .RAM_ID  (RAM_ID_BASE + RAM_ROOT6),
      .READ_REG(1'b1)
  ) u_root6 (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (root_req6),
      .we         (window_grant_root6 && window_q.we),
      .addr       (root_addr6),
      .wdata      (window_q.wdata[ROOT_W-1:0]),
      .rvalid     (root_rvalid6),
      .rdata      (root_rdata6),
      .rerr_corr  (root_corr6),
      .rerr_uncorr(root_uncorr6),
      .ctl        (ram_ctl),
      .err        (ram_err[RAM_ROOT6]),
      .init_done  (root_init_done6)
  );

  // Follow the root read through the macro and the codeword register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      root_q      <= '0;
      root_code_q <= '0;
    end else begin
      root_q.valid <= accept;
      if (accept) begin
        root_q.id  <= free_id;
        root_q.v6  <= req.v6;
        root_q.key <= req.addr[KEY_W-1:0];
      end
      root_code_q.valid <= root_q.valid;
      if (root_q.valid) begin
        root_code_q.id  <= root_q.id;
        root_code_q.v6  <= root_q.v6;
        root_code_q.key <= root_q.key;
      end
    end
  end

  // Register the decoded root word before it is used
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      root_data_q <= '0;
    end else begin
      root_data_q.valid <= root_code_q.valid;
      if (root_code_q.valid) begin
        root_data_q.id <= root_code_q.id;
        root_data_q.v6 <= root_code_q.v6;
        root_data_q.key <= root_code_q.key;
        root_data_q.word <= root_code_q.v6 ? root_word_t'(root_rdata6) : root_word_t'(root_rdata4);
        root_data_q.uncorr <= root_code_q.v6 ? root_uncorr6 : root_uncorr4;
      end
    end
  end

  assign root_corr = root_code_q.valid && (root_code_q.v6 ? root_corr6 : root_corr4);

  // Send the walk into the rotation or straight to the result
  assign root_word = root_data_q.word;
  assign root_uncorr = root_data_q.uncorr;
  assign root_bad = root_word.child_valid && (32'(root_word.child) >= NODE_WORDS);
  assign entry_push = root_data_q.valid && !root_uncorr && !root_bad && root_word.child_valid;
  assign root_leave = root_data_q.valid && !entry_push;

  always_comb begin
    entry_in.id = root_data_q.id;
    entry_in.v6 = root_data_q.v6;
    entry_in.key = root_data_q.key;
    entry_in.child = root_word.child;
    entry_in.best_valid = root_word.result_valid;
    entry_in.best = root_word.result;
  end

  mzp_fifo #(
      .T    (entry_t),
      .DEPTH(ENTRY_DEPTH)
  ) u_entry (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (entry_push),
      .in_ready (entry_in_ready),
      .in_data  (entry_in),
      .out_valid(entry_valid),
      .out_ready(entry_ready),
      .out_data (entry_head),
      .count    (entry_count)
  );

  mzp_route_ring #(
      .CFG        (CFG),
      .RAM_ID_BASE(RAM_ID_BASE),
      .WALK_W     (WALK_W)
  ) u_ring (
      .clk             (clk),
      .rst_n           (rst_n),
      .ram_ctl         (ram_ctl),
      .ram_err         (ram_err[RAM_BANK0+:NUM_BANKS]),
      .init_done       (ring_init_done),
      .enter_valid     (entry_valid),
      .enter_ready     (entry_ready),
      .enter_id        (entry_head.id),
      .enter_v6        (entry_head.v6),
      .enter_key       (entry_head.key),
      .enter_child     (entry_head.child),
      .enter_best_valid(entry_head.best_valid),
      .enter_best      (entry_head.best),
      .bank_idle       (bank_idle),
      .win_grant       (bank_grant),
      .win_we          (window_q.we),
      .win_addr        (NODE_AW'(window_q.addr)),
      .win_wdata       (window_q.wdata),
      .bank_rdata      (bank_rdata),
      .bank_uncorr     (bank_uncorr),
      .leave_valid     (leave_valid),
      .leave_id        (leave_id),
      .leave_hit       (leave_hit),
      .leave_best      (leave_best),
      .leave_err       (leave_err),
      .corrected       (node_corr),
      .occupied        (occupied)
  );

  // Park finished walks and read their results
  mzp_route_result #(
      .CFG      (CFG),
      .rsp_t    (rsp_t),
      .result_t (result_t),
      .RAM_ID   (RAM_ID_BASE + RAM_RESULT),
      .WALKS    (WALKS),
      .WALK_W   (WALK_W),
      .PTR_W    (PTR_W),
      .NUM_BANKS(NUM_BANKS),
      .RSP_DEPTH(RSP_DEPTH)
  ) u_result (
      .clk         (clk),
      .rst_n       (rst_n),
      .ram_ctl     (ram_ctl),
      .ram_err     (ram_err[RAM_RESULT]),
      .init_done   (result_init_done),
      .alloc_valid (accept),
      .alloc_id    (free_id),
      .alloc_tag   (req.tag),
      .root_leave  (root_leave),
      .root_id     (root_data_q.id),
      .root_hit    (root_word.result_valid && !root_uncorr && !root_bad),
      .root_err    (root_uncorr || root_bad),
      .root_best   (root_word.result),
      .leave_valid (leave_valid),
      .leave_id    (leave_id),
      .leave_hit   (leave_hit),
      .leave_best  (leave_best),
      .leave_err   (leave_err),
      .pick_waiting(pick_waiting),
      .win_grant   (window_grant_result),
      .win_we      (window_q.we),
      .win_addr    (RESULT_AW'(window_q.addr)),
      .win_wdata   (window_q.wdata[RESULT_W-1:0]),
      .ram_rdata   (result_rdata),
      .ram_uncorr  (result_uncorr),
      .release_walk(release_walk),
      .lookup_done (lookup_done),
      .lookup_hit  (lookup_hit),
      .lookup_err  (lookup_err),
      .corrected   (result_corr_walk),
      .rsp_valid   (rsp_valid),
      .rsp_ready   (rsp_ready),
      .rsp         (rsp)
  );

  // Decode a window access
  always_comb begin
    window_in = '0;
    window_in.valid = 1'b1;
    window_in.we = tbl_req.we;
    window_in.addr = tbl_req.addr;
    window_in.wdata = tbl_req.wdata[NODE_W-1:0];
    window_in.target = TGT_NONE;
    if (tbl_req.table_id == TBL_ROUTE_ROOT4 && 32'(tbl_req.addr) < ROOT_WORDS) begin
      window_in.target = TGT_ROOT4;
    end else if (tbl_req.table_id == TBL_ROUTE_ROOT6 && 32'(tbl_req.addr) < ROOT_WORDS) begin
      window_in.target = TGT_ROOT6;
    end else if (tbl_req.table_id >= TBL_ROUTE_BANK0 &&
                 tbl_req.table_id < TBL_ROUTE_BANK0 + TBL_ID_W'(NUM_BANKS) &&
                 32'(tbl_req.addr) < NODE_WORDS) begin
      window_in.target = target_e'(4'(tbl_req.table_id - TBL_ROUTE_BANK0) + TGT_BANK0);
    end else if (tbl_req.table_id == TBL_ROUTE_RESULT && 32'(tbl_req.addr) < RESULT_WORDS) begin
      window_in.target = TGT_RESULT;
    end
  end

  // Give the window an idle cycle, or a root or result cycle after seven cycles of waiting.
  // Node banks need no force, because the rotation leaves each of them idle once in six cycles.
  assign window_force = window_q.valid && (window_q.wait_count == 3'(WAIT_LIMIT));

  always_comb begin
    window_grant_root4 = 1'b0;
    window_grant_root6 = 1'b0;
    window_grant_result = 1'b0;
    bank_grant = '0;
    window_grant = 1'b0;
    if (window_q.valid) begin
      case (window_q.target)
        TGT_ROOT4: begin
          window_grant_root4 = window_force || !(req_valid && !req.v6 && req_ready_base);
          window_grant = window_grant_root4;
        end
        TGT_ROOT6: begin
          window_grant_root6 = window_force || !(req_valid && req.v6 && req_ready_base);
          window_grant = window_grant_root6;
        end
        TGT_RESULT: begin
          window_grant_result = window_force || !pick_waiting;
          window_grant = window_grant_result;
        end
        TGT_NONE: window_grant = 1'b1;
        default: begin
          for (int unsigned b = 0; b < NUM_BANKS; b++) begin
            if (window_q.target == target_e'(4'(b) + TGT_BANK0)) begin
              bank_grant[b] = bank_idle[b];
              window_grant  = bank_grant[b];
            end
          end
        end
      endcase
    end
  end

  assign tbl_req_ready = init_done && (!window_q.valid || window_grant);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_q <= '0;
    end else if (tbl_req_valid && tbl_req_ready) begin
      window_q <= window_in;
    end else if (window_grant) begin
      window_q.valid <= 1'b0;
    end else if (window_q.valid) begin
      window_q.wait_count <= window_q.wait_count + 1'b1;
    end
  end

  // Answer the window three cycles after its access, from a register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_done_q        <= 1'b0;
      window_rd_q          <= 1'b0;
      window_target_q      <= TGT_NONE;
      window_done_code_q   <= 1'b0;
      window_rd_code_q     <= 1'b0;
      window_target_code_q <= TGT_NONE;
      tbl_rsp_valid        <= 1'b0;
      tbl_rsp              <= '0;
    end else begin
      window_done_q        <= window_grant;
      window_rd_q          <= window_grant && !window_q.we;
      window_target_q      <= window_q.target;
      window_done_code_q   <= window_done_q;
      window_rd_code_q     <= window_rd_q;
      window_target_code_q <= window_target_q;
      tbl_rsp_valid        <= window_done_code_q;
      tbl_rsp              <= window_rsp;
    end
  end

  always_comb begin
    window_rdata  = '0;
    window_uncorr = 1'b0;
    case (window_target_code_q)
      TGT_ROOT4: begin
        window_rdata  = NODE_W'(root_rdata4);
        window_uncorr = root_uncorr4;
      end
      TGT_ROOT6: begin
        window_rdata  = NODE_W'(root_rdata6);
        window_uncorr = root_uncorr6;
      end
      TGT_RESULT: begin
        window_rdata  = NODE_W'(result_rdata);
        window_uncorr = result_uncorr;
      end
      TGT_NONE: ;
      default: begin
        for (int unsigned b = 0; b < NUM_BANKS; b++) begin
          if (window_target_code_q == target_e'(4'(b) + TGT_BANK0)) begin
            window_rdata  = bank_rdata[b];
            window_uncorr = bank_uncorr[b];
          end
        end
      end
    endcase
  end

  always_comb begin
    window_rsp = '0;
    window_rsp.err = (window_target_code_q == TGT_NONE) || (window_rd_code_q && window_uncorr);
    if (window_rd_code_q) window_rsp.rdata = TBL_DATA_W'(window_rdata);
  end

  // Track the walks that started before a barrier request
  assign barrier_left = tbl_barrier_req ? ((busy_q | alloc) & ~release_walk) :
      (barrier_mask & ~release_walk);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      barrier_pending  <= 1'b0;
      barrier_mask     <= '0;
      tbl_barrier_done <= 1'b0;
    end else begin
      tbl_barrier_done <= 1'b0;
      if (tbl_barrier_req || barrier_pending) begin
        if (barrier_left == '0) begin
          barrier_pending  <= 1'b0;
          tbl_barrier_done <= 1'b1;
        end else begin
          barrier_pending <= 1'b1;
        end
      end
      barrier_mask <= barrier_left;
    end
  end

  // Registers and events
  mzp_route_regs #(
      .WALKS(WALKS)
  ) u_regs (
      .clk        (clk),
      .rst_n      (rst_n),
      .csr_req    (csr_req),
      .csr_rsp    (csr_rsp),
      .lookup_done(lookup_done),
      .lookup_hit (lookup_hit),
      .lookup_err (lookup_err),
      .corrections(4'($countones({node_corr, root_corr, result_corr_walk}))),
      .walks      (5'($countones(busy_q))),
      .init_done  (init_done)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_evt <= '0;
    end else begin
      irq_evt <= '0;
      irq_evt[IRQ_ROUTE_ERR] <= lookup_done && lookup_err;
    end
  end

  // Assertions
  a_req_valid_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && !req_ready |=> req_valid && $stable(
      req
  ));
  a_rsp_valid_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid && !rsp_ready |=> rsp_valid && $stable(
      rsp
  ));
  a_no_ready_before_run :
  assert property (@(posedge clk) disable iff (!rst_n) !run |-> !req_ready);
  a_entry_space :
  assert property (@(posedge clk) disable iff (!rst_n) entry_push |-> entry_in_ready);
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) (alloc & busy_q) == '0);
  a_release_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (release_walk & ~busy_q) == '0);
  a_window_bound :
  assert property (@(posedge clk) disable iff (!rst_n) window_q.valid |-> ##[0:7] window_grant);
  a_window_bank_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      window_q.valid && window_q.target >= TGT_BANK0 && window_q.target <= TGT_BANK5 |->
      ##[0:5] window_grant);
  for (genvar s = 0; s < NUM_BANKS; s++) begin : g_assert_leave
    a_leave_busy :
    assert property (@(posedge clk) disable iff (!rst_n) leave_valid[s] |-> busy_q[leave_id[s]]);
  end
  a_root_read_returns :
  assert property (@(posedge clk) disable iff (!rst_n)
      root_code_q.valid |-> (root_code_q.v6 ? root_rvalid6 : root_rvalid4));
  a_ring_walks_busy :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(occupied) <= $countones(busy_q));
  a_one_error_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(root_corr4 && root_uncorr4) && !(root_corr6 && root_uncorr6));
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {req_valid, rsp_ready, tbl_req_valid, tbl_barrier_req}
  ));

endmodule
