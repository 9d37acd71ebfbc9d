// Fabric rate exchange

module mzp_fabsched_xchg #(
    parameter mzp_pkg::mzp_cfg_t CFG = mzp_pkg::MZP_CFG_DEFAULT,
    parameter int unsigned RAM_ID_BASE = mzp_pkg::RAMID_FABSCHED_EXT_BASE,
    localparam int unsigned NUM_RAMS = 3,
    localparam int unsigned NUM_PORTS = CFG.num_fab_ports,
    localparam int unsigned NUM_CLASSES = mzp_fabsched_pkg::FAB_CLASSES,
    localparam int unsigned NUM_VOQ = NUM_PORTS * NUM_CLASSES,
    localparam int unsigned NUM_MUL = (NUM_PORTS > 16) ? 2 : 1,
    localparam int unsigned RATE_W = mzp_fabsched_pkg::FAB_RATE_W,
    localparam int unsigned BACKLOG_W = mzp_fabsched_pkg::FAB_BACKLOG_W,
    localparam int unsigned PERIOD_W = mzp_fabsched_pkg::FAB_PERIOD_W
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 run,
    input  mzp_pkg::mzp_ram_ctl_t                ram_ctl,
    output mzp_pkg::mzp_ram_err_t [NUM_RAMS-1:0] ram_err,
    output logic                                 init_done,

    // Settings
    input logic                                      enable,
    input logic [mzp_pkg::PORT_W-1:0]                port_id,
    input logic [         RATE_W-1:0]                capacity,
    input logic [        NUM_VOQ-1:0][   RATE_W-1:0] own_reserved,
    input logic [        NUM_VOQ-1:0][BACKLOG_W-1:0] own_backlog,

    // A reservation write: high for one cycle while own_reserved[res_voq] holds the new value
    input logic                       res_write,
    input logic [$clog2(NUM_VOQ)-1:0] res_voq,

    // Control cells to output segmentation
    output logic                            ctrl_valid,
    input  logic                            ctrl_ready,
    output logic [ mzp_pkg::CELL_HDR_W-1:0] ctrl_hdr,
    output logic [mzp_pkg::CELL_DATA_W-1:0] ctrl_data,
    input  logic [           NUM_PORTS-1:0] dst_credit_ok,

    // Control cells from reassembly
    input logic                            rx_valid,
    input logic [ mzp_pkg::CELL_HDR_W-1:0] rx_hdr,
    input logic [mzp_pkg::CELL_DATA_W-1:0] rx_data,

    // Rates applied by this port as an input
    output logic [NUM_VOQ-1:0][RATE_W-1:0] applied,

    // Status
    output logic [PERIOD_W-1:0]             period,
    output logic [PERIOD_W-1:0]             released_num,
    output logic                            released_valid,
    output logic [ NUM_VOQ-1:0][RATE_W-1:0] set_rate,
    output logic                            sent_pulse,
    output logic                            lost_pulse,
    output logic                            rcvd_pulse,
    output logic                            release_pulse,
    output logic                            fallback_pulse,
    output logic [         8:0]             alloc_cycles
);

  import mzp_pkg::*;
  import mzp_fabsched_pkg::*;

  localparam int unsigned VOQ_IDX_W = $clog2(NUM_VOQ);
  localparam int unsigned PORT_IDX_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam logic [RATE_W-1:0] UNKNOWN = '1;
  localparam int unsigned OUT_SILENT_W = $clog2(FAB_COUNTED_PERIODS + 1);
  localparam int unsigned SET_AGE_W = PERIOD_W;
  localparam int unsigned LATE_W = $clog2(FAB_LATE_REPORT_PERIODS + 1);
  localparam logic [LATE_W-1:0] LATE_LAST = LATE_W'(FAB_LATE_REPORT_PERIODS);
  localparam int unsigned GUARD_W = $clog2(FAB_NUMBER_GUARD_PERIODS + 1);
  localparam int unsigned RESTART_W = $clog2(FAB_RESTART_PERIODS);
  localparam logic [RESTART_W-1:0] RESTART_LAST = RESTART_W'(FAB_RESTART_PERIODS - 1);
  localparam int unsigned KEPT_RAMS = 2;
  localparam int unsigned RAM_BACKLOG = KEPT_RAMS;

  function automatic logic [RATE_W-1:0] rate_max(logic [RATE_W-1:0] a, logic [RATE_W-1:0] b);
    return (a > b) ? a : b;
  endfunction

  function automatic logic [RATE_W-1:0] rate_min(logic [RATE_W-1:0] a, logic [RATE_W-1:0] b);
    return (a < b) ? a : b;
  endfunction

  // Period counter
  logic [7:0] cycle;
  logic boundary;
  logic alloc_start;

  assign boundary = run && enable && (cycle == 8'hFF);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= '0;
      period <= '0;
      alloc_start <= 1'b0;
    end else begin
      alloc_start <= boundary;
      // Restart the period whenever the exchange is stopped
      if (!enable) cycle <= '0;
      else if (run) cycle <= cycle + 1'b1;
      if (boundary) period <= period + 1'b1;
    end
  end

  // Output side: reports, snapshot, rate sets and the release rule
  logic [NUM_VOQ-1:0][RATE_W-1:0] rep_reserved;
  logic [NUM_VOQ-1:0][RATE_W-1:0] snap_reserved;
  logic [NUM_VOQ-1:0][RATE_W-1:0] next_rate;
  logic [NUM_VOQ-1:0][RATE_W-1:0] high;
  logic [NUM_VOQ-1:0][RATE_W-1:0] base_bound;
  logic [NUM_PORTS-1:0] snap_counted;
  logic [NUM_PORTS-1:0][OUT_SILENT_W-1:0] out_silent;
  logic [NUM_PORTS-1:0] synced;
  logic [NUM_PORTS-1:0] rates_valid_to;
  logic [PERIOD_W-1:0] set_num;
  logic set_valid;
  logic set_oversub;
  logic [NUM_PORTS-1:0] set_counted;
  logic [NUM_PORTS-1:0] set_valid_to;
  logic set_released;
  logic [RATE_W-1:0] set_capacity;
  logic [RATE_W-1:0] next_capacity;
  logic next_valid;
  logic next_oversub;
  logic [NUM_PORTS-1:0] zeroed;
  logic [RESTART_W-1:0] restart;
  logic [RATE_W-1:0] released_capacity;

  // Report numbers of the newest reports, the snapshot and the held set, and whether a report has
  // arrived since reset
  logic [NUM_PORTS-1:0][PERIOD_W-1:0] rep_period;
  logic [NUM_PORTS-1:0][PERIOD_W-1:0] snap_period;
  logic [NUM_PORTS-1:0][PERIOD_W-1:0] set_report;
  logic [NUM_PORTS-1:0] rep_heard;
  logic [NUM_PORTS-1:0] snap_heard;
  logic [NUM_PORTS-1:0] set_heard;
  logic [SET_AGE_W-1:0] set_age;

  // Number of the last set held for long, and the periods since it was last sent
  logic long_used;
  logic [PERIOD_W-1:0] long_num;
  logic [GUARD_W-1:0] long_since;

  // Periods since the cells last carried a released set with valid rates to each input, and the
  // inputs that a late report without an echo showed deaf to this output
  logic [NUM_PORTS-1:0][LATE_W-1:0] carried_since;
  logic [NUM_PORTS-1:0] deaf;

  // Raise of the highest rates and bases in the cycle after a boundary
  logic raise_now;
  logic raise_release;
  logic raise_first;
  logic own_take;
  logic [NUM_VOQ-1:0][RATE_W-1:0] set_base;
  logic [NUM_VOQ-1:0][RATE_W-1:0] raised_base;

  // Input side, toward every output
  logic [NUM_PORTS-1:0][PERIOD_W-1:0] echo_num;
  logic [NUM_PORTS-1:0] echo_ok;
  logic [NUM_PORTS-1:0] zero_held;

  // Allocator
  logic [NUM_MUL-1:0] rate_we;
  logic [NUM_MUL-1:0][VOQ_IDX_W-1:0] rate_voq;
  logic [NUM_MUL-1:0][RATE_W-1:0] rate_value;
  logic alloc_done;
  logic alloc_oversub;
  logic alloc_busy;
  logic backlog_rd_en;
  logic [PORT_IDX_W-1:0] backlog_rd_port;
  logic [NUM_CLASSES-1:0][BACKLOG_W-1:0] backlog_word;

  mzp_fabsched_alloc #(
      .CFG(CFG)
  ) u_alloc (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (alloc_start),
      .capacity       (capacity),
      .snap_reserved  (snap_reserved),
      .backlog_rd_en  (backlog_rd_en),
      .backlog_rd_port(backlog_rd_port),
      .backlog_word   (backlog_word),
      .snap_counted   (snap_counted),
      .rate_we        (rate_we),
      .rate_voq       (rate_voq),
      .rate           (rate_value),
      .done           (alloc_done),
      .oversub        (alloc_oversub),
      .busy           (alloc_busy)
  );

  // Count the cycles of each pass
  logic [8:0] alloc_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_count  <= '0;
      alloc_cycles <= '0;
    end else if (alloc_start) begin
      alloc_count <= 9'd1;
    end else if (alloc_busy) begin
      alloc_count <= alloc_count + 1'b1;
      if (alloc_done) alloc_cycles <= alloc_count + 1'b1;
    end
  end

  // Control cells in both directions
  logic rx_use;
  logic [PORT_IDX_W-1:0] rx_src;
  fab_cc_t rx_cc;

  mzp_fabsched_xchg_cells #(
      .CFG(CFG)
  ) u_cells (
      .clk           (clk),
      .rst_n         (rst_n),
      .run           (run),
      .enable        (enable),
      .boundary      (boundary),
      .period        (period),
      .port_id       (port_id),
      .rx_valid      (rx_valid),
      .rx_hdr        (rx_hdr),
      .rx_data       (rx_data),
      .rx_use        (rx_use),
      .rx_src        (rx_src),
      .rx_cc         (rx_cc),
      .set_num       (set_num),
      .set_valid     (set_valid),
      .set_oversub   (set_oversub),
      .set_age       (set_age),
      .set_counted   (set_counted),
      .set_heard     (set_heard),
      .set_report    (set_report),
      .set_rate      (set_rate),
      .released_num  (released_num),
      .released_valid(released_valid),
      .rates_valid_to(rates_valid_to),
      .echo_num      (echo_num),
      .echo_ok       (echo_ok),
      .zero_held     (zero_held),
      .own_backlog   (own_backlog),
      .own_reserved  (own_reserved),
      .ctrl_valid    (ctrl_valid),
      .ctrl_ready    (ctrl_ready),
      .ctrl_hdr      (ctrl_hdr),
      .ctrl_data     (ctrl_data),
      .dst_credit_ok (dst_credit_ok),
      .sent_pulse    (sent_pulse),
      .lost_pulse    (lost_pulse)
  );

  // Input side: applied rates, bases, acknowledged reservations, silence and echoes
  mzp_fabsched_xchg_in #(
      .CFG(CFG)
  ) u_in (
      .clk           (clk),
      .rst_n         (rst_n),
      .boundary      (boundary),
      .period        (period),
      .port_id       (port_id),
      .own_reserved  (own_reserved),
      .res_write     (res_write),
      .res_voq       (res_voq),
      .rx_use        (rx_use),
      .rx_src        (rx_src),
      .rx_cc         (rx_cc),
      .own_take      (own_take),
      .own_released  (raise_release),
      .set_rate      (set_rate),
      .applied       (applied),
      .echo_num      (echo_num),
      .echo_ok       (echo_ok),
      .zero_held     (zero_held),
      .fallback_pulse(fallback_pulse)
  );

  // Kept sets and the lookups of the highest rates and bases that echoes ask for. A lookup takes
  // six cycles and ends before the boundary cycle.
  logic new_set;
  logic release_set;
  logic look_start_ok;
  logic look_req;
  logic upd_valid;
  logic [PORT_IDX_W-1:0] upd_src;
  logic [NUM_CLASSES-1:0][RATE_W-1:0] upd_high;
  logic [NUM_CLASSES-1:0][RATE_W-1:0] upd_base;

  // Boundary values
  logic [NUM_PORTS-1:0][OUT_SILENT_W-1:0] out_silent_next;
  logic [NUM_PORTS-1:0] synced_next;
  logic [NUM_PORTS-1:0] recent_next;
  logic [NUM_PORTS-1:0] first_valid;
  logic [NUM_PORTS-1:0] valid_next;
  logic [PERIOD_W-1:0] new_num;
  logic number_taken;
  logic carried_released;
  logic held_ok;
  logic next_ok;
  logic replace;
  logic release_now;
  logic [NUM_VOQ-1:0][RATE_W-1:0] carried_rate;
  logic [NUM_PORTS-1:0] counted_next;
  logic [NUM_VOQ-1:0][RATE_W-1:0] next_base;

  logic [NUM_PORTS-1:0] port_onehot;

  assign port_onehot = NUM_PORTS'(1) << port_id;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      out_silent_next[p] = (out_silent[p] < OUT_SILENT_W'(FAB_COUNTED_PERIODS)) ?
          out_silent[p] + 1'b1 : out_silent[p];
      synced_next[p] = synced[p] && (out_silent_next[p] < OUT_SILENT_W'(FAB_COUNTED_PERIODS));
      recent_next[p] = out_silent_next[p] < OUT_SILENT_W'(FAB_FALLBACK_PERIODS);
      first_valid[p] = snap_counted[p] ? deaf[p] : synced_next[p];
      counted_next[p] = (PORT_W'(p) != port_id) &&
          (out_silent_next[p] >= OUT_SILENT_W'(FAB_COUNTED_PERIODS) || deaf[p]);
    end

    // Base that an input takes from the new set, with the reservation it last reported
    for (int v = 0; v < NUM_VOQ; v++) begin
      next_base[v] = next_oversub ? next_rate[v] : rate_min(snap_reserved[v], next_rate[v]);
    end
    // Check the held set and the finished one against the highest rates, leaving out the inputs
    // that each counts at base
    held_ok = set_valid && released_valid && !set_released;
    next_ok = next_valid;
    for (int v = 0; v < NUM_VOQ; v++) begin
      if (PORT_W'(v / NUM_CLASSES) != port_id) begin
        if (!set_counted[v/NUM_CLASSES] && high[v] > set_rate[v]) held_ok = 1'b0;
        if (!snap_counted[v/NUM_CLASSES] && high[v] > next_rate[v]) next_ok = 1'b0;
      end
    end

    // Replace the held set before the first release, after its release, and when the finished set
    // counts at base an input that the held set does not, gives valid rates to an input that the
    // held set does not or was computed for a lower capacity
    replace = next_valid && (!released_valid || set_released ||
        (snap_counted & ~set_counted) != '0 || (first_valid & ~set_valid_to) != '0 ||
        next_capacity < set_capacity);

    // Keep the held set one more period rather than reuse the number of the released set, or of a
    // long-held set whose echoes may still come back, after the period counter has wrapped
    new_num = period + 1'b1;
    number_taken = (released_valid && new_num == released_num) ||
        (long_used && long_since < GUARD_W'(FAB_NUMBER_GUARD_PERIODS) && new_num == long_num) ||
        (set_valid && set_age >= SET_AGE_W'(FAB_LONG_HOLD_PERIODS) && new_num == set_num);
    if (number_taken) replace = 1'b0;
    release_now  = replace ? next_ok : held_ok;
    carried_rate = replace ? next_rate : set_rate;

    // Release the first set after a reset once every other port applies zero, or at the last
    // restart boundary, whatever the highest rates say
    if (!released_valid) begin
      release_now = next_valid && ((zeroed | port_onehot) == '1 || restart == RESTART_LAST);
    end

    // Inputs to which the cells will carry valid rates, a deaf one only with a set that counts it
    // at base, and whether the cells carry a released set
    valid_next = (replace ? first_valid : set_valid_to) & recent_next &
        (~deaf | (replace ? snap_counted : set_counted));
    carried_released = release_now || (!replace && set_released);
  end

  assign new_set = boundary && replace;
  assign release_set = boundary && release_now;
  assign look_start_ok = cycle < 8'hFA;
  assign look_req = rx_use && rx_cc.echo_valid;

  logic kept_init_done;
  logic backlog_init_done;

  assign init_done = kept_init_done && backlog_init_done;

  mzp_fabsched_kept #(
      .CFG        (CFG),
      .RAM_ID_BASE(RAM_ID_BASE)
  ) u_kept (
      .clk        (clk),
      .rst_n      (rst_n),
      .ram_ctl    (ram_ctl),
      .ram_err    (ram_err[KEPT_RAMS-1:0]),
      .init_done  (kept_init_done),
      .new_set    (new_set),
      .new_num    (new_num),
      .new_valid  (first_valid),
      .new_base   (next_base),
      .set_valid  (set_valid),
      .set_rate   (set_rate),
      .newest_base(set_base),
      .release_set(release_set),
      .start_ok   (look_start_ok),
      .req_valid  (look_req),
      .req_src    (rx_src),
      .req_echo   (rx_cc.echo),
      .upd_valid  (upd_valid),
      .upd_src    (upd_src),
      .upd_high   (upd_high),
      .upd_base   (upd_base)
  );

  // Bases after a raise: the set's base for every input to which the cells carry valid rates
  always_comb begin
    for (int v = 0; v < NUM_VOQ; v++) begin
      raised_base[v] = rates_valid_to[v/NUM_CLASSES] ? rate_max(base_bound[v], set_base[v]) :
          base_bound[v];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rep_reserved <= '0;
      snap_reserved <= '0;
      next_rate <= '0;
      next_valid <= 1'b0;
      next_oversub <= 1'b0;
      set_rate <= '0;
      set_num <= '0;
      set_valid <= 1'b0;
      set_oversub <= 1'b0;
      set_counted <= '0;
      set_valid_to <= '0;
      set_released <= 1'b0;
      set_capacity <= '0;
      released_num <= '0;
      released_valid <= 1'b0;
      high <= {NUM_VOQ{UNKNOWN}};
      base_bound <= '0;
      zeroed <= '0;
      restart <= '0;
      released_capacity <= '0;
      rep_period <= '0;
      snap_period <= '0;
      set_report <= '0;
      rep_heard <= '0;
      snap_heard <= '0;
      set_heard <= '0;
      set_age <= '0;
      long_used <= 1'b0;
      long_num <= '0;
      long_since <= '0;
      carried_since <= '0;
      deaf <= '0;
      raise_now <= 1'b0;
      raise_release <= 1'b0;
      raise_first <= 1'b0;
      own_take <= 1'b0;
      snap_counted <= '0;
      out_silent <= '0;
      synced <= '0;
      rates_valid_to <= '0;
      release_pulse <= 1'b0;
    end else begin
      release_pulse <= 1'b0;
      own_take      <= 1'b0;
      raise_now     <= 1'b0;
      raise_release <= 1'b0;

      // Take the allocator's rates
      for (int l = 0; l < NUM_MUL; l++) begin
        if (rate_we[l]) next_rate[rate_voq[l]] <= rate_value[l];
      end
      if (alloc_done) begin
        next_valid   <= 1'b1;
        next_oversub <= alloc_oversub;
      end

      if (boundary) begin
        // Snapshot for the next pass, this port's own VOQs to itself included. An input counted at
        // its base gets the highest base it may fall back to, which the allocator takes out of the
        // capacity first.
        snap_counted <= counted_next;
        snap_period  <= rep_period;
        snap_heard   <= rep_heard;
        for (int v = 0; v < NUM_VOQ; v++) begin
          if (PORT_W'(v / NUM_CLASSES) == port_id) snap_reserved[v] <= own_reserved[v];
          else if (counted_next[v/NUM_CLASSES]) snap_reserved[v] <= base_bound[v];
          else snap_reserved[v] <= rep_reserved[v];
        end

        // Count the boundaries since reset until the first release
        if (!released_valid && restart != RESTART_LAST) restart <= restart + 1'b1;

        // Silence of every input toward this output
        out_silent <= out_silent_next;
        synced <= synced_next;

        // Decide the period's valid rates, and count the periods since each input got a released
        // set with them
        rates_valid_to <= valid_next;
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (carried_released && valid_next[p]) carried_since[p] <= '0;
          else if (carried_since[p] != LATE_LAST) carried_since[p] <= carried_since[p] + 1'b1;
        end

        // Newest set, which replaces the held set or is dropped, and the age of the held set
        next_valid <= 1'b0;
        if (set_age != '1) set_age <= set_age + 1'b1;
        if (long_since != GUARD_W'(FAB_NUMBER_GUARD_PERIODS)) long_since <= long_since + 1'b1;
        if (replace) begin
          set_rate <= next_rate;
          set_num <= new_num;
          set_valid <= 1'b1;
          set_oversub <= next_oversub;
          set_counted <= snap_counted;
          set_valid_to <= first_valid;
          set_released <= 1'b0;
          set_capacity <= next_capacity;
          set_report <= snap_period;
          set_heard <= snap_heard;
          set_age <= '0;
          if (set_valid && set_age >= SET_AGE_W'(FAB_LONG_HOLD_PERIODS)) begin
            long_used  <= 1'b1;
            long_num   <= set_num;
            long_since <= GUARD_W'(1);
          end
        end

        // Release the set that the cells carry from now on. Raise the highest rates and bases to a
        // released set in the cycle after every boundary that leaves the cells carrying it.
        raise_now <= carried_released;
        raise_release <= release_now;
        raise_first <= release_now && !released_valid;
        if (release_now) begin
          released_num <= replace ? new_num : set_num;
          released_valid <= 1'b1;
          released_capacity <= replace ? next_capacity : set_capacity;
          release_pulse <= 1'b1;
          set_released <= 1'b1;
        end

        // This port's own VOQs take the carried set in the next cycle
        own_take <= replace || release_now;
      end

      // Raise the highest rates and bases to the released set, which the held set's registers
      // hold from the boundary on. An input counted at base enters the next snapshot with its
      // raised base.
      if (raise_now) begin
        for (int v = 0; v < NUM_VOQ; v++) begin
          if (raise_first || (raise_release && set_counted[v/NUM_CLASSES])) high[v] <= set_rate[v];
          else if (rates_valid_to[v/NUM_CLASSES]) high[v] <= rate_max(high[v], set_rate[v]);
          base_bound[v] <= raised_base[v];
          if (PORT_W'(v / NUM_CLASSES) != port_id && snap_counted[v/NUM_CLASSES]) begin
            snap_reserved[v] <= raised_base[v];
          end
        end
      end

      // Lower the highest rate and base of one input to what its echo allows
      if (upd_valid) begin
        for (int k = 0; k < NUM_CLASSES; k++) begin
          high[upd_src*NUM_CLASSES+k] <= rate_min(high[upd_src*NUM_CLASSES+k], upd_high[k]);
          base_bound[upd_src*NUM_CLASSES+k] <= rate_min(
              base_bound[upd_src*NUM_CLASSES+k], upd_base[k]
          );
        end
      end

      // A received cell: the report of its sender as an input
      if (rx_use) begin
        out_silent[rx_src] <= '0;
        if (rx_cc.zero && !released_valid) zeroed[rx_src] <= 1'b1;
        rep_period[rx_src] <= rx_cc.period;
        rep_heard[rx_src]  <= 1'b1;
        for (int k = 0; k < NUM_CLASSES; k++) begin
          rep_reserved[rx_src*NUM_CLASSES+k] <= rx_cc.reserved[k];
        end
        if (!rx_cc.echo_valid) synced[rx_src] <= 1'b1;

        // A report without an echo long after the input's last released set shows it deaf, so it
        // is left its highest base and counted at base until it echoes a set again
        if (rx_cc.echo_valid) deaf[rx_src] <= 1'b0;
        if (!rx_cc.echo_valid && carried_since[rx_src] == LATE_LAST) begin
          deaf[rx_src] <= 1'b1;
          for (int k = 0; k < NUM_CLASSES; k++) begin
            high[rx_src*NUM_CLASSES+k] <= base_bound[rx_src*NUM_CLASSES+k];
          end
        end
      end
    end
  end

  assign rcvd_pulse = rx_use;

  // Reported backlogs in two banks. Each input's snapshot stays in one bank for the period after
  // the boundary while its reports go to the other, and the boundary takes the bank of its newest
  // report as the snapshot, so no table is copied at the boundary.
  logic [NUM_PORTS-1:0] snap_bank;
  logic [NUM_PORTS-1:0] report_bank;
  logic [NUM_CLASSES-1:0][BACKLOG_W-1:0] own_snap;
  logic backlog_rvalid;
  logic [NUM_CLASSES-1:0][BACKLOG_W-1:0] backlog_rdata;
  logic backlog_corr;
  logic backlog_bad;
  logic [PORT_IDX_W-1:0] word_port;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_bank <= '0;
      report_bank <= '0;
      own_snap <= '0;
    end else begin
      if (rx_use) report_bank[rx_src] <= !snap_bank[rx_src];
      if (boundary) begin
        snap_bank <= report_bank;
        own_snap  <= own_backlog[port_id*NUM_CLASSES+:NUM_CLASSES];
      end
    end
  end

  mzp_ram_tp #(
      .DATA_W(NUM_CLASSES * BACKLOG_W),
      .DEPTH (2 * NUM_PORTS),
      .RAM_ID(RAM_ID_BASE + RAM_BACKLOG)
  ) u_backlog (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_en      (rx_use),
      .wr_addr    ({!snap_bank[rx_src], rx_src}),
      .wr_data    (rx_cc.backlog),
      .rd_en      (backlog_rd_en),
      .rd_addr    ({snap_bank[backlog_rd_port], backlog_rd_port}),
      .rvalid     (backlog_rvalid),
      .rdata      (backlog_rdata),
      .rerr_corr  (backlog_corr),
      .rerr_uncorr(backlog_bad),
      .ctl        (ram_ctl),
      .err        (ram_err[RAM_BACKLOG]),
      .init_done  (backlog_init_done)
  );

  // Hand the allocator its word a cycle later. This port's own VOQs take the boundary's backlogs,
  // and an input counted at base or an uncorrectable word has none, which can only lower rates.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_port <= '0;
      backlog_word <= '0;
    end else begin
      if (backlog_rd_en) word_port <= backlog_rd_port;
      if (PORT_W'(word_port) == port_id) backlog_word <= own_snap;
      else if (snap_counted[word_port] || backlog_bad) backlog_word <= '0;
      else backlog_word <= backlog_rdata;
    end
  end

  logic backlog_unused;
  assign backlog_unused = ^{backlog_rvalid, backlog_corr};

  // Assertions
  a_alloc_in_period :
  assert property (@(posedge clk) disable iff (!rst_n) boundary |-> !alloc_busy);
  a_lookup_in_period :
  assert property (@(posedge clk) disable iff (!rst_n) upd_valid |-> !boundary);
  a_backlog_read_timely :
  assert property (@(posedge clk) disable iff (!rst_n) backlog_rd_en |=> backlog_rvalid);

  // Capacity of the pass
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) next_capacity <= '0;
    else if (alloc_start) next_capacity <= capacity;
  end

  // A released set fits the capacity it was computed for, unless that capacity is below the one of
  // the previous release, because the bases of silent inputs may then pass it
  logic [RATE_W+VOQ_IDX_W-1:0] carried_total;
  logic [RATE_W-1:0] carried_capacity;

  always_comb begin
    carried_total = '0;
    for (int v = 0; v < NUM_VOQ; v++) carried_total += (RATE_W + VOQ_IDX_W)'(carried_rate[v]);
    carried_capacity = replace ? next_capacity : set_capacity;
  end

  // The inputs that a finished set does not count at base get at most what the counted bases
  // leave of its capacity
  logic [RATE_W+VOQ_IDX_W-1:0] fixed_total;
  logic [RATE_W+VOQ_IDX_W-1:0] free_total;

  always_comb begin
    fixed_total = '0;
    free_total  = '0;
    for (int v = 0; v < NUM_VOQ; v++) begin
      if (snap_counted[v/NUM_CLASSES]) fixed_total += (RATE_W + VOQ_IDX_W)'(next_rate[v]);
      else free_total += (RATE_W + VOQ_IDX_W)'(next_rate[v]);
    end
  end

  a_free_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      boundary && next_valid |-> free_total + fixed_total <= (RATE_W + VOQ_IDX_W)'(next_capacity) ||
      free_total == '0);
  a_release_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      boundary && release_now |-> carried_total <= (RATE_W + VOQ_IDX_W)'(carried_capacity) ||
      (released_valid && carried_capacity < released_capacity));
  a_held_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      boundary && release_now && !replace |-> set_valid && !set_released);

  // Highest rates rise only after a boundary that leaves the cells carrying a released set, a
  // release leaves no input that it does not count at base above its rate in the set, and no
  // highest base passes its highest rate
  logic [NUM_VOQ-1:0][RATE_W-1:0] high_before;
  logic high_rose;
  logic high_above_set;
  logic base_above_high;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) high_before <= {NUM_VOQ{UNKNOWN}};
    else high_before <= high;
  end

  always_comb begin
    high_rose = 1'b0;
    high_above_set = 1'b0;
    base_above_high = 1'b0;
    for (int v = 0; v < NUM_VOQ; v++) begin
      if (high[v] > high_before[v]) high_rose = 1'b1;
      if (base_bound[v] > high[v]) base_above_high = 1'b1;
      if (PORT_W'(v / NUM_CLASSES) != port_id && !set_counted[v/NUM_CLASSES] &&
          high[v] > set_rate[v]) begin
        high_above_set = 1'b1;
      end
    end
  end

  a_high_rises_at_release :
  assert property (@(posedge clk) disable iff (!rst_n) high_rose |-> $past(raise_now));
  a_release_covers_high :
  assert property (@(posedge clk) disable iff (!rst_n)
      raise_release && !raise_first |-> !high_above_set);
  a_base_within_high :
  assert property (@(posedge clk) disable iff (!rst_n) !base_above_high);
  a_raise_alone :
  assert property (@(posedge clk) disable iff (!rst_n) raise_now |-> !upd_valid && !boundary);

endmodule
