// Route walk rotation over the node banks

module mzp_route_ring #(
    parameter mzp_pkg::mzp_cfg_t CFG = mzp_pkg::MZP_CFG_DEFAULT,
    parameter int unsigned RAM_ID_BASE = mzp_pkg::RAMID_ROUTE_BASE,
    parameter int unsigned WALK_W = 5,
    localparam int unsigned NUM_BANKS = 6,
    localparam int unsigned ROOT_BITS = CFG.route_root_bits,
    localparam int unsigned KEY_W = 128 - ROOT_BITS,
    localparam int unsigned NODE_W = 64,
    localparam int unsigned PTR_W = 16,
    localparam int unsigned NODE_AW = (CFG.route_node_words > 1) ? $clog2(CFG.route_node_words) : 1
) (
    input logic clk,
    input logic rst_n,
    input mzp_pkg::mzp_ram_ctl_t ram_ctl,
    output mzp_pkg::mzp_ram_err_t [NUM_BANKS-1:0] ram_err,
    output logic init_done,

    // Walks entering from the root
    input  logic              enter_valid,
    output logic              enter_ready,
    input  logic [WALK_W-1:0] enter_id,
    input  logic              enter_v6,
    input  logic [ KEY_W-1:0] enter_key,
    input  logic [ PTR_W-1:0] enter_child,
    input  logic              enter_best_valid,
    input  logic [ PTR_W-1:0] enter_best,

    // Window accesses, granted only where bank_idle is high
    output logic [NUM_BANKS-1:0]             bank_idle,
    input  logic [NUM_BANKS-1:0]             win_grant,
    input  logic                             win_we,
    input  logic [  NODE_AW-1:0]             win_addr,
    input  logic [   NODE_W-1:0]             win_wdata,
    output logic [NUM_BANKS-1:0][NODE_W-1:0] bank_rdata,
    output logic [NUM_BANKS-1:0]             bank_uncorr,

    // Walks leaving the rotation
    output logic [NUM_BANKS-1:0]             leave_valid,
    output logic [NUM_BANKS-1:0][WALK_W-1:0] leave_id,
    output logic [NUM_BANKS-1:0]             leave_hit,
    output logic [NUM_BANKS-1:0][ PTR_W-1:0] leave_best,
    output logic [NUM_BANKS-1:0]             leave_err,
    output logic [NUM_BANKS-1:0]             corrected,
    output logic [          4:0]             occupied
);

  import mzp_pkg::*;

  // Bank b owns three stages: 3b while its macros read, 3b+1 to land the
  // decoded word, and 3b+2 to step on it and read bank b+1
  localparam int unsigned PHASES = 3;
  localparam int unsigned NUM_STAGES = PHASES * NUM_BANKS;
  localparam int unsigned LEVEL_W = 5;
  localparam int unsigned STRIDE = 4;
  localparam int unsigned LAST4 = (32 - ROOT_BITS) / STRIDE - 1;
  localparam int unsigned LAST6 = (128 - ROOT_BITS) / STRIDE - 1;

  // Every sixth slot of the rotation never takes a walk, so each bank is idle
  // for the window at least once in six cycles and no walk is ever displaced
  localparam int unsigned WINDOW_GAP = 6;
  localparam int unsigned GAP_W = $clog2(WINDOW_GAP);

  typedef enum logic {
    WALK_ACTIVE,
    WALK_FINISH
  } walk_state_e;

  // ACTIVE has a read in flight for `level` until it lands in `word`.
  // FINISH keeps the node of `level` in `word`. The key is shifted by a
  // stride at every descent, so its top bits always select in `word`.
  typedef struct packed {
    logic               valid;
    walk_state_e        state;
    logic               err;
    logic [WALK_W-1:0]  id;
    logic               v6;
    logic [LEVEL_W-1:0] level;
    logic               last;
    logic [KEY_W-1:0]   key;
    logic [NODE_W-1:0]  word;
    logic               best_valid;
    logic [PTR_W-1:0]   best;
  } walk_t;

  walk_t [NUM_STAGES-1:0] walk_q;
  walk_t [NUM_STAGES-1:0] walk_d;
  walk_t enter_walk;
  logic [GAP_W-1:0] gap_q;
  logic window_slot;
  logic enter_go;

  logic [NUM_BANKS-1:0] bank_init_done;
  logic [NUM_BANKS-1:0] rd_req;
  logic [NUM_BANKS-1:0][NODE_AW-1:0] rd_addr;
  logic [NUM_BANKS-1:0] ram_req;
  logic [NUM_BANKS-1:0][NODE_AW-1:0] ram_addr;
  logic [NUM_BANKS-1:0] rvalid;
  logic [NUM_BANKS-1:0] rerr_corr;
  logic [NUM_BANKS-1:0] rerr_uncorr;
  logic [NUM_BANKS-1:0] step_go;
  logic [NUM_BANKS-1:0] child_hit;
  logic [NUM_BANKS-1:0] leaf_hit;
  logic [NUM_BANKS-1:0][PTR_W-1:0] child_index;
  logic [NUM_BANKS-1:0] prefix_hit;
  logic [NUM_BANKS-1:0][PTR_W-1:0] prefix_index;

  assign init_done = &bank_init_done;

  // Node banks, with the codeword registered ahead of the decoder
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    assign ram_req[b]  = win_grant[b] || rd_req[b];
    assign ram_addr[b] = win_grant[b] ? win_addr : rd_addr[b];

    mzp_ram_sp #(
        .DATA_W  (NODE_W),
        .DEPTH   (CFG.route_node_words),
        .RAM_ID  (RAM_ID_BASE + 2 + b),
        .READ_REG(1'b1)
    ) u_bank (
        .clk        (clk),
        .rst_n      (rst_n),
        .req        (ram_req[b]),
        .we         (win_grant[b] && win_we),
        .addr       (ram_addr[b]),
        .wdata      (win_wdata),
        .rvalid     (rvalid[b]),
        .rdata      (bank_rdata[b]),
        .rerr_corr  (rerr_corr[b]),
        .rerr_uncorr(rerr_uncorr[b]),
        .ctl        (ram_ctl),
        .err        (ram_err[b]),
        .init_done  (bank_init_done[b])
    );
  end

  assign bank_uncorr = rerr_uncorr;

  // Step on each landed word
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_step
    assign step_go[b] = walk_q[PHASES*b+2].valid && (walk_q[PHASES*b+2].state == WALK_ACTIVE);

    mzp_route_step u_step (
        .word        (walk_q[PHASES*b+2].word),
        .nibble      (walk_q[PHASES*b+2].key[KEY_W-1-:STRIDE]),
        .last        (walk_q[PHASES*b+2].last),
        .child_hit   (child_hit[b]),
        .leaf_hit    (leaf_hit[b]),
        .child_index (child_index[b]),
        .prefix_hit  (prefix_hit[b]),
        .prefix_index(prefix_index[b])
    );
  end

  // Advance every walk by one stage
  always_comb begin
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      walk_t passed;
      walk_t landed;
      walk_t stepped;
      int unsigned next_bank;
      next_bank = (b + 1) % NUM_BANKS;

      // Let finished walks leave while the bank reads
      passed = walk_q[PHASES*b];
      leave_valid[b] = walk_q[PHASES*b].valid && (walk_q[PHASES*b].state == WALK_FINISH);
      leave_err[b] = walk_q[PHASES*b].err;
      leave_id[b] = walk_q[PHASES*b].id;
      leave_hit[b] = walk_q[PHASES*b].best_valid;
      leave_best[b] = walk_q[PHASES*b].best;
      if (leave_valid[b]) passed.valid = 1'b0;
      walk_d[PHASES*b+1] = passed;

      // Land the decoded word, and end the walk on an uncorrectable one
      landed = walk_q[PHASES*b+1];
      corrected[b] = 1'b0;
      if (walk_q[PHASES*b+1].valid && walk_q[PHASES*b+1].state == WALK_ACTIVE) begin
        landed.word = bank_rdata[b];
        landed.last = walk_q[PHASES*b+1].v6 ? (walk_q[PHASES*b+1].level == LEVEL_W'(LAST6)) :
            (walk_q[PHASES*b+1].level == LEVEL_W'(LAST4));
        corrected[b] = rerr_corr[b];
        if (rerr_uncorr[b]) begin
          landed.state = WALK_FINISH;
          landed.err   = 1'b1;
        end
      end
      walk_d[PHASES*b+2] = landed;

      // Step and read the next bank
      stepped = walk_q[PHASES*b+2];
      rd_req[next_bank] = 1'b0;
      rd_addr[next_bank] = NODE_AW'(child_index[b]);
      if (step_go[b]) begin
        if (leaf_hit[b]) begin
          stepped.best_valid = 1'b1;
          stepped.best = child_index[b];
        end else if (prefix_hit[b]) begin
          stepped.best_valid = 1'b1;
          stepped.best = prefix_index[b];
        end
        if (!child_hit[b]) begin
          stepped.state = WALK_FINISH;
        end else if (32'(child_index[b]) >= CFG.route_node_words) begin
          // A child pointer past the bank ends the walk as an exception
          stepped.state = WALK_FINISH;
          stepped.err   = 1'b1;
        end else begin
          stepped.state = WALK_ACTIVE;
          stepped.level = walk_q[PHASES*b+2].level + 1'b1;
          stepped.key = walk_q[PHASES*b+2].key << STRIDE;
          rd_req[next_bank] = 1'b1;
        end
      end
      walk_d[(PHASES*b+PHASES)%NUM_STAGES] = stepped;
    end

    // Take a new walk into a free slot of bank 0 that is not kept for the window
    enter_ready = !walk_q[NUM_STAGES-1].valid && !window_slot;
    enter_walk = '0;
    enter_walk.valid = 1'b1;
    enter_walk.state = WALK_ACTIVE;
    enter_walk.id = enter_id;
    enter_walk.v6 = enter_v6;
    enter_walk.key = enter_key;
    enter_walk.best_valid = enter_best_valid;
    enter_walk.best = enter_best;
    if (enter_go) begin
      walk_d[0]  = enter_walk;
      rd_req[0]  = 1'b1;
      rd_addr[0] = NODE_AW'(enter_child);
    end
  end

  assign enter_go = enter_valid && enter_ready;

  // Count the slots passing bank 0 and mark the window's own
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_q <= '0;
    end else begin
      gap_q <= (gap_q == GAP_W'(WINDOW_GAP - 1)) ? '0 : gap_q + 1'b1;
    end
  end

  assign window_slot = (gap_q == '0);

  // Estimate idle banks from registered state only
  always_comb begin
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      int unsigned s;
      s = (PHASES * b + NUM_STAGES - 1) % NUM_STAGES;
      bank_idle[b] = !(walk_q[s].valid && (walk_q[s].state == WALK_ACTIVE));
    end
    bank_idle[0] = bank_idle[0] && !enter_go;
  end

  always_comb begin
    occupied = '0;
    for (int unsigned s = 0; s < NUM_STAGES; s++) occupied = occupied + 5'(walk_q[s].valid);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_q <= '0;
    end else begin
      walk_q <= walk_d;
    end
  end

  // Assertions
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_assert
    a_one_user :
    assert property (@(posedge clk) disable iff (!rst_n) !(win_grant[b] && rd_req[b]));
    a_grant_idle :
    assert property (@(posedge clk) disable iff (!rst_n) win_grant[b] |-> bank_idle[b] && !rd_req[b]);
    a_idle_every_gap :
    assert property (@(posedge clk) disable iff (!rst_n)
        !bank_idle[b] [* WINDOW_GAP-1] |=> bank_idle[b]);
    a_read_lands :
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_req[b] |-> ##2 rvalid[b] && walk_q[PHASES*b+1].valid &&
        walk_q[PHASES*b+1].state == WALK_ACTIVE);
    a_active_has_read :
    assert property (@(posedge clk) disable iff (!rst_n)
        walk_q[PHASES*b+1].valid && walk_q[PHASES*b+1].state == WALK_ACTIVE |-> rvalid[b]);
    a_no_early_access :
    assert property (@(posedge clk) disable iff (!rst_n) rd_req[b] |-> bank_init_done[b]);
  end
  a_window_slot_empty :
  assert property (@(posedge clk) disable iff (!rst_n) window_slot |-> !enter_go &&
      !walk_q[NUM_STAGES-1].valid);
  a_enter_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({enter_valid, win_grant}));

endmodule
