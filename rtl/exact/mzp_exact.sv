// Exact match

module mzp_exact #(
    parameter mzp_pkg::mzp_cfg_t CFG = mzp_pkg::MZP_CFG_DEFAULT,
    parameter type req_t = mzp_pkg::mzp_exact_req_t,
    parameter type rsp_t = mzp_pkg::mzp_exact_rsp_t,
    parameter int unsigned RAM_ID_BASE = mzp_pkg::RAMID_EXACT_BASE,
    localparam int unsigned NUM_RAMS = 6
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
    input  logic                  tbl_req_valid,
    output logic                  tbl_req_ready,
    input  mzp_pkg::mzp_tbl_req_t tbl_req,
    output logic                  tbl_rsp_valid,
    output mzp_pkg::mzp_tbl_rsp_t tbl_rsp,
    input  logic                  tbl_barrier_req,
    output logic                  tbl_barrier_done,

    // Lookups
    input  logic req_valid,
    output logic req_ready,
    input  req_t req,
    output logic rsp_valid,
    input  logic rsp_ready,
    output rsp_t rsp
);

  import mzp_pkg::*;
  import mzp_exact_pkg::*;

  localparam int unsigned FLOWS = CFG.num_flows;
  localparam int unsigned BUCKETS = 2 * FLOWS;
  localparam int unsigned BUCKET_AW = $clog2(BUCKETS);
  localparam int unsigned FLOW_AW = $clog2(FLOWS);
  localparam int unsigned BANK_DEPTH = FLOWS / NUM_BANKS;
  localparam int unsigned BANK_AW = (BANK_DEPTH > 1) ? $clog2(BANK_DEPTH) : 1;
  localparam int unsigned BUCKET_W = $bits(mzp_exact_bucket_t);
  localparam int unsigned ENTRY_W = $bits(mzp_exact_entry_t);
  localparam int unsigned COUNT_PAIR_W = $bits(mzp_exact_count_t);
  localparam int unsigned RSP_DEPTH = 4;
  localparam int unsigned WAIT_LIMIT = 7;
  localparam int unsigned OPS_W = 4;

  typedef enum logic [2:0] {
    SLOT_FREE   = 3'd0,
    SLOT_BUCKET = 3'd1,
    SLOT_WAIT   = 3'd2,
    SLOT_READ   = 3'd3,
    SLOT_DONE   = 3'd4
  } slot_state_e;

  typedef enum logic [1:0] {
    TGT_BUCKET = 2'd0,
    TGT_ENTRY  = 2'd1,
    TGT_COUNT  = 2'd2,
    TGT_NONE   = 2'd3
  } target_e;

  typedef struct packed {
    logic              valid;
    logic [SLOT_W-1:0] slot;
  } bucket_read_t;

  typedef struct packed {
    logic              valid;
    logic [SLOT_W-1:0] slot;
    mzp_exact_bucket_t word;
    logic              uncorr;
  } bucket_data_t;

  typedef struct packed {
    logic                  valid;
    logic                  we;
    target_e               target;
    logic [TBL_ADDR_W-1:0] addr;
    logic [ENTRY_W-1:0]    wdata;
    logic [2:0]            wait_count;
  } window_t;

  typedef struct packed {
    logic                  valid;
    logic                  rd;
    target_e               target;
    logic [BANK_SEL_W-1:0] bank;
  } window_read_t;

  // Walk slots
  slot_state_e [SLOTS-1:0] state_q;
  logic [SLOTS-1:0][TAG_W-1:0] tag_q;
  logic [SLOTS-1:0][LEN_W-1:0] len_q;
  mzp_exact_match_t [SLOTS-1:0] match_q;
  logic [SLOTS-1:0][FLOW_W-1:0] ptr_q;
  logic [SLOTS-1:0][HOP_W-1:0] hops_q;
  logic [SLOTS-1:0] hit_q;
  logic [SLOTS-1:0] err_q;
  logic [SLOTS-1:0] limit_q;
  mzp_action_t [SLOTS-1:0] action_q;
  logic [SLOTS-1:0] busy;
  logic [SLOTS-1:0] alloc;
  logic [SLOTS-1:0] release_slot;
  logic [SLOT_W-1:0] free_id;
  logic free_any;
  logic req_ready_base;
  logic accept;

  // Bucket read
  logic bucket_init_done;
  logic bucket_req;
  logic [BUCKET_AW-1:0] bucket_addr;
  logic [BUCKET_W-1:0] bucket_rdata;
  logic bucket_rvalid;
  logic bucket_corr;
  logic bucket_uncorr;
  logic unused_bucket_corr;
  bucket_read_t bucket_q;
  bucket_read_t bucket_code_q;
  bucket_data_t bucket_data_q;
  logic bucket_dir_valid;
  logic bucket_head_bad;

  // Entry banks
  logic [NUM_BANKS-1:0] bank_init_done;
  logic [NUM_BANKS-1:0][SLOTS-1:0] bank_want;
  logic [NUM_BANKS-1:0] bank_any;
  logic [NUM_BANKS-1:0][SLOT_W-1:0] bank_pick;
  logic [NUM_BANKS-1:0][SLOT_W-1:0] bank_rr_q;
  logic [NUM_BANKS-1:0] bank_read;
  logic [NUM_BANKS-1:0] bank_grant;
  logic [NUM_BANKS-1:0][ENTRY_W-1:0] bank_win_rdata;
  logic [NUM_BANKS-1:0] bank_win_uncorr;
  logic [NUM_BANKS-1:0] step_valid;
  logic [NUM_BANKS-1:0][SLOT_W-1:0] step_slot;
  mzp_exact_step_e [NUM_BANKS-1:0] step_kind;
  logic [NUM_BANKS-1:0][FLOW_W-1:0] step_ptr;
  logic [NUM_BANKS-1:0][HOP_W-1:0] step_hops;
  mzp_action_t [NUM_BANKS-1:0] step_action;

  // Answers
  logic [SLOTS-1:0] done_ready;
  logic [SLOT_W-1:0] done_rr_q;
  logic [SLOT_W-1:0] done_pick;
  logic done_any;
  logic rsp_push;
  logic rsp_in_ready;
  rsp_t rsp_in;
  logic [$clog2(RSP_DEPTH+1)-1:0] rsp_count;

  // Counters
  logic count_init_done;
  logic count_empty;
  logic count_room;
  logic count_hit;
  logic count_retire;
  logic count_dropped;
  logic count_grant;
  logic count_rsp_valid;
  logic [COUNT_PAIR_W-1:0] count_rsp_data;
  logic count_rsp_err;
  logic [OPS_W-1:0] count_ops_q;
  logic [OPS_W-1:0] count_ops_next;

  // Window
  window_t window_q;
  window_t window_in;
  logic window_open_q;
  logic window_force;
  logic window_grant;
  logic bucket_grant;
  logic [BANK_SEL_W-1:0] window_bank;
  window_read_t window_rd_q;
  window_read_t window_code_q;
  logic window_done_q;
  mzp_tbl_rsp_t window_rsp_q;
  mzp_tbl_rsp_t window_rsp;

  // Barrier
  logic [SLOTS-1:0] barrier_mask_q;
  logic [SLOTS-1:0] barrier_left;
  logic barrier_walks_q;
  logic barrier_counts_q;
  logic [OPS_W-1:0] barrier_ops_q;
  logic [OPS_W-1:0] barrier_ops_next;

  assign init_done = bucket_init_done && (&bank_init_done) && count_init_done;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) busy[s] = (state_q[s] != SLOT_FREE);
  end

  // Find a free slot
  always_comb begin
    free_any = 1'b0;
    free_id  = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (!busy[s]) begin
        free_any = 1'b1;
        free_id  = SLOT_W'(s);
      end
    end
  end

  // Accept a lookup into a free slot, unless the window has waited too long for the buckets
  assign req_ready_base = run && init_done && free_any;
  assign req_ready = req_ready_base && !(window_force && window_q.target == TGT_BUCKET);
  assign accept = req_valid && req_ready;
  assign alloc = accept ? (SLOTS'(1) << free_id) : '0;

  // Keep the request in its slot
  always_ff @(posedge clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      if (alloc[s]) begin
        tag_q[s]          <= req.tag;
        len_q[s]          <= req.len;
        match_q[s].key    <= req.key;
        match_q[s].egress <= req.egress;
      end
    end
  end

  // Read the bucket of the request's hash
  assign bucket_req  = accept || bucket_grant;
  assign bucket_addr = bucket_grant ? BUCKET_AW'(window_q.addr) : req.crc[BUCKET_AW-1:0];

  mzp_ram_sp #(
      .DATA_W  (BUCKET_W),
      .DEPTH   (BUCKETS),
      .RAM_ID  (RAM_ID_BASE + RAM_BUCKET),
      .READ_REG(1'b1)
  ) u_bucket (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (bucket_req),
      .we         (bucket_grant && window_q.we),
      .addr       (bucket_addr),
      .wdata      (window_q.wdata[BUCKET_W-1:0]),
      .rvalid     (bucket_rvalid),
      .rdata      (bucket_rdata),
      .rerr_corr  (bucket_corr),
      .rerr_uncorr(bucket_uncorr),
      .ctl        (ram_ctl),
      .err        (ram_err[RAM_BUCKET]),
      .init_done  (bucket_init_done)
  );

  assign unused_bucket_corr = bucket_corr;

  // Follow the bucket read through the macro and the codeword register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bucket_q      <= '0;
      bucket_code_q <= '0;
      bucket_data_q <= '0;
    end else begin
      bucket_q.valid <= accept;
      if (accept) bucket_q.slot <= free_id;
      bucket_code_q <= bucket_q;
      bucket_data_q.valid <= bucket_code_q.valid;
      if (bucket_code_q.valid) begin
        bucket_data_q.slot   <= bucket_code_q.slot;
        bucket_data_q.word   <= mzp_exact_bucket_t'(bucket_rdata);
        bucket_data_q.uncorr <= bucket_uncorr;
      end
    end
  end

  // An empty bucket in the lookup's direction answers a miss without an entry read
  assign bucket_dir_valid = match_q[bucket_data_q.slot].egress ?
      bucket_data_q.word.egress_valid : bucket_data_q.word.ingress_valid;
  assign bucket_head_bad = 32'(bucket_data_q.word.head) >= FLOWS;

  // Offer each bank the waiting walks whose next entry it holds
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int s = 0; s < SLOTS; s++) begin
        bank_want[b][s] = (state_q[s] == SLOT_WAIT) && (ptr_q[s][BANK_SEL_W-1:0] == BANK_SEL_W'(b));
      end
    end
  end

  // Pick one walk per bank round robin
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_any[b]  = 1'b0;
      bank_pick[b] = '0;
      for (int i = 2 * SLOTS - 1; i >= 0; i--) begin
        if (bank_want[b][i%SLOTS] && (i >= int'(bank_rr_q[b]))) begin
          bank_any[b]  = 1'b1;
          bank_pick[b] = SLOT_W'(i % SLOTS);
        end
      end
      bank_read[b] = bank_any[b] && !bank_grant[b];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_rr_q <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (bank_read[b]) bank_rr_q[b] <= bank_pick[b] + 1'b1;
      end
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    mzp_exact_bank #(
        .CFG   (CFG),
        .RAM_ID(RAM_ID_BASE + RAM_BANK0 + b)
    ) u_bank (
        .clk        (clk),
        .rst_n      (rst_n),
        .ram_ctl    (ram_ctl),
        .ram_err    (ram_err[RAM_BANK0+b]),
        .init_done  (bank_init_done[b]),
        .rd_valid   (bank_read[b]),
        .rd_slot    (bank_pick[b]),
        .rd_ptr     (ptr_q[bank_pick[b]]),
        .rd_hops    (hops_q[bank_pick[b]]),
        .slot_match (match_q),
        .win_grant  (bank_grant[b]),
        .win_we     (window_q.we),
        .win_addr   (BANK_AW'(window_q.addr >> BANK_SEL_W)),
        .win_wdata  (window_q.wdata),
        .win_rdata  (bank_win_rdata[b]),
        .win_uncorr (bank_win_uncorr[b]),
        .step_valid (step_valid[b]),
        .step_slot  (step_slot[b]),
        .step_kind  (step_kind[b]),
        .step_ptr   (step_ptr[b]),
        .step_hops  (step_hops[b]),
        .step_action(step_action[b])
    );
  end

  // Move each slot through bucket read, entry reads and answer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q  <= '{default: SLOT_FREE};
      ptr_q    <= '0;
      hops_q   <= '0;
      hit_q    <= '0;
      err_q    <= '0;
      limit_q  <= '0;
      action_q <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (alloc[s]) begin
          state_q[s] <= SLOT_BUCKET;
          hops_q[s]  <= '0;
          hit_q[s]   <= 1'b0;
          err_q[s]   <= 1'b0;
          limit_q[s] <= 1'b0;
        end
        if (release_slot[s]) state_q[s] <= SLOT_FREE;
      end

      // Bucket word
      if (bucket_data_q.valid) begin
        if (bucket_data_q.uncorr || (bucket_dir_valid && bucket_head_bad)) begin
          state_q[bucket_data_q.slot] <= SLOT_DONE;
          err_q[bucket_data_q.slot]   <= 1'b1;
        end else if (!bucket_dir_valid) begin
          state_q[bucket_data_q.slot] <= SLOT_DONE;
        end else begin
          state_q[bucket_data_q.slot] <= SLOT_WAIT;
          ptr_q[bucket_data_q.slot]   <= bucket_data_q.word.head;
        end
      end

      // Entry reads issued
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (bank_read[b]) state_q[bank_pick[b]] <= SLOT_READ;
      end

      // Entry words
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (step_valid[b]) begin
          ptr_q[step_slot[b]] <= step_ptr[b];
          hops_q[step_slot[b]] <= step_hops[b];
          state_q[step_slot[b]] <= (step_kind[b] == STEP_NEXT) ? SLOT_WAIT : SLOT_DONE;
          hit_q[step_slot[b]] <= (step_kind[b] == STEP_HIT);
          err_q[step_slot[b]] <= (step_kind[b] == STEP_ERR);
          limit_q[step_slot[b]] <= (step_kind[b] == STEP_LIMIT);
          action_q[step_slot[b]] <= step_action[b];
        end
      end
    end
  end

  // Answer finished walks round robin, a hit only when its count has room

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      done_ready[s] = (state_q[s] == SLOT_DONE) && (!hit_q[s] || count_room);
    end
    done_any  = 1'b0;
    done_pick = '0;
    for (int i = 2 * SLOTS - 1; i >= 0; i--) begin
      if (done_ready[i%SLOTS] && (i >= int'(done_rr_q))) begin
        done_any  = 1'b1;
        done_pick = SLOT_W'(i % SLOTS);
      end
    end
  end

  assign rsp_push = done_any && (32'(rsp_count) < RSP_DEPTH);
  assign release_slot = rsp_push ? (SLOTS'(1) << done_pick) : '0;
  assign count_hit = rsp_push && hit_q[done_pick];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_rr_q <= '0;
    end else if (rsp_push) begin
      done_rr_q <= done_pick + 1'b1;
    end
  end

  always_comb begin
    rsp_in = '0;
    rsp_in.tag = tag_q[done_pick];
    rsp_in.hit = hit_q[done_pick];
    rsp_in.err = err_q[done_pick];
    if (hit_q[done_pick]) begin
      rsp_in.flow_id = ptr_q[done_pick];
      rsp_in.action  = action_q[done_pick];
    end
  end

  mzp_fifo #(
      .T    (rsp_t),
      .DEPTH(RSP_DEPTH)
  ) u_rsp (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rsp_push),
      .in_ready (rsp_in_ready),
      .in_data  (rsp_in),
      .out_valid(rsp_valid),
      .out_ready(rsp_ready),
      .out_data (rsp),
      .count    (rsp_count)
  );

  // Count packets and bytes of every hit
  mzp_exact_count #(
      .CFG   (CFG),
      .RAM_ID(RAM_ID_BASE + RAM_COUNT)
  ) u_count (
      .clk          (clk),
      .rst_n        (rst_n),
      .ram_ctl      (ram_ctl),
      .ram_err      (ram_err[RAM_COUNT]),
      .init_done    (count_init_done),
      .hit_valid    (count_hit),
      .hit_flow     (FLOW_AW'(ptr_q[done_pick])),
      .hit_len      (len_q[done_pick]),
      .queue_empty  (count_empty),
      .queue_room   (count_room),
      .win_grant    (count_grant),
      .win_we       (window_q.we),
      .win_addr     (FLOW_AW'(window_q.addr)),
      .win_wdata    (window_q.wdata[COUNT_PAIR_W-1:0]),
      .win_rsp_valid(count_rsp_valid),
      .win_rsp_data (count_rsp_data),
      .win_rsp_err  (count_rsp_err),
      .retire       (count_retire),
      .dropped      (count_dropped)
  );

  // Track counter updates not yet retired, for the barrier
  assign count_ops_next = count_ops_q + OPS_W'(count_hit) - OPS_W'(count_retire);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_ops_q <= '0;
    end else begin
      count_ops_q <= count_ops_next;
    end
  end

  // Decode a window access
  always_comb begin
    window_in = '0;
    window_in.valid = 1'b1;
    window_in.we = tbl_req.we;
    window_in.addr = tbl_req.addr;
    window_in.wdata = tbl_req.wdata[ENTRY_W-1:0];
    window_in.target = TGT_NONE;
    if (tbl_req.table_id == TBL_EXACT_BASE && 32'(tbl_req.addr) < BUCKETS) begin
      window_in.target = TGT_BUCKET;
    end else if (tbl_req.table_id == TBL_EXACT_BASE + 1 && 32'(tbl_req.addr) < FLOWS) begin
      window_in.target = TGT_ENTRY;
    end else if (tbl_req.table_id == TBL_EXACT_BASE + 2 && 32'(tbl_req.addr) < FLOWS) begin
      window_in.target = TGT_COUNT;
    end
  end

  // Give the window an idle cycle of its memory, or take one after seven cycles of waiting
  assign window_force = window_q.valid && (window_q.wait_count == 3'(WAIT_LIMIT));
  assign window_bank  = window_q.addr[BANK_SEL_W-1:0];

  always_comb begin
    bucket_grant = 1'b0;
    bank_grant   = '0;
    count_grant  = 1'b0;
    window_grant = 1'b0;
    if (window_q.valid) begin
      case (window_q.target)
        TGT_BUCKET: begin
          bucket_grant = window_force || !(req_valid && req_ready_base);
          window_grant = bucket_grant;
        end
        TGT_ENTRY: begin
          for (int b = 0; b < NUM_BANKS; b++) begin
            if (window_bank == BANK_SEL_W'(b)) begin
              bank_grant[b] = window_force || !bank_any[b];
              window_grant  = bank_grant[b];
            end
          end
        end
        TGT_COUNT: begin
          count_grant  = window_force || count_empty;
          window_grant = count_grant;
        end
        default: window_grant = 1'b1;
      endcase
    end
  end

  // Take one window access at a time, from acceptance to answer
  assign tbl_req_ready = init_done && !window_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_q      <= '0;
      window_open_q <= 1'b0;
    end else begin
      if (tbl_req_valid && tbl_req_ready) begin
        window_q      <= window_in;
        window_open_q <= 1'b1;
      end else if (window_grant) begin
        window_q.valid <= 1'b0;
      end else if (window_q.valid) begin
        window_q.wait_count <= window_q.wait_count + 1'b1;
      end
      if (tbl_rsp_valid) window_open_q <= 1'b0;
    end
  end

  // Answer bucket and entry accesses when their read lands, and counter accesses from the counter
  // pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_rd_q   <= '0;
      window_code_q <= '0;
      window_done_q <= 1'b0;
      window_rsp_q  <= '0;
    end else begin
      window_rd_q.valid  <= window_grant && (window_q.target != TGT_COUNT);
      window_rd_q.rd     <= !window_q.we;
      window_rd_q.target <= window_q.target;
      window_rd_q.bank   <= window_bank;
      window_code_q      <= window_rd_q;
      window_done_q      <= window_code_q.valid;
      window_rsp_q       <= window_rsp;
    end
  end

  always_comb begin
    window_rsp = '0;
    case (window_code_q.target)
      TGT_BUCKET: begin
        if (window_code_q.rd) begin
          window_rsp.err   = bucket_uncorr;
          window_rsp.rdata = bucket_uncorr ? '0 : TBL_DATA_W'(bucket_rdata);
        end
      end
      TGT_ENTRY: begin
        if (window_code_q.rd) begin
          window_rsp.err = bank_win_uncorr[window_code_q.bank];
          window_rsp.rdata = bank_win_uncorr[window_code_q.bank] ? '0 :
              TBL_DATA_W'(bank_win_rdata[window_code_q.bank]);
        end
      end
      default: window_rsp.err = 1'b1;
    endcase
  end

  assign tbl_rsp_valid = window_done_q || count_rsp_valid;

  always_comb begin
    tbl_rsp = window_rsp_q;
    if (count_rsp_valid) begin
      tbl_rsp.err   = count_rsp_err;
      tbl_rsp.rdata = TBL_DATA_W'(count_rsp_data);
    end
  end

  // Wait for the walks that were in flight at the barrier, then for their counter updates
  assign barrier_left = tbl_barrier_req ? ((busy | alloc) & ~release_slot) :
      (barrier_mask_q & ~release_slot);
  assign barrier_ops_next = barrier_ops_q - OPS_W'(count_retire);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      barrier_mask_q   <= '0;
      barrier_walks_q  <= 1'b0;
      barrier_counts_q <= 1'b0;
      barrier_ops_q    <= '0;
      tbl_barrier_done <= 1'b0;
    end else begin
      tbl_barrier_done <= 1'b0;
      barrier_mask_q   <= barrier_left;
      if (tbl_barrier_req || barrier_walks_q) begin
        barrier_counts_q <= 1'b0;
        if (barrier_left == '0) begin
          barrier_walks_q <= 1'b0;
          if (count_ops_next == '0) begin
            tbl_barrier_done <= 1'b1;
          end else begin
            barrier_counts_q <= 1'b1;
            barrier_ops_q    <= count_ops_next;
          end
        end else begin
          barrier_walks_q <= 1'b1;
        end
      end else if (barrier_counts_q) begin
        barrier_ops_q <= barrier_ops_next;
        if (barrier_ops_next == '0) begin
          barrier_counts_q <= 1'b0;
          tbl_barrier_done <= 1'b1;
        end
      end
    end
  end

  // Registers and events
  mzp_exact_regs u_regs (
      .clk          (clk),
      .rst_n        (rst_n),
      .csr_req      (csr_req),
      .csr_rsp      (csr_rsp),
      .lookup_done  (rsp_push),
      .lookup_hit   (rsp_in.hit),
      .lookup_err   (rsp_in.err),
      .lookup_limit (limit_q[done_pick]),
      .count_dropped(count_dropped),
      .lookups      (5'($countones(busy))),
      .init_done    (init_done)
  );

  // Errors reach the interrupt through ram_err and the error collector
  assign irq_evt = '0;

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
  a_rsp_space :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_push |-> rsp_in_ready);
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) (alloc & busy) == '0);
  a_release_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_push |-> state_q[done_pick] == SLOT_DONE);
  a_bucket_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      bucket_data_q.valid |-> state_q[bucket_data_q.slot] == SLOT_BUCKET);
  a_bucket_returns :
  assert property (@(posedge clk) disable iff (!rst_n) bucket_code_q.valid |-> bucket_rvalid);
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_assert_bank
    a_step_slot_reading :
    assert property (@(posedge clk) disable iff (!rst_n)
        step_valid[b] |-> state_q[step_slot[b]] == SLOT_READ);
    a_grant_alone :
    assert property (@(posedge clk) disable iff (!rst_n) !(bank_read[b] && bank_grant[b]));
  end
  a_window_bound :
  assert property (@(posedge clk) disable iff (!rst_n) window_q.valid |-> ##[0:7] window_grant);
  a_one_window_answer :
  assert property (@(posedge clk) disable iff (!rst_n) !(window_done_q && count_rsp_valid));
  a_window_answer_open :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_rsp_valid |-> window_open_q);
  a_count_ops_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count_ops_q) <= 8);
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {req_valid, rsp_ready, tbl_req_valid, tbl_barrier_req}
  ));

endmodule
