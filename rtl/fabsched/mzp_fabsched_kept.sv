// Kept rate sets of the fabric rate exchange

module mzp_fabsched_kept #(
    parameter mzp_pkg::mzp_cfg_t CFG = mzp_pkg::MZP_CFG_DEFAULT,
    parameter int unsigned RAM_ID_BASE = mzp_pkg::RAMID_FABSCHED_EXT_BASE,
    localparam int unsigned NUM_RAMS = 2,
    localparam int unsigned NUM_PORTS = CFG.num_fab_ports,
    localparam int unsigned NUM_CLASSES = mzp_fabsched_pkg::FAB_CLASSES,
    localparam int unsigned NUM_VOQ = NUM_PORTS * NUM_CLASSES,
    localparam int unsigned RATE_W = mzp_fabsched_pkg::FAB_RATE_W,
    localparam int unsigned PERIOD_W = mzp_fabsched_pkg::FAB_PERIOD_W,
    localparam int unsigned PORT_IDX_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  mzp_pkg::mzp_ram_ctl_t                ram_ctl,
    output mzp_pkg::mzp_ram_err_t [NUM_RAMS-1:0] ram_err,
    output logic                                 init_done,

    // A new set at a boundary: its number, the inputs it gives valid rates and its bases
    input logic                                                  new_set,
    input logic [mzp_fabsched_pkg::FAB_PERIOD_W-1:0]             new_num,
    input logic [                     NUM_PORTS-1:0]             new_valid,
    input logic [                       NUM_VOQ-1:0][RATE_W-1:0] new_base,

    // Newest set, as the exchange holds it, and its bases
    input  logic                           set_valid,
    input  logic [NUM_VOQ-1:0][RATE_W-1:0] set_rate,
    output logic [NUM_VOQ-1:0][RATE_W-1:0] newest_base,

    // Release of the set that the cells carry from a boundary
    input logic release_set,

    // A lookup may start (none may end in a boundary cycle)
    input logic start_ok,

    // Reports with an echo
    input logic                  req_valid,
    input logic [PORT_IDX_W-1:0] req_src,
    input logic [  PERIOD_W-1:0] req_echo,

    // Highest rate and base of one input that its echo allows
    output logic                               upd_valid,
    output logic [ PORT_IDX_W-1:0]             upd_src,
    output logic [NUM_CLASSES-1:0][RATE_W-1:0] upd_high,
    output logic [NUM_CLASSES-1:0][RATE_W-1:0] upd_base
);

  import mzp_fabsched_pkg::*;

  localparam int unsigned HIST_W = $clog2(FAB_HISTORY);
  localparam int unsigned WORD_W = NUM_CLASSES * RATE_W;
  localparam int unsigned DEPTH = FAB_HISTORY << PORT_IDX_W;
  localparam int unsigned ADDR_W = HIST_W + PORT_IDX_W;
  localparam int unsigned STEP_W = $clog2(FAB_HISTORY + 1);

  typedef logic [NUM_CLASSES-1:0][RATE_W-1:0] word_t;

  // Every class at the highest rate
  localparam word_t UNKNOWN = '1;

  function automatic word_t word_max(word_t a, word_t b);
    word_t m;
    for (int k = 0; k < NUM_CLASSES; k++) m[k] = (a[k] > b[k]) ? a[k] : b[k];
    return m;
  endfunction

  // Newest set's bases and validity, which slots hold a set sent since reset, which hold a
  // released set, and the number of each slot's set. Sets take the slots in the order sent.
  word_t [NUM_PORTS-1:0] set_base;
  logic [NUM_PORTS-1:0] set_valid_to;
  logic [FAB_HISTORY-1:0][NUM_PORTS-1:0] known;
  logic [FAB_HISTORY-1:0] used;
  logic [FAB_HISTORY-1:0] released;
  logic [FAB_HISTORY-1:0][PERIOD_W-1:0] slot_num;
  logic [HIST_W-1:0] newest_slot;
  logic [HIST_W-1:0] new_slot;

  assign new_slot = newest_slot + 1'b1;
  assign newest_base = set_base;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_base <= '0;
      set_valid_to <= '0;
      known <= '0;
      used <= '0;
      released <= '0;
      slot_num <= '0;
      newest_slot <= '0;
    end else if (new_set) begin
      set_base <= new_base;
      set_valid_to <= new_valid;
      known[new_slot] <= known[new_slot] | new_valid;
      used[new_slot] <= 1'b1;
      released[new_slot] <= release_set;
      slot_num[new_slot] <= new_num;
      newest_slot <= new_slot;
    end else if (release_set) begin
      released[newest_slot] <= 1'b1;
    end
  end

  // Copy the newest set into its slot, one input per cycle, after the boundary that made it newest.
  // The slot held the set that has just left the kept four, and lookups take the newest set from
  // the flops, so nothing reads the slot meanwhile.
  logic copy_active;
  logic [PORT_IDX_W-1:0] copy_port;
  logic [HIST_W-1:0] copy_slot;
  word_t copy_rates;
  word_t copy_bases;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_active <= 1'b0;
      copy_port   <= '0;
      copy_slot   <= '0;
    end else if (new_set) begin
      copy_active <= 1'b1;
      copy_port   <= '0;
      copy_slot   <= new_slot;
    end else if (copy_active) begin
      copy_port <= copy_port + 1'b1;
      if (32'(copy_port) == NUM_PORTS - 1) copy_active <= 1'b0;
    end
  end

  assign copy_rates = set_valid_to[copy_port] ? set_rate[copy_port*NUM_CLASSES+:NUM_CLASSES] : '0;
  assign copy_bases = set_valid_to[copy_port] ? set_base[copy_port] : '0;

  // Pending lookups, one per input: a newer echo replaces an older one, whose result it would
  // lower further anyway
  logic [NUM_PORTS-1:0] pend_valid;
  logic [NUM_PORTS-1:0][PERIOD_W-1:0] pend_echo;
  logic [PORT_IDX_W-1:0] pick_ptr;
  logic pick_valid;
  logic [PORT_IDX_W-1:0] pick;
  logic start;

  logic busy;
  logic [STEP_W-1:0] step;
  logic [PORT_IDX_W-1:0] cur_src;
  logic [PERIOD_W-1:0] cur_age;
  word_t acc_rate;
  word_t acc_base;

  mzp_rr_pick #(
      .N(NUM_PORTS)
  ) u_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (pend_valid),
      .mask      (pend_valid),
      .ptr       (pick_ptr),
      .pick_valid(pick_valid),
      .pick      (pick)
  );

  assign start = pick_valid && pend_valid[pick] && !busy && start_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_valid <= '0;
      pend_echo  <= '0;
      pick_ptr   <= '0;
    end else begin
      if (start) begin
        pend_valid[pick] <= 1'b0;
        pick_ptr <= (32'(pick) == NUM_PORTS - 1) ? '0 : pick + 1'b1;
      end
      if (req_valid) begin
        pend_valid[req_src] <= 1'b1;
        pend_echo[req_src]  <= req_echo;
      end
    end
  end

  // Read the older kept sets of the input one per cycle, register each decoded word the cycle
  // after and fold it into the maxima the cycle after that. Step 0 takes the newest set from the
  // flops.
  logic rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [HIST_W-1:0] rd_slot;
  logic read_valid;
  logic [HIST_W-1:0] read_slot;
  logic [STEP_W-1:0] read_step;
  word_t rate_word;
  word_t base_word;
  logic rate_bad;
  logic base_bad;
  word_t read_rate;
  word_t read_base;
  logic data_valid;
  logic [STEP_W-1:0] data_step;
  logic data_released;
  word_t data_rate;
  word_t data_base;
  logic data_fold;
  word_t newest_rate;
  word_t newest_bases;
  logic newest_fold;
  logic [PORT_IDX_W-1:0] look_src;
  logic [PERIOD_W-1:0] start_age;

  assign look_src = start ? pick : cur_src;
  assign rd_en = start || (busy && 32'(step) < FAB_HISTORY - 1);
  assign rd_slot = newest_slot - HIST_W'(start ? 1 : 32'(step) + 1);
  assign rd_addr = {rd_slot, look_src};

  // Age of the echoed set in sets, past the kept four when no kept set has its number. The
  // newest set of that number wins, because a set kept from before the period counter wrapped can
  // carry it too.
  always_comb begin
    start_age = PERIOD_W'(FAB_HISTORY);
    for (int age = FAB_HISTORY - 1; age >= 0; age--) begin
      if (used[newest_slot-HIST_W'(age)] &&
          slot_num[newest_slot-HIST_W'(age)] == pend_echo[pick]) begin
        start_age = PERIOD_W'(age);
      end
    end
  end

  // Unknown or unreadable words count as the highest rate. A bad rate or base word makes both
  // unknown, so that no highest base is left above its highest rate.
  always_comb begin
    newest_rate  = UNKNOWN;
    newest_bases = UNKNOWN;
    if (known[newest_slot][pick]) begin
      newest_rate  = set_valid_to[pick] ? set_rate[pick*NUM_CLASSES+:NUM_CLASSES] : '0;
      newest_bases = set_valid_to[pick] ? set_base[pick] : '0;
    end
    read_rate = UNKNOWN;
    read_base = UNKNOWN;
    if (known[read_slot][cur_src]) begin
      read_rate = (rate_bad || base_bad) ? UNKNOWN : rate_word;
      read_base = (rate_bad || base_bad) ? UNKNOWN : base_word;
    end
  end

  // Fold the echoed set and every newer set that has been released
  assign newest_fold = (start_age == '0) || released[newest_slot];
  assign data_fold = (PERIOD_W'(data_step) == cur_age) ||
      (PERIOD_W'(data_step) < cur_age && data_released);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b0;
      step <= '0;
      cur_src <= '0;
      cur_age <= '0;
      acc_rate <= '0;
      acc_base <= '0;
      read_valid <= 1'b0;
      read_slot <= '0;
      read_step <= '0;
      data_valid <= 1'b0;
      data_step <= '0;
      data_released <= 1'b0;
      data_rate <= '0;
      data_base <= '0;
      upd_valid <= 1'b0;
      upd_src <= '0;
      upd_high <= '0;
      upd_base <= '0;
    end else begin
      read_valid <= rd_en;
      read_slot <= rd_slot;
      read_step <= start ? STEP_W'(1) : step + 1'b1;
      upd_valid <= 1'b0;

      // Register the decoded words
      data_valid <= read_valid;
      data_step <= read_step;
      data_released <= released[read_slot];
      data_rate <= read_rate;
      data_base <= read_base;

      // Step through the older sets
      if (start) begin
        busy <= 1'b1;
        step <= STEP_W'(1);
        cur_src <= pick;
        cur_age <= start_age;
      end else if (busy) begin
        step <= step + 1'b1;
        if (32'(step) == FAB_HISTORY - 1) busy <= 1'b0;
      end

      // Start with the newest set, or fold in an older one. A lookup can start in the cycle of the
      // previous one's last fold, so the start must take precedence here. That fold reaches the
      // result below directly.
      if (start) begin
        acc_rate <= newest_fold ? newest_rate : '0;
        acc_base <= newest_fold ? newest_bases : '0;
      end else if (data_valid && data_fold) begin
        acc_rate <= word_max(acc_rate, data_rate);
        acc_base <= word_max(acc_base, data_base);
      end

      // Give the result after the last fold, for an echo of a set that is still kept
      if (data_valid && 32'(data_step) == FAB_HISTORY - 1) begin
        upd_src   <= cur_src;
        upd_valid <= set_valid && (cur_age < PERIOD_W'(FAB_HISTORY));
        upd_high  <= data_fold ? word_max(acc_rate, data_rate) : acc_rate;
        upd_base  <= data_fold ? word_max(acc_base, data_base) : acc_base;
      end
    end
  end

  // Rates and bases of the kept sets, one word per slot and input
  logic [NUM_RAMS-1:0] ram_init_done;
  logic [NUM_RAMS-1:0] unused_rvalid;
  logic [NUM_RAMS-1:0] unused_corr;

  mzp_ram_tp #(
      .DATA_W(WORD_W),
      .DEPTH (DEPTH),
      .RAM_ID(RAM_ID_BASE)
  ) u_rates (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_en      (copy_active),
      .wr_addr    ({copy_slot, copy_port}),
      .wr_data    (copy_rates),
      .rd_en      (rd_en),
      .rd_addr    (rd_addr),
      .rvalid     (unused_rvalid[0]),
      .rdata      (rate_word),
      .rerr_corr  (unused_corr[0]),
      .rerr_uncorr(rate_bad),
      .ctl        (ram_ctl),
      .err        (ram_err[0]),
      .init_done  (ram_init_done[0])
  );

  mzp_ram_tp #(
      .DATA_W(WORD_W),
      .DEPTH (DEPTH),
      .RAM_ID(RAM_ID_BASE + 1)
  ) u_bases (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_en      (copy_active),
      .wr_addr    ({copy_slot, copy_port}),
      .wr_data    (copy_bases),
      .rd_en      (rd_en),
      .rd_addr    (rd_addr),
      .rvalid     (unused_rvalid[1]),
      .rdata      (base_word),
      .rerr_corr  (unused_corr[1]),
      .rerr_uncorr(base_bad),
      .ctl        (ram_ctl),
      .err        (ram_err[1]),
      .init_done  (ram_init_done[1])
  );

  assign init_done = &ram_init_done;

  logic unused;
  assign unused = ^{unused_rvalid, unused_corr};

  // Assertions
  a_copy_done :
  assert property (@(posedge clk) disable iff (!rst_n) new_set |-> !copy_active);
  a_read_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      copy_active && rd_en |-> rd_slot != copy_slot);
  a_one_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy && !read_valid &&
      (!data_valid || 32'(data_step) == FAB_HISTORY - 1));
  a_start_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) start |=> acc_rate == ($past(
      newest_fold
  ) ? $past(
      newest_rate
  ) : '0) && acc_base == ($past(
      newest_fold
  ) ? $past(
      newest_bases
  ) : '0));
  if (FAB_HISTORY < 2) begin : g_history_check
    $error("a lookup reads at least one older set");
  end

endmodule
