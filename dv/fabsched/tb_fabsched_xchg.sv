// Rate exchange and allocator testbench

module tb_fabsched_xchg_core #(
    parameter int unsigned PORTS = 16
);
  import mzp_pkg::*;
  import mzp_fabsched_pkg::*;

  localparam mzp_cfg_t CFG = '{
      num_if: MZP_CFG_DEFAULT.num_if,
      num_fab_ports: PORTS,
      num_classes: MZP_CFG_DEFAULT.num_classes,
      num_flows: MZP_CFG_DEFAULT.num_flows,
      num_rules: MZP_CFG_DEFAULT.num_rules,
      num_chunks: MZP_CFG_DEFAULT.num_chunks,
      num_desc: MZP_CFG_DEFAULT.num_desc,
      route_node_words: MZP_CFG_DEFAULT.route_node_words,
      route_root_bits: MZP_CFG_DEFAULT.route_root_bits,
      num_mc_groups: MZP_CFG_DEFAULT.num_mc_groups,
      num_proc_queues: MZP_CFG_DEFAULT.num_proc_queues,
      free_cache_depth: MZP_CFG_DEFAULT.free_cache_depth,
      rob_beats: MZP_CFG_DEFAULT.rob_beats,
      rd_outstanding: MZP_CFG_DEFAULT.rd_outstanding,
      commit_depth: MZP_CFG_DEFAULT.commit_depth,
      reorder_depth: MZP_CFG_DEFAULT.reorder_depth,
      fab_rx_fifo_cells: MZP_CFG_DEFAULT.fab_rx_fifo_cells
  };
  localparam int unsigned NV = PORTS * 8;
  localparam int unsigned SELF = 0;

  // Loop bounds of the period tasks. They are variables, so that Verilator keeps each loop as a
  // loop instead of copying its body for every port into every call of run_periods.
  int peer_count = PORTS;
  int voq_count = NV;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  mzp_ram_ctl_t ram_ctl;
  mzp_ram_err_t [2:0] ram_err;
  logic init_done;
  logic enable;
  logic [15:0] capacity;
  logic [NV-1:0][15:0] own_reserved;
  logic [NV-1:0][23:0] own_backlog;
  logic res_write;
  logic [$clog2(NV)-1:0] res_voq;
  logic ctrl_valid;
  logic ctrl_ready;
  logic [CELL_HDR_W-1:0] ctrl_hdr;
  logic [CELL_DATA_W-1:0] ctrl_data;
  logic [PORTS-1:0] dst_credit_ok;
  logic rx_valid;
  logic [CELL_HDR_W-1:0] rx_hdr;
  logic [CELL_DATA_W-1:0] rx_data;
  logic [NV-1:0][15:0] applied;
  logic [7:0] period;
  logic [7:0] released_num;
  logic released_valid;
  logic [NV-1:0][15:0] set_rate;
  logic sent_pulse;
  logic lost_pulse;
  logic rcvd_pulse;
  logic release_pulse;
  logic fallback_pulse;
  logic [8:0] alloc_cycles;

  mzp_fabsched_xchg #(
      .CFG(CFG)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .run           (1'b1),
      .ram_ctl       (ram_ctl),
      .ram_err       (ram_err),
      .init_done     (init_done),
      .enable        (enable),
      .port_id       (PORT_W'(SELF)),
      .capacity      (capacity),
      .own_reserved  (own_reserved),
      .own_backlog   (own_backlog),
      .res_write     (res_write),
      .res_voq       (res_voq),
      .ctrl_valid    (ctrl_valid),
      .ctrl_ready    (ctrl_ready),
      .ctrl_hdr      (ctrl_hdr),
      .ctrl_data     (ctrl_data),
      .dst_credit_ok (dst_credit_ok),
      .rx_valid      (rx_valid),
      .rx_hdr        (rx_hdr),
      .rx_data       (rx_data),
      .applied       (applied),
      .period        (period),
      .released_num  (released_num),
      .released_valid(released_valid),
      .set_rate      (set_rate),
      .sent_pulse    (sent_pulse),
      .lost_pulse    (lost_pulse),
      .rcvd_pulse    (rcvd_pulse),
      .release_pulse (release_pulse),
      .fallback_pulse(fallback_pulse),
      .alloc_cycles  (alloc_cycles)
  );

  // Pacer under test in the pace case
  logic pace_enable;
  logic charge_valid;
  logic charge_packet;
  logic charge_last;
  logic [$clog2(NV)-1:0] charge_voq;
  logic [LEN_W-1:0] charge_len;
  logic [NV-1:0] pace_ok;
  logic [NV-1:0][15:0] pace_rate;

  // Model of the packing: open slot, start held and cells opened per VOQ
  int m_slot[NV];
  bit m_sop[NV];
  longint m_cells[NV];

  mzp_fabsched_pace #(
      .CFG(CFG)
  ) pacer (
      .clk          (clk),
      .rst_n        (rst_n),
      .enable       (pace_enable),
      .burst_cells  (8'd4),
      .applied      (pace_rate),
      .charge_valid (charge_valid),
      .charge_packet(charge_packet),
      .charge_last  (charge_last),
      .charge_voq   (charge_voq),
      .charge_len   (charge_len),
      .pace_ok      (pace_ok)
  );

  // Control cell fields, as the specification lays them out
  typedef struct {
    int unsigned period;
    int unsigned set;
    int unsigned released;
    int unsigned echo;
    bit rates_valid;
    bit released_valid;
    bit echo_valid;
    bit oversub;
    bit zero;
    bit report_valid;
    int unsigned report;
    int unsigned backlog[8];
    int unsigned reserved[8];
    int unsigned rate[8];
  } cell_t;

  function automatic logic [CELL_DATA_W-1:0] pack(cell_t c);
    logic [CELL_DATA_W-1:0] d = '0;
    d[7:0] = 8'(c.period);
    d[15:8] = 8'(c.set);
    d[23:16] = 8'(c.released);
    d[31:24] = 8'(c.echo);
    d[32] = c.rates_valid;
    d[33] = c.released_valid;
    d[34] = c.echo_valid;
    d[35] = c.oversub;
    d[36] = c.zero;
    d[37] = c.report_valid;
    d[47:40] = 8'(c.report);
    for (int k = 0; k < 8; k++) begin
      d[64+24*k+:24] = 24'(c.backlog[k]);
      d[256+16*k+:16] = 16'(c.reserved[k]);
      d[384+16*k+:16] = 16'(c.rate[k]);
    end
    return d;
  endfunction

  function automatic cell_t unpack(logic [CELL_DATA_W-1:0] d);
    cell_t c;
    c.period = d[7:0];
    c.set = d[15:8];
    c.released = d[23:16];
    c.echo = d[31:24];
    c.rates_valid = d[32];
    c.released_valid = d[33];
    c.echo_valid = d[34];
    c.oversub = d[35];
    c.zero = d[36];
    c.report_valid = d[37];
    c.report = d[47:40];
    for (int k = 0; k < 8; k++) begin
      c.backlog[k] = d[64+24*k+:24];
      c.reserved[k] = d[256+16*k+:16];
      c.rate[k] = d[384+16*k+:16];
    end
    return c;
  endfunction

  // Counters seen at the ports
  struct {
    int unsigned releases;
    int unsigned lost;
    int unsigned fallbacks;
    bit last_valid[PORTS];
    bit last_zero[PORTS];
  } u_count;

  initial begin
    u_count.releases = 0;
    u_count.lost = 0;
    u_count.fallbacks = 0;
    for (int j = 0; j < PORTS; j++) begin
      u_count.last_valid[j] = 0;
      u_count.last_zero[j] = 0;
    end
  end

  int errors = 0;
  string test;
  int seed = 1;

  task automatic fail(string msg);
    errors++;
    $display("FAIL: %s", msg);
  endtask

  // Checks that run every cycle or cell print their first five failures each
  int fails_at[int];

  function automatic bit room(int line);
    if (!fails_at.exists(line)) fails_at[line] = 0;
    fails_at[line]++;
    return fails_at[line] <= 5;
  endfunction

  // Peers as inputs of this output: their reports and the rates they apply. Each peer counts its
  // own periods from its own start, and keeps acknowledged reservations toward the block with the
  // periods since its last write (p_res_w holds the written values, p_reserved the test's next
  // ones, which the peer writes at its next boundary).
  int unsigned p_reserved[PORTS][8];
  int unsigned p_backlog[PORTS][8];
  int unsigned p_app[PORTS][8];
  int unsigned d_reserved[PORTS][8];
  int unsigned d_backlog[PORTS][8];
  int unsigned d_report[PORTS];
  int unsigned p_base[PORTS][8];
  int unsigned p_new[PORTS];
  bit p_newok[PORTS];
  bit p_fall[PORTS];
  int p_sil[PORTS];
  bit p_silent[PORTS];
  bit p_mute[PORTS];
  bit p_zero[PORTS];
  int unsigned p_drop_next[PORTS];
  int unsigned p_hear_every[PORTS];
  int p_echo_force[PORTS];
  int unsigned p_hear_count[PORTS];
  longint last_report_cycle[PORTS];
  int unsigned p_period[PORTS];
  int unsigned p_bounds[PORTS];
  int unsigned p_wcount[PORTS];
  int unsigned p_res_w[PORTS][8];
  int unsigned p_rack[PORTS][8];
  int p_acks = 0;

  // Boundaries after an input's reset before it takes an acknowledgment, and the count's ceiling
  localparam int unsigned ACK_OPEN = 124;
  localparam int unsigned WRITE_COUNT_MAX = 255;

  // Peers as outputs toward this input: the sets they send and what the block must apply. A peer
  // names in report the newest of the block's reports that reached it, unless a test holds or
  // forces the number.
  int unsigned q_rate[PORTS][8];
  int unsigned q_set[PORTS];
  bit q_released[PORTS];
  bit q_valid[PORTS];
  bit q_oversub[PORTS];
  bit q_fixed[PORTS];
  int unsigned q_fixed_rate[PORTS];
  int unsigned q_heard[PORTS];
  bit q_heard_ok[PORTS];
  bit q_report_hold[PORTS];
  int q_report_force[PORTS];
  int unsigned q_report_held[PORTS];
  int unsigned x_app[PORTS][8];
  int unsigned x_base[PORTS][8];
  int x_sil[PORTS];
  bit x_fall[PORTS];
  bit x_zero[PORTS];
  bit q_fresh[PORTS];
  bit q_silent[PORTS];

  // The block's acknowledged reservations toward each output, the periods since its last write
  // toward each, and its boundaries since its reset
  int unsigned x_rack[PORTS][8];
  int unsigned x_wcount[PORTS];
  int unsigned x_bounds = 0;
  int x_acks = 0;
  logic [7:0] x_period_seen = '0;

  // Reservation writes of the block, one a cycle, each with its pulse
  typedef struct {
    int unsigned voq;
    int unsigned value;
  } write_item_t;
  write_item_t write_queue[$];

  // Crossing of the fabric: cycles from the block to each peer and from each peer to the block,
  // drawn per cell or once per peer, cells kept in order per peer
  int to_peer_min = 20;
  int to_peer_max = 220;
  int from_peer_min = 0;
  int from_peer_max = 0;
  bit delay_per_peer = 0;
  int p_to_delay[PORTS];
  int p_from_delay[PORTS];
  longint to_last_due[PORTS];
  longint from_last_due[PORTS];

  // Loss settings
  int drop_to_peer_pct = 0;
  int drop_from_peer_pct = 0;

  // Reports sent in the last cycles of a period: at most four a period, the block taking them in
  // its cycles 251 to 254, after the last cycle in which a lookup may start
  int late_pct = 0;
  int late_noecho_pct = 0;

  // Bit flips planted in both banks of the last port's backlog word late in a period, one or two
  // bits, after the pass has ended and before the boundary takes the word into the snapshot
  int backlog_flip = 0;
  bit backlog_none = 0;
  bit p_reset_next[PORTS];
  localparam int unsigned LATE_MAX = 4;
  localparam int unsigned LATE_PUSH = 249;
  int max_sum = 0;
  longint sum_total = 0;
  longint sum_cycles = 0;

  // Cells to deliver: into the block, one per cycle, and to the peers, each after its crossing
  typedef struct {
    longint due;
    int unsigned src;
    bit late;
    logic [CELL_DATA_W-1:0] data;
  } rx_item_t;
  rx_item_t from_queue[PORTS][$];
  rx_item_t rx_queue[$];

  typedef struct {
    longint due;
    int unsigned dst;
    cell_t payload;
  } tx_item_t;
  tx_item_t to_queue[PORTS][$];
  longint now = 0;

  // Cycle of the block's last boundary, and the cycles of its period in which the bench hands it a
  // peer's cell or a reservation write. A cell that crosses later waits for the next period, as
  // for credit, so that the model knows the period and the snapshot in which the block takes it.
  longint boundary_cycle = 0;
  localparam int unsigned RX_FIRST = 4;
  localparam int unsigned RX_LAST = 239;

  // Boundaries since each peer's last report reached the block, counted as the block counts them,
  // and the peers that the newest set counts at base
  int sil_seen[PORTS];
  bit counted_seen[PORTS];
  bit exempt[PORTS];
  logic [7:0] held_seen;
  int releases_checked = 0;
  logic [7:0] period_seen = '0;

  // Zero reports delivered since the last reset of the block, and its first release after it
  bit zero_seen[PORTS];
  int unsigned last_zero_period;
  int first_release = -1;

  // Silent periods after which an output clears rates_valid and counts an input at base
  localparam int FALLBACK = 4;
  localparam int COUNTED = 24;

  // Periods after the last boundary at which the cells carried a released set with valid rates to
  // an input, from which its report without an echo makes it deaf, and periods that a set must be
  // held, and then periods after its last send, for its number to be kept apart
  localparam int NOECHO_PERIODS = 34;
  localparam int LONG_HOLD = 128;
  localparam int LONG_KEEP = 40;

  // Reference model of the block as an output, from the specification's rules for applying and
  // releasing sets: the highest rate and the highest base that each input may still apply, the
  // last four sets sent to each input in the order sent and which of them were released, the held
  // set, and the inputs' silence as the block counts it
  localparam int unsigned UNKNOWN = 16'hFFFF;
  int unsigned m_high[PORTS][8];
  int unsigned m_hbase[PORTS][8];
  bit m_known[4][PORTS];
  bit m_used[4];
  bit m_kept_rel[4];
  int unsigned m_kept_num[4];
  int unsigned m_kept_slot;
  int unsigned m_kept_rate[4][PORTS][8];
  int unsigned m_kept_base[4][PORTS][8];
  int m_sil[PORTS];
  bit m_synced[PORTS];
  bit m_counted[PORTS];
  bit m_deaf[PORTS];
  bit m_ready_valid[PORTS];
  bit m_recent[PORTS];
  bit m_recent_prev[PORTS];
  bit m_deaf_b[PORTS];
  bit m_deaf_b_prev[PORTS];
  bit m_has_report[PORTS];
  bit m_snap_has[PORTS];
  int m_since_carried[PORTS];
  bit m_held_counted[PORTS];
  bit m_held_released;
  int unsigned m_released_num;
  int unsigned m_held_cap;
  int unsigned m_pass_cap;
  int m_replaced = 0;
  int unsigned m_snap_reserved[PORTS][8];
  int unsigned m_snap_report[PORTS];
  int unsigned m_hbase_snap[PORTS][8];
  int m_boundaries;
  int unsigned m_newest;
  int m_newest_first;
  bit m_long_ok;
  int unsigned m_long_num;
  int m_long_last;
  bit m_have_set;
  bit m_released;
  logic [7:0] m_period_seen;

  // Every set the block has made since its reset: the inputs it gives valid rates, the rates and
  // the number of each input's report that it was computed from
  bit m_set_made[256];
  bit m_set_valid[256][PORTS];
  int unsigned m_set_rate[256][PORTS][8];
  int unsigned m_set_report[256][PORTS];
  bit m_set_has[256][PORTS];
  bit m_set_counted[256][PORTS];
  int m_set_first[256];
  int report_unnamed = 0;

  int model_releases = 0;
  int model_held = 0;
  int model_cells = 0;
  int model_reports = 0;
  int model_late_checks = 0;
  int echo_fold_newest = 0;
  int echo_skip_unreleased = 0;

  // The highest rates late in each period. They only fall until the boundary, so a set that gives
  // no input less than them must be released there, whatever echoes arrive in the last cycles.
  localparam int unsigned LATE_PHASE = 224;
  int unsigned m_phase;
  int unsigned m_high_early[PORTS][8];
  bit m_early_ok;
  int late_noecho_reports = 0;

  // Crossing bound of a test in periods (0 where the test checks none): the held set's age and the
  // boundaries between releases must stay within 2D + 3
  int bound_d = 0;

  // Port whose view the model prints at every boundary, from +trace_port
  int trace_port = -1;
  int gap = 0;
  int max_gap = 0;
  int max_age = 0;

  // A VOQ of class 0 watched from the first report of a backlog that reaches the block, through
  // the snapshot that holds it, to the first cycle its port applies a rate for it
  int watch_port = -1;
  longint watch_report_cycle = -1;
  longint watch_snap_cycle = -1;
  longint watch_reach_cycle = -1;
  int unsigned watch_reach_rate = 0;

  always @(posedge clk) now <= now + 1;

  function automatic int unsigned umax(int unsigned a, int unsigned b);
    return (a > b) ? a : b;
  endfunction

  function automatic int unsigned umin(int unsigned a, int unsigned b);
    return (a < b) ? a : b;
  endfunction

  function automatic bit rx_open();
    longint phase;
    phase = now - boundary_cycle;
    return !enable || (phase >= RX_FIRST && phase <= RX_LAST);
  endfunction

  // Start the model again, as a reset of the block starts the exchange from zero
  task automatic model_reset();
    m_boundaries = 0;
    m_newest = 0;
    m_have_set = 0;
    m_released = 0;
    m_held_released = 0;
    m_held_cap = 0;
    m_pass_cap = 0;
    m_kept_slot = 0;
    m_early_ok = 0;
    m_newest_first = 0;
    m_long_ok = 0;
    m_long_num = 0;
    m_long_last = 0;
    gap = 0;
    for (int h = 0; h < 4; h++) begin
      m_used[h] = 0;
      m_kept_rel[h] = 0;
      m_kept_num[h] = 0;
    end
    for (int j = 0; j < PORTS; j++) begin
      m_sil[j] = 0;
      m_synced[j] = 0;
      m_counted[j] = 0;
      m_deaf[j] = 0;
      m_ready_valid[j] = 0;
      m_recent[j] = 0;
      m_recent_prev[j] = 0;
      m_deaf_b[j] = 0;
      m_deaf_b_prev[j] = 0;
      m_has_report[j] = 0;
      m_snap_has[j] = 0;
      m_since_carried[j] = 0;
      m_held_counted[j] = 0;
      m_snap_report[j] = 0;
      for (int k = 0; k < 8; k++) begin
        m_high[j][k] = UNKNOWN;
        m_hbase[j][k] = 0;
        m_hbase_snap[j][k] = 0;
        m_snap_reserved[j][k] = 0;
      end
      for (int h = 0; h < 4; h++) m_known[h][j] = 0;
    end
    for (int s = 0; s < 256; s++) m_set_made[s] = 0;
  endtask

  // A kept set's rate or base for an input, by its age in sets: the highest rate while it is
  // unknown
  function automatic int unsigned kept_rate(int unsigned age, int unsigned j, int k);
    int unsigned h;
    h = (m_kept_slot + 4 - age) % 4;
    return m_known[h][j] ? m_kept_rate[h][j][k] : UNKNOWN;
  endfunction

  function automatic int unsigned kept_base(int unsigned age, int unsigned j, int k);
    int unsigned h;
    h = (m_kept_slot + 4 - age) % 4;
    return m_known[h][j] ? m_kept_base[h][j][k] : UNKNOWN;
  endfunction

  function automatic bit kept_released(int unsigned age);
    return m_kept_rel[(m_kept_slot + 4 - age) % 4];
  endfunction

  // Age in sets of the newest kept set with a number, or 4 when no kept set has it
  function automatic int unsigned kept_age(int unsigned num);
    for (int a = 0; a < 4; a++) begin
      int unsigned h;
      h = (m_kept_slot + 4 - a) % 4;
      if (m_used[h] && m_kept_num[h] == num) return a;
    end
    return 4;
  endfunction

  // A report of input j reaches the block. An echo of a kept set lowers the highest rate and base
  // to the echoed set's values and those of every later set that has been released, and any echo
  // ends deafness. A report without an echo, once no release can still be crossing to the input,
  // makes it deaf and sets its highest rates to its highest bases, and otherwise changes neither.
  task automatic model_report(int unsigned j, logic [CELL_DATA_W-1:0] data);
    cell_t c;
    int unsigned age;
    c = unpack(data);
    model_reports++;
    m_sil[j] = 0;
    m_has_report[j] = 1;
    if (!c.echo_valid) m_synced[j] = 1;
    if (!c.echo_valid && m_phase >= LATE_PHASE) late_noecho_reports++;
    if (c.echo_valid) m_deaf[j] = 0;
    if (!c.echo_valid && m_since_carried[j] >= NOECHO_PERIODS) begin
      m_deaf[j] = 1;
      for (int k = 0; k < 8; k++) m_high[j][k] = m_hbase[j][k];
    end
    if (!m_have_set || !c.echo_valid) return;
    age = kept_age(c.echo);
    if (age >= 4) return;
    for (int k = 0; k < 8; k++) begin
      int unsigned rate;
      int unsigned base;
      int unsigned skipped;
      rate = kept_rate(age, j, k);
      base = kept_base(age, j, k);
      skipped = 0;
      for (int a = int'(age) - 1; a >= 0; a--) begin
        if (!kept_released(a)) begin
          skipped = umax(skipped, kept_rate(a, j, k));
          continue;
        end

        // Count the echoes whose result depends on the newest set's release
        if (a == 0 && kept_rate(0, j, k) > rate && rate < m_high[j][k]) echo_fold_newest++;
        rate = umax(rate, kept_rate(a, j, k));
        base = umax(base, kept_base(a, j, k));
      end

      // and those whose result depends on an unreleased set being left out
      if (skipped > rate && rate < m_high[j][k]) echo_skip_unreleased++;
      m_high[j][k] = umin(m_high[j][k], rate);
      m_hbase[j][k] = umin(m_hbase[j][k], base);
    end
  endtask

  // A boundary of the block: follow its choice of the set that the cells carry, which must be the
  // one that the rules choose, check its release against the highest rates, then raise them with
  // a release and keep a new set
  task automatic model_boundary();
    bit counted_in_set[PORTS];
    bit carried_counted[PORTS];
    bit first;
    bit replace;
    bit rule;
    bit keep_number;
    bit differs;
    int unsigned pass_cap;
    m_boundaries++;
    differs = 0;
    pass_cap = m_pass_cap;
    m_pass_cap = capacity;

    // Silence, sync and counting at base; the ready set's validity is that of this boundary
    for (int j = 0; j < PORTS; j++) begin
      counted_in_set[j] = m_counted[j];
      if (counted_in_set[j] && !m_held_counted[j]) differs = 1;
      m_recent_prev[j] = m_recent[j];
      m_deaf_b_prev[j] = m_deaf_b[j];
      if (j == SELF) continue;
      if (m_sil[j] < COUNTED) m_sil[j]++;
      if (m_sil[j] >= COUNTED) m_synced[j] = 0;
      m_counted[j] = m_sil[j] >= COUNTED || m_deaf[j];
      m_recent[j] = m_sil[j] < FALLBACK;
      m_deaf_b[j] = m_deaf[j];
      m_ready_valid[j] = (m_synced[j] && !counted_in_set[j]) || (m_deaf[j] && counted_in_set[j]);
      if (m_have_set && m_ready_valid[j] && !m_set_valid[m_newest][j]) differs = 1;
    end
    if (m_have_set && pass_cap < m_held_cap) differs = 1;
    if (m_boundaries >= 2) begin
      replace = !m_have_set || int'(dut.set_num) != int'(m_newest);

      // The ready set's number must differ from the newest release and from a set held for
      // 128 periods and sent in the last 40, the held one included
      keep_number = (m_released && int'(period) == int'(m_released_num)) ||
          (m_long_ok && int'(period) == int'(m_long_num) && m_boundaries - m_long_last <= LONG_KEEP) ||
          (m_have_set && int'(period) == int'(m_newest) && m_boundaries - m_newest_first >= LONG_HOLD);
      rule = !m_have_set || !m_released || m_held_released || differs;
      if (replace && keep_number && room(`__LINE__)) begin
        fail($sformatf("set %0d first sent with the number of a set still in use", period));
      end
      if (replace && !rule && room(`__LINE__)) begin
        fail($sformatf("set %0d replaced by set %0d at period %0d, though no rule replaces it",
                       m_newest, dut.set_num, period));
      end
      if (!replace && rule && !keep_number && room(`__LINE__)) begin
        fail($sformatf("set %0d kept at period %0d, though a rule replaces it (released %0d, changed %0d)",
                       m_newest, period, m_held_released, differs));
      end
      if (replace) begin
        int sum;
        int counted_sum;
        if (m_have_set && m_boundaries - m_newest_first >= LONG_HOLD) begin
          m_long_ok = 1;
          m_long_num = m_newest;
          m_long_last = m_boundaries - 1;
        end
        m_replaced++;
        m_newest = period;
        m_newest_first = m_boundaries;
        for (int j = 0; j < PORTS; j++) m_held_counted[j] = counted_in_set[j];
        m_held_released = 0;
        m_held_cap = pass_cap;

        // Inputs counted at base get their highest base, and the set fits its capacity
        sum = 0;
        counted_sum = 0;
        for (int j = 0; j < PORTS; j++) begin
          for (int k = 0; k < 8; k++) begin
            sum += set_rate[j*8+k];
            if (j == SELF || !counted_in_set[j]) continue;
            counted_sum += m_hbase_snap[j][k];
            if ((set_rate[j*8+k] > m_hbase_snap[j][k] || set_rate[j*8+k] < m_hbase[j][k]) &&
                room(`__LINE__)) begin
              fail($sformatf("set %0d gives port %0d class %0d, counted at base, %0d, not its highest base %0d",
                             m_newest, j, k, set_rate[j*8+k], m_hbase_snap[j][k]));
            end
          end
        end
        if (sum > int'(pass_cap) && counted_sum <= int'(pass_cap) && room(`__LINE__)) begin
          fail($sformatf("set %0d sums to %0d past capacity %0d", m_newest, sum, pass_cap));
        end
      end
      for (int j = 0; j < PORTS; j++) carried_counted[j] = m_held_counted[j];

      // A release only where no input outside those counted at base has a highest rate above the
      // set's, and always where none had one late in the period
      if (release_pulse && m_released) begin
        int sum;
        model_releases++;
        sum = 0;
        for (int j = 0; j < PORTS; j++) begin
          for (int k = 0; k < 8; k++) begin
            sum += set_rate[j*8+k];
            if (j == SELF || carried_counted[j]) continue;
            if (m_high[j][k] > set_rate[j*8+k] && room(`__LINE__)) begin
              fail($sformatf("set %0d released with %0d for port %0d class %0d, whose highest rate is %0d",
                             m_newest, set_rate[j*8+k], j, k, m_high[j][k]));
            end
          end
        end
        if (sum > int'(m_held_cap) && room(`__LINE__)) begin
          fail($sformatf("set %0d released summing to %0d past capacity %0d", m_newest, sum, m_held_cap));
        end
      end else if (!release_pulse && m_released) begin
        model_held++;
        if (m_early_ok && !(m_held_released && !replace)) begin
          bit due;
          due = 1;
          model_late_checks++;
          for (int j = 0; j < PORTS; j++) begin
            if (j == SELF || carried_counted[j]) continue;
            for (int k = 0; k < 8; k++) if (m_high_early[j][k] > set_rate[j*8+k]) due = 0;
          end
          if (due && room(`__LINE__)) begin
            fail($sformatf("set %0d not released at period %0d, though no input's highest rate is above it",
                           m_newest, period));
          end
        end
      end

      // Held set's age and the boundaries since the last release against the crossing bound
      if (m_released) begin
        int age;
        gap = release_pulse ? 0 : gap + 1;
        age = release_pulse ? 0 : m_boundaries - m_newest_first;
        if (gap > max_gap) max_gap = gap;
        if (age > max_age) max_age = age;
        if (bound_d > 0 && gap == 2 * bound_d + 4 && room(`__LINE__)) begin
          fail($sformatf("no set released in %0d periods to period %0d, past the bound of %0d",
                         gap, period, 2 * bound_d + 3));
        end
        if (bound_d > 0 && age == 2 * bound_d + 4 && room(`__LINE__)) begin
          fail($sformatf("set %0d held unreleased for %0d periods, past the bound of %0d", m_newest,
                         age, 2 * bound_d + 3));
        end
      end

      first = release_pulse && !m_released;
      if (release_pulse) begin
        m_released = 1;
        m_held_released = 1;
        m_released_num = released_num;
        if (int'(released_num) != int'(m_newest) && room(`__LINE__)) begin
          fail($sformatf("released %0d while the cells carry set %0d", released_num, m_newest));
        end
      end

      // Keep a new set with its rates and bases for the inputs it gives valid rates
      if (replace) begin
        m_kept_slot = (m_kept_slot + 1) % 4;
        m_used[m_kept_slot] = 1;
        m_kept_rel[m_kept_slot] = 0;
        m_kept_num[m_kept_slot] = m_newest;
        m_set_made[m_newest] = 1;
        m_set_first[m_newest] = m_boundaries;
        for (int j = 0; j < PORTS; j++) begin
          m_set_valid[m_newest][j] = (j != SELF) && m_ready_valid[j];
          m_set_report[m_newest][j] = m_snap_report[j];
          m_set_has[m_newest][j] = m_snap_has[j];
          m_set_counted[m_newest][j] = counted_in_set[j];
          for (int k = 0; k < 8; k++) m_set_rate[m_newest][j][k] = set_rate[j*8+k];
          if (j == SELF) continue;
          if (m_ready_valid[j]) begin
            m_known[m_kept_slot][j] = 1;
            for (int k = 0; k < 8; k++) begin
              m_kept_rate[m_kept_slot][j][k] = set_rate[j*8+k];
              m_kept_base[m_kept_slot][j][k] = counted_in_set[j] ? set_rate[j*8+k] :
                  umin(m_snap_reserved[j][k], set_rate[j*8+k]);
            end
          end else begin
            for (int k = 0; k < 8; k++) begin
              m_kept_rate[m_kept_slot][j][k] = 0;
              m_kept_base[m_kept_slot][j][k] = 0;
            end
          end
        end
      end

      // Raise the highest rates and bases while the cells carry a released set: to the set's
      // values for the inputs that they carry valid rates, the rate to the base for those that a
      // release counts at base, and every rate to the set's with the first release
      if (m_held_released) m_kept_rel[m_kept_slot] = 1;
      for (int j = 0; j < PORTS; j++) begin
        bit carried;
        if (j == SELF) continue;
        carried = m_held_released && m_set_valid[m_newest][j] && m_recent[j] &&
            (!m_deaf_b[j] || m_set_counted[m_newest][j]);
        if (m_since_carried[j] < 255) m_since_carried[j]++;
        if (carried) m_since_carried[j] = 0;
        for (int k = 0; k < 8; k++) begin
          int unsigned rate;
          rate = set_rate[j*8+k];
          if (first || (release_pulse && carried_counted[j])) m_high[j][k] = rate;
          else if (carried) m_high[j][k] = umax(m_high[j][k], rate);
          if (carried) m_hbase[j][k] = umax(m_hbase[j][k], m_kept_base[m_kept_slot][j][k]);
        end
      end
      m_have_set = 1;
    end

    if (trace_port >= 0) begin
      $display("trace %0d: period %0d set %0d%s released %0d, port %0d silent %0d synced %0d deaf %0d counted %0d valid %0d high %0d base %0d rate %0d",
               now, period, m_newest, release_pulse ? " released" : "", m_released_num, trace_port,
               m_sil[trace_port], m_synced[trace_port], m_deaf[trace_port], m_counted[trace_port],
               m_set_valid[m_newest][trace_port], m_high[trace_port][0], m_hbase[trace_port][0],
               set_rate[trace_port*8]);
    end

    // Snapshot of the reports for the next set
    for (int j = 0; j < PORTS; j++) begin
      m_snap_report[j] = d_report[j];
      m_snap_has[j] = m_has_report[j];
      for (int k = 0; k < 8; k++) begin
        m_snap_reserved[j][k] = d_reserved[j][k];
        m_hbase_snap[j][k] = m_hbase[j][k];
      end
    end
    m_early_ok = 0;
  endtask

  // A control cell from the block, sent in the period that the model follows now or in the one
  // before: the set it names must carry the rates and report number kept for it, rates_valid as
  // decided at the boundary that started the period (to a deaf input only with a set that counts it
  // at base), and report_valid where the set does not count the receiver and is less than 64
  // periods old
  typedef struct {
    int unsigned dst;
    cell_t payload;
    logic [7:0] period;
  } cell_check_t;
  cell_check_t cell_checks[$];

  task automatic model_cell(int unsigned j, cell_t c, bit earlier);
    int age;
    bit want;
    model_cells++;
    age = m_boundaries - int'(earlier) - m_set_first[c.set];
    want = m_set_made[c.set] && m_set_valid[c.set][j] && (earlier ? m_recent_prev[j] : m_recent[j]) &&
        (!(earlier ? m_deaf_b_prev[j] : m_deaf_b[j]) || m_set_counted[c.set][j]);
    if (c.rates_valid != want && room(`__LINE__)) begin
      fail($sformatf("cell to port %0d with set %0d has rates_valid %0d", j, c.set, c.rates_valid));
    end
    if (!c.rates_valid || !want) begin
      if (c.report_valid && room(`__LINE__)) begin
        fail($sformatf("cell to port %0d with set %0d has report_valid set and rates_valid clear", j,
                       c.set));
      end
      return;
    end

    // A set computed without a report of the input since the block's reset names none
    if (!m_set_has[c.set][j]) begin
      if (c.report_valid) report_unnamed++;
    end else if (c.report_valid != (age < 64 && !m_set_counted[c.set][j]) && room(`__LINE__)) begin
      fail($sformatf("cell to port %0d with set %0d, %0d periods old and counting it at base %0d, has report_valid %0d",
                     j, c.set, age, m_set_counted[c.set][j], c.report_valid));
    end else if (c.report_valid && c.report != m_set_report[c.set][j] && room(`__LINE__)) begin
      fail($sformatf("cell to port %0d with set %0d names report %0d, the set's is %0d", j, c.set,
                     c.report, m_set_report[c.set][j]));
    end
    for (int k = 0; k < 8; k++) begin
      if (c.rate[k] != m_set_rate[c.set][j][k] && room(`__LINE__)) begin
        fail($sformatf("cell to port %0d with set %0d gives class %0d rate %0d, the set %0d", j, c.set,
                       k, c.rate[k], m_set_rate[c.set][j][k]));
      end
    end
  endtask

  // Follow the block's boundaries, and check every cycle that no input applies more toward the
  // block than its highest rate
  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
      cell_checks.delete();
      m_period_seen <= '0;
      m_phase = 0;
    end else if (enable) begin
      m_phase++;
      if (period != m_period_seen) begin
        m_period_seen <= period;
        m_phase = 0;
        boundary_cycle = now;
        if (watch_report_cycle >= 0 && watch_snap_cycle < 0) watch_snap_cycle = now;
        model_boundary();
      end
      while (cell_checks.size() != 0) begin
        cell_check_t check;
        check = cell_checks.pop_front();
        model_cell(check.dst, check.payload, check.period != period);
      end
      if (watch_snap_cycle >= 0 && watch_reach_cycle < 0 && p_app[watch_port][0] > 0) begin
        watch_reach_cycle = now;
        watch_reach_rate = p_app[watch_port][0];
      end
      if (m_phase == LATE_PHASE) begin
        m_early_ok = 1;
        for (int j = 0; j < PORTS; j++) begin
          for (int k = 0; k < 8; k++) m_high_early[j][k] = m_high[j][k];
        end
      end
      if (m_released) begin
        for (int j = 0; j < PORTS; j++) begin
          if (j == SELF) continue;
          for (int k = 0; k < 8; k++) begin
            if (p_app[j][k] > m_high[j][k] && room(`__LINE__)) begin
              fail($sformatf("port %0d applies %0d in class %0d toward the block, above its highest rate %0d",
                             j, p_app[j][k], k, m_high[j][k]));
            end
          end
        end
      end
    end
  end

  // The block takes a peer's set as an input: an acknowledgment, then the rates and base
  function automatic void block_take(int unsigned j, cell_t c);
    x_sil[j] = 0;
    x_zero[j] = !c.released_valid;
    if (c.rates_valid && c.report_valid && x_bounds >= ACK_OPEN &&
        ((period - 8'(c.report)) % 256) < x_wcount[j]) begin
      for (int k = 0; k < 8; k++) x_rack[j][k] = own_reserved[j*8+k];
      x_acks++;
    end
    if (!c.released_valid) begin
      x_fall[j] = !c.rates_valid;
      for (int k = 0; k < 8; k++) begin
        x_app[j][k] = 0;
        x_base[j][k] = 0;
      end
    end else if (!c.rates_valid) begin
      x_fall[j] = 1;
      for (int k = 0; k < 8; k++) x_app[j][k] = x_base[j][k];
    end else begin
      x_fall[j] = 0;
      for (int k = 0; k < 8; k++) begin
        int unsigned base;
        base = umin(c.rate[k], x_rack[j][k]);
        if (c.released == c.set || base < x_base[j][k]) x_base[j][k] = base;
        if (c.released == c.set) x_app[j][k] = c.rate[k];
        else if (c.rate[k] < x_app[j][k]) x_app[j][k] = c.rate[k];
      end
    end
  endfunction

  // Move the peers' cells that have crossed, and drive one a cycle into the block
  always @(posedge clk) begin
    for (int j = 0; j < peer_count; j++) begin
      while (from_queue[j].size() != 0 && from_queue[j][0].due <= now) begin
        rx_queue.push_back(from_queue[j].pop_front());
      end
    end
    if (rx_queue.size() != 0 && rst_n && (rx_queue[0].late || rx_open())) begin
      rx_item_t item;
      mzp_cell_hdr_t h;
      item = rx_queue.pop_front();
      sil_seen[item.src] = 0;
      last_report_cycle[item.src] = now;
      if (int'(item.src) == watch_port && item.data[64+:24] != 0 && watch_report_cycle < 0) begin
        watch_report_cycle = now;
      end
      model_report(item.src, item.data);
      block_take(item.src, unpack(item.data));
      if (item.data[36] && !zero_seen[item.src]) begin
        zero_seen[item.src] = 1;
        last_zero_period = period;
      end
      d_report[item.src] = item.data[7:0];
      for (int k = 0; k < 8; k++) begin
        d_backlog[item.src][k] = item.data[64+24*k+:24];
        d_reserved[item.src][k] = item.data[256+16*k+:16];
      end
      h = '0;
      h.ctype = CELL_CTRL;
      h.dst = PORT_W'(SELF);
      h.src = PORT_W'(item.src);
      rx_valid <= 1'b1;
      rx_hdr <= CELL_HDR_W'(h);
      rx_data <= item.data;
    end else begin
      rx_valid <= 1'b0;
    end
  end

  // The block's boundaries and writes as an input: the periods since each output's last write, and
  // the acknowledged reservations, which a lowering write lowers with it
  always @(posedge clk) begin
    if (!rst_n) begin
      x_bounds = 0;
      x_period_seen <= '0;
      for (int j = 0; j < PORTS; j++) begin
        x_wcount[j] = 0;
        for (int k = 0; k < 8; k++) x_rack[j][k] = 0;
      end
    end else if (enable && period != x_period_seen) begin
      x_period_seen <= period;
      if (x_bounds < ACK_OPEN) x_bounds++;
      for (int j = 0; j < PORTS; j++) begin
        if (x_wcount[j] < WRITE_COUNT_MAX) x_wcount[j]++;
      end
    end
  end

  always @(posedge clk) begin
    res_write <= 1'b0;
    if (rst_n && write_queue.size() != 0 && rx_open()) begin
      write_item_t w;
      int unsigned j;
      int unsigned k;
      w = write_queue.pop_front();
      j = w.voq / 8;
      k = w.voq % 8;
      if (w.value < x_rack[j][k]) x_rack[j][k] = w.value;
      x_wcount[j] = 0;
      own_reserved[w.voq] <= 16'(w.value);
      res_write <= 1'b1;
      res_voq <= $clog2(NV)'(w.voq);
    end
  end

  // Change one of the block's reservations through a write
  int unsigned own_next[NV];

  function automatic void reserve(int unsigned v, int unsigned value);
    if (own_next[v] == value) return;
    own_next[v] = value;
    write_queue.push_back('{voq: v, value: value});
  endfunction

  // A peer applies a set from this output by the rules of the specification: an acknowledgment of
  // its reservations, then the rates and base
  function automatic void peer_take(int unsigned j, cell_t c);
    p_sil[j] = 0;
    p_zero[j] = !c.released_valid;
    q_heard[j] = c.period;
    q_heard_ok[j] = 1;
    if (c.rates_valid && c.report_valid && p_bounds[j] >= ACK_OPEN &&
        ((p_period[j] - c.report) % 256) < p_wcount[j]) begin
      for (int k = 0; k < 8; k++) p_rack[j][k] = p_res_w[j][k];
      p_acks++;
    end
    if (!c.released_valid) begin
      // Nothing released since the block's reset: zero and no base, an echo only of valid rates
      p_fall[j] = !c.rates_valid;
      p_newok[j] = c.rates_valid;
      p_new[j] = c.set;
      for (int k = 0; k < 8; k++) begin
        p_app[j][k] = 0;
        p_base[j][k] = 0;
      end
    end else if (!c.rates_valid) begin
      p_fall[j] = 1;
      p_newok[j] = 0;
      for (int k = 0; k < 8; k++) p_app[j][k] = p_base[j][k];
    end else begin
      p_fall[j] = 0;
      p_new[j] = c.set;
      p_newok[j] = 1;
      for (int k = 0; k < 8; k++) begin
        int unsigned base;
        base = umin(c.rate[k], p_rack[j][k]);
        if (c.released == c.set || base < p_base[j][k]) p_base[j][k] = base;
        if (c.released == c.set) p_app[j][k] = c.rate[k];
        else if (c.rate[k] < p_app[j][k]) p_app[j][k] = c.rate[k];
      end
    end
  endfunction

  // Take the block's cells and deliver them after their crossing, in order per peer, or lose them
  always @(posedge clk) begin
    if (rst_n && ctrl_valid && ctrl_ready) begin
      mzp_cell_hdr_t h;
      tx_item_t item;
      h = mzp_cell_hdr_t'(ctrl_hdr);
      if (h.ctype != CELL_CTRL) fail("control cell without the control type");
      if (h.src != PORT_W'(SELF)) fail("control cell with a wrong source");
      if (32'(h.dst) >= PORTS || h.dst == PORT_W'(SELF)) fail("control cell to a wrong port");
      item.dst = h.dst;
      item.payload = unpack(ctrl_data);
      cell_checks.push_back('{dst: item.dst, payload: item.payload, period: period});
      item.due = now + (delay_per_peer ? p_to_delay[item.dst] : $urandom_range(to_peer_min, to_peer_max));
      if (item.due < to_last_due[item.dst]) item.due = to_last_due[item.dst];
      // Lose the cells that a peer which hears one in p_hear_every misses
      if (p_hear_every[item.dst] != 0) p_hear_count[item.dst]++;
      if (p_hear_every[item.dst] != 0 && p_hear_count[item.dst] % p_hear_every[item.dst] != 0) begin
        p_drop_next[item.dst]++;
      end
      if (p_drop_next[item.dst] != 0) begin
        p_drop_next[item.dst]--;
      end else if ($urandom_range(0, 99) >= drop_to_peer_pct && !p_silent[item.dst]) begin
        to_last_due[item.dst] = item.due;
        to_queue[item.dst].push_back(item);
      end
    end
    for (int j = 0; j < peer_count; j++) begin
      while (to_queue[j].size() != 0 && to_queue[j][0].due <= now) begin
        tx_item_t item;
        item = to_queue[j].pop_front();
        if (!p_silent[j]) peer_take(j, item.payload);
      end
    end
  end

  // Check the sum of the rates that every input applies toward this output. When CAPACITY falls,
  // the inputs keep the rates of the higher one until the set computed for it reaches them, so the
  // bound is the highest CAPACITY of the last three boundaries.
  int unsigned cap_seen[3];
  logic [7:0] cap_period;

  always @(posedge clk) begin
    if (!rst_n) begin
      cap_period <= period;
      for (int h = 0; h < 3; h++) cap_seen[h] = capacity;
    end else if (period != cap_period) begin
      cap_period <= period;
      cap_seen[2] = cap_seen[1];
      cap_seen[1] = cap_seen[0];
      cap_seen[0] = capacity;
    end
    if (enable) begin
      int sum;
      int unsigned bound;
      bound = umax(capacity, umax(cap_seen[0], umax(cap_seen[1], cap_seen[2])));
      sum = 0;
      for (int k = 0; k < 8; k++) sum += applied[SELF*8+k];
      for (int j = 0; j < PORTS; j++) begin
        if (j != SELF) for (int k = 0; k < 8; k++) sum += p_app[j][k];
      end
      if (sum > max_sum) max_sum = sum;
      sum_total += sum;
      sum_cycles++;
      if (sum > bound && room(`__LINE__)) begin
        fail($sformatf("applied rates sum to %0d past capacity %0d at cycle %0d", sum, bound, now));
      end
    end
  end

  // When the block releases a set, no peer outside those that the set counts at base may still
  // apply more toward it than the set gives it: neither the rate it applies now nor a released
  // rate still on its way to it
  always @(posedge clk) begin
    if (!rst_n) begin
      period_seen <= '0;
      for (int j = 0; j < PORTS; j++) begin
        sil_seen[j] = 0;
        counted_seen[j] = 0;
        exempt[j] = 0;
      end
      held_seen = '0;
    end else begin
      if (period != period_seen) begin
        bit replaced;
        period_seen <= period;
        replaced = dut.set_num != held_seen;
        held_seen = dut.set_num;
        for (int j = 0; j < PORTS; j++) begin
          if (replaced) exempt[j] = counted_seen[j];
          if (sil_seen[j] < COUNTED) sil_seen[j]++;
          counted_seen[j] = sil_seen[j] >= COUNTED;
        end
      end
      if (release_pulse) begin
        releases_checked++;
        for (int j = 0; j < PORTS; j++) begin
          if (j == SELF || exempt[j]) continue;
          for (int k = 0; k < 8; k++) begin
            int unsigned may;
            may = p_app[j][k];
            for (int i = 0; i < to_queue[j].size(); i++) begin
              if (to_queue[j][i].payload.released_valid &&
                  to_queue[j][i].payload.released == to_queue[j][i].payload.set &&
                  to_queue[j][i].payload.rate[k] > may) begin
                may = to_queue[j][i].payload.rate[k];
              end
            end
            if (may > set_rate[j*8+k] && room(`__LINE__)) begin
              fail($sformatf("set %0d released with %0d for port %0d class %0d, which may apply %0d",
                             released_num, set_rate[j*8+k], j, k, may));
            end
          end
        end
      end
    end
  end

  // A peer restarts from its reset: it applies nothing toward the block, has no set to echo, and
  // acknowledges nothing before its 124th boundary
  function automatic void peer_reset(int unsigned j);
    p_sil[j] = 0;
    p_newok[j] = 0;
    p_fall[j] = 0;
    p_period[j] = 0;
    p_bounds[j] = 0;
    p_wcount[j] = 0;
    for (int k = 0; k < 8; k++) begin
      p_app[j][k] = 0;
      p_base[j][k] = 0;
      p_rack[j][k] = 0;
    end
  endfunction

  // One period of every peer: its boundary and reservation writes, its report, and its own set
  // for this block. A late cell goes straight to the block's queue and names no report.
  task automatic peer_period(int unsigned j, bit late = 0);
    cell_t c;
    bit wrote;
    c = '{default: 0};
    p_period[j] = (p_period[j] + 1) % 256;
    if (p_bounds[j] < ACK_OPEN) p_bounds[j]++;
    if (p_wcount[j] < WRITE_COUNT_MAX) p_wcount[j]++;
    wrote = 0;
    for (int k = 0; k < 8; k++) begin
      if (p_reserved[j][k] == p_res_w[j][k]) continue;
      if (p_reserved[j][k] < p_rack[j][k]) p_rack[j][k] = p_reserved[j][k];
      p_res_w[j][k] = p_reserved[j][k];
      wrote = 1;
    end
    if (wrote) p_wcount[j] = 0;
    if (p_sil[j] < 16) begin
      p_sil[j]++;
      if (p_sil[j] == 4) begin
        p_fall[j] = 1;
        p_newok[j] = 0;
        for (int k = 0; k < 8; k++) p_app[j][k] = p_base[j][k];
      end
      if (p_sil[j] == 16) begin
        for (int k = 0; k < 8; k++) begin
          p_app[j][k] = 0;
          p_base[j][k] = 0;
        end
      end
    end
    if (p_silent[j]) return;
    c.period = p_period[j];
    c.echo = (p_echo_force[j] >= 0) ? p_echo_force[j] : p_new[j];
    c.echo_valid = p_newok[j] && !p_fall[j];
    c.zero = p_zero[j];
    for (int k = 0; k < 8; k++) begin
      c.backlog[k] = p_backlog[j][k];
      c.reserved[k] = p_res_w[j][k];
    end

    // The peer's own set toward this block, with a random release unless the test fixes it
    q_set[j] = (q_set[j] + 1) % 256;
    for (int k = 0; k < 8; k++) q_rate[j][k] = q_fixed[j] ? q_fixed_rate[j] : $urandom_range(0, 4000);
    q_released[j] = q_fixed[j] || $urandom_range(0, 2) != 0;
    q_oversub[j] = !q_fixed[j] && $urandom_range(0, 3) == 0;
    c.set = q_set[j];
    c.released = q_released[j] ? q_set[j] : (q_set[j] + 255) % 256;
    c.released_valid = !q_fresh[j];
    c.rates_valid = q_valid[j];
    c.oversub = q_oversub[j];
    for (int k = 0; k < 8; k++) c.rate[k] = q_rate[j][k];
    if (!q_report_hold[j]) q_report_held[j] = q_heard[j];
    if (q_report_force[j] >= 0) begin
      c.report = q_report_force[j];
      c.report_valid = q_valid[j];
    end else begin
      c.report = q_report_held[j];
      c.report_valid = q_valid[j] && q_heard_ok[j] && !late;
    end

    if ($urandom_range(0, 99) < drop_from_peer_pct || q_silent[j] || p_mute[j]) return;
    if (late) begin
      rx_queue.push_back('{due: now, src: j, late: 1, data: pack(c)});
    end else begin
      rx_item_t item;
      item = '{due: now + (delay_per_peer ? p_from_delay[j] : $urandom_range(from_peer_min, from_peer_max)),
               src: j, late: 0, data: pack(c)};
      if (item.due < from_last_due[j]) item.due = from_last_due[j];
      from_last_due[j] = item.due;
      from_queue[j].push_back(item);
    end
  endtask

  // Period bookkeeping of the block's side as an input
  task automatic block_boundary();
    for (int j = 0; j < peer_count; j++) begin
      if (j == SELF) continue;
      if (x_sil[j] < 16) begin
        x_sil[j]++;
        if (x_sil[j] == 4) begin
          x_fall[j] = 1;
          for (int k = 0; k < 8; k++) x_app[j][k] = x_base[j][k];
        end
        if (x_sil[j] == 16) begin
          for (int k = 0; k < 8; k++) begin
            x_app[j][k] = 0;
            x_base[j][k] = 0;
          end
        end
      end
    end
  endtask

  task automatic check_input_side();
    for (int j = 0; j < peer_count; j++) begin
      if (j == SELF) continue;
      for (int k = 0; k < 8; k++) begin
        if (applied[j*8+k] != 16'(x_app[j][k]) && room(`__LINE__)) begin
          fail($sformatf("applied rate toward port %0d class %0d is %0d, expected %0d", j, k,
                         applied[j*8+k], x_app[j][k]));
        end
      end
    end
  endtask

  // Reports of the NumPy check: one line per set with capacity, then reservation, backlog, rate
  int dump;
  int unsigned snap_r[NV];
  int unsigned snap_b[NV];
  bit snap_ok = 0;
  bit snap_counted[PORTS];
  int unsigned snap_cap;
  int sets_checked = 0;

  task automatic take_snapshot();
    for (int j = 0; j < peer_count; j++) begin
      for (int k = 0; k < 8; k++) begin
        snap_r[j*8+k] = (j == SELF) ? own_reserved[j*8+k] : d_reserved[j][k];
        snap_b[j*8+k] = (j == SELF) ? own_backlog[j*8+k] : d_backlog[j][k];
      end
    end
    for (int j = 0; j < PORTS; j++) snap_counted[j] = m_counted[j];
    snap_cap = capacity;
    snap_ok = 1;
  endtask

  // The allocator's set stays in place for the first cycles after the boundary, whether or not it
  // replaces the held set. The inputs that it counts at base take their rates out of the capacity
  // (the model checks those rates), and the others share the rest.
  task automatic dump_set();
    int sum;
    int rest;
    sum = 0;
    rest = snap_cap;
    for (int v = 0; v < voq_count; v++) begin
      if (snap_counted[v / 8]) rest -= dut.next_rate[v];
    end
    $fwrite(dump, "%0d", (rest > 0) ? rest : 0);
    for (int v = 0; v < voq_count; v++) begin
      sum += dut.next_rate[v];
      if (snap_counted[v / 8]) continue;
      $fwrite(dump, " %0d %0d %0d", snap_r[v], snap_b[v], dut.next_rate[v]);
    end
    $fwrite(dump, "\n");
    if (sum > snap_cap) fail($sformatf("set sums to %0d past capacity %0d", sum, snap_cap));
    sets_checked++;
  endtask

  // Random reports for the next period
  task automatic new_reports(int unsigned reserve_max, int unsigned backlog_max);
    for (int j = 0; j < peer_count; j++) begin
      for (int k = 0; k < 8; k++) begin
        int unsigned r;
        int unsigned b;
        r = $urandom_range(0, reserve_max);
        b = ($urandom_range(0, 3) == 0) ? 0 : $urandom_range(0, backlog_max);
        if (j == SELF) begin
          reserve(j * 8 + k, r);
          own_backlog[j*8+k] = 24'(b);
        end else begin
          p_reserved[j][k] = r;
          p_backlog[j][k] = b;
        end
      end
    end
  endtask

  task automatic wait_boundary();
    logic [7:0] p;
    p = period;
    while (period == p) @(posedge clk);
  endtask

  // Run periods; each peer reports at its own phase, a set is checked one period after its snapshot
  task automatic run_periods(int n, bit random_reports, int unsigned reserve_max,
                             int unsigned backlog_max, bit dump_sets);
    for (int i = 0; i < n; i++) begin
      bit late[PORTS];
      int late_count;
      int unsigned late_ports[$];
      wait_boundary();
      @(posedge clk);
      #1;
      if (dump_sets && snap_ok) dump_set();
      take_snapshot();
      if (backlog_none) begin
        for (int k = 0; k < 8; k++) snap_b[(PORTS-1)*8+k] = 0;
        backlog_none = 0;
      end
      block_boundary();
      if (random_reports) new_reports(reserve_max, backlog_max);
      late_count = 0;
      for (int j = 0; j < peer_count; j++) begin
        bit noecho;
        if (p_reset_next[j]) peer_reset(j);
        p_reset_next[j] = 0;
        noecho = !p_newok[j] || p_fall[j] || p_sil[j] == 3;
        late[j] = (j != SELF) && late_count < LATE_MAX &&
            $urandom_range(0, 99) < (noecho ? late_noecho_pct : late_pct);
        if (late[j]) begin
          late_count++;
          late_ports.push_back(j);
        end
      end
      repeat (20) @(posedge clk);
      for (int j = 0; j < peer_count; j++) begin
        if (j != SELF && !late[j]) peer_period(j);
        @(posedge clk);
      end
      repeat (150) @(posedge clk);
      #1;
      if (test != "alloc" && test != "alloc251") check_input_side();
      if (backlog_flip != 0) flip_backlog();

      // Send the late reports two cycles before the block's cycle 251. The loop runs over a queue,
      // so that the peer's period is not unrolled into a copy for every port.
      if (late_count != 0) begin
        repeat (LATE_PUSH - 172 - PORTS) @(posedge clk);
        foreach (late_ports[i]) peer_period(late_ports[i], 1);
      end
    end
  endtask

  // Uncorrectable reads that the RAMs of kept sets report, and the reads of the backlog RAM
  int ram_uncorr = 0;
  int backlog_corr = 0;
  int backlog_uncorr = 0;

  always @(posedge clk) begin
    for (int r = 0; r < 2; r++) begin
      if (rst_n && ram_err[r].valid && ram_err[r].uncorr) ram_uncorr++;
    end
    if (rst_n && ram_err[2].valid && !ram_err[2].uncorr) backlog_corr++;
    if (rst_n && ram_err[2].valid && ram_err[2].uncorr) backlog_uncorr++;
  end

  // Flip the bits in both banks, so that the next snapshot's word is hit whichever bank holds it.
  // A word that the allocator reads as uncorrectable counts as no backlog, so the set to check
  // has none for that port.
  task automatic flip_backlog();
    for (int bank = 0; bank < 2; bank++) begin
      ram_ctl.inj_valid <= 1'b1;
      ram_ctl.inj_ram <= 8'(RAMID_FABSCHED_EXT_BASE + 2);
      ram_ctl.inj_addr <= 24'(bank * PORTS + PORTS - 1);
      ram_ctl.inj_bit0 <= 10'(17 + bank);
      ram_ctl.inj_bit1 <= 10'(150);
      ram_ctl.inj_two <= backlog_flip == 2;
      @(posedge clk);
      ram_ctl.inj_valid <= 1'b0;

      // Let the wrapper finish the flip before the next command replaces it
      repeat (6) @(posedge clk);
    end
    backlog_none = backlog_flip == 2;
    backlog_flip = 0;
  endtask

  // Start the RAMs' initialization and wait for its end
  task automatic init_rams();
    @(posedge clk);
    ram_ctl.init_start <= 1'b1;
    @(posedge clk);
    ram_ctl.init_start <= 1'b0;
    while (!init_done) @(posedge clk);
  endtask

  // Hold the block in reset for whole periods while the peers keep counting theirs, as
  // initialization does, then restart the block's side of the model
  task automatic reset_block(int periods);
    rst_n = 0;
    for (int i = 0; i < periods; i++) begin
      repeat (256) @(posedge clk);
      for (int j = 0; j < PORTS; j++) begin
        if (j != SELF) peer_period(j);
      end
    end
    rx_queue.delete();
    snap_ok = 0;
    first_release = -1;
    for (int j = 0; j < PORTS; j++) begin
      from_queue[j].delete();
      zero_seen[j] = 0;
      x_sil[j] = 0;
      x_fall[j] = 0;
      x_zero[j] = 0;
      for (int k = 0; k < 8; k++) begin
        x_app[j][k] = 0;
        x_base[j][k] = 0;
      end
    end
    @(posedge clk);
    rst_n = 1;
    init_rams();
  endtask

  function automatic int unsigned peer_sum(int unsigned j);
    int unsigned sum = 0;
    for (int k = 0; k < 8; k++) sum += p_app[j][k];
    return sum;
  endfunction

  task automatic setup(int unsigned cap);
    enable = 0;
    capacity = 16'(cap);
    own_reserved = '0;
    own_backlog = '0;
    res_write = 0;
    res_voq = '0;
    write_queue.delete();
    for (int v = 0; v < NV; v++) own_next[v] = 0;
    ctrl_ready = 1;
    dst_credit_ok = '1;
    pace_enable = 0;
    charge_valid = 0;
    charge_packet = 0;
    charge_last = 0;
    charge_voq = '0;
    for (int v = 0; v < NV; v++) begin
      m_slot[v] = 0;
      m_sop[v] = 0;
      m_cells[v] = 0;
    end
    charge_len = '0;
    pace_rate = '0;
    for (int j = 0; j < PORTS; j++) begin
      p_new[j] = 0;
      p_newok[j] = 0;
      p_fall[j] = 0;
      p_sil[j] = 0;
      p_silent[j] = 0;
      p_zero[j] = 0;
      p_drop_next[j] = 0;
      p_reset_next[j] = 0;
      p_mute[j] = 0;
      p_hear_every[j] = 0;
      p_echo_force[j] = -1;
      p_hear_count[j] = 0;
      last_report_cycle[j] = -1;
      p_period[j] = $urandom_range(0, 255);
      p_bounds[j] = ACK_OPEN;
      p_wcount[j] = WRITE_COUNT_MAX;
      d_report[j] = 0;
      q_fixed[j] = 0;
      q_heard[j] = 0;
      q_heard_ok[j] = 0;
      q_report_hold[j] = 0;
      q_report_force[j] = -1;
      q_report_held[j] = 0;
      p_to_delay[j] = $urandom_range(to_peer_min, to_peer_max);
      p_from_delay[j] = $urandom_range(from_peer_min, from_peer_max);
      to_last_due[j] = 0;
      from_last_due[j] = 0;
      q_fresh[j] = 0;
      q_silent[j] = 0;
      x_zero[j] = 0;
      q_set[j] = 0;
      q_valid[j] = 1;
      x_sil[j] = 0;
      x_fall[j] = 0;
      for (int k = 0; k < 8; k++) begin
        p_reserved[j][k] = 0;
        p_backlog[j][k] = 0;
        d_reserved[j][k] = 0;
        d_backlog[j][k] = 0;
        p_app[j][k] = 0;
        p_base[j][k] = 0;
        p_res_w[j][k] = 0;
        p_rack[j][k] = 0;
        x_app[j][k] = 0;
        x_base[j][k] = 0;
      end
    end
    rst_n = 0;
    repeat (5) @(posedge clk);
    rst_n = 1;
    init_rams();
    repeat (5) @(posedge clk);
    enable = 1;
  endtask

  // Make the block fall back toward an output for one period, and check its base in every class
  task automatic fallback_check(int unsigned out_port, int unsigned want[8], string when);
    q_valid[out_port] = 0;
    run_periods(1, 0, 0, 0, 0);
    q_valid[out_port] = 1;
    for (int k = 0; k < 8; k++) begin
      if (applied[out_port*8+k] != 16'(want[k])) begin
        fail($sformatf("%s: the block falls back to %0d toward port %0d class %0d, not %0d", when,
                       applied[out_port*8+k], out_port, k, want[k]));
      end
    end
    $display("%s: the block falls back to %0d toward port %0d in class 0", when, applied[out_port*8],
             out_port);
  endtask

  task automatic run_numpy(string file);
    int rc;
    $fclose(dump);
    $display("checking %0d sets against the double-precision rates", sets_checked);
    rc = $system($sformatf("python3 dv/fabsched/fabric_rates.py %s", file));
    if (rc != 0) fail("rates differ from the double-precision computation, see the lines above");
  endtask

  // Cells that each VOQ's packets take on the fabric, walked slot by slot: a packet starts in the
  // slot after the previous one unless the open cell already holds a start, and a burst's last
  // packet or an error response closes the open cell
  function automatic void model_packet(int v, int len, bit last);
    int need;
    bit first;
    need = (len + 16 + 15) / 16;
    first = 1;
    if (m_slot[v] != 0 && m_sop[v]) m_slot[v] = 0;
    while (need > 0) begin
      int take;
      if (m_slot[v] == 0) begin
        m_cells[v]++;
        m_sop[v] = 0;
      end
      if (first) m_sop[v] = 1;
      first = 0;
      take = (need < 4 - m_slot[v]) ? need : 4 - m_slot[v];
      need -= take;
      m_slot[v] = (m_slot[v] + take) % 4;
    end
    if (last || m_slot[v] == 0) begin
      m_slot[v] = 0;
      m_sop[v] = 0;
    end
  endfunction

  function automatic void model_close(int v);
    m_slot[v] = 0;
    m_sop[v] = 0;
  endfunction

  // Step to just after the next edge, where the pacer's outputs have settled and inputs can be
  // driven without a race with its registers
  task automatic step();
    @(posedge clk);
    #1;
  endtask

  // Drive one dequeue response into the pacer for a cycle
  task automatic charge(int v, bit packet, bit last, int len);
    charge_valid = 1;
    charge_packet = packet;
    charge_last = last;
    charge_voq = $clog2(NV)'(v);
    charge_len = LEN_W'(len);
    if (packet) model_packet(v, len, last);
    else model_close(v);
    step();
    charge_valid = 0;
  endtask

  // Pick the next paced VOQ with tokens, from a rotating start
  function automatic int pick_paced(longint from);
    for (int i = 0; i < NV; i++) begin
      int v;
      v = int'((from + i) % NV);
      if (pace_ok[v] && pace_rate[v] != 0) return v;
    end
    return -1;
  endfunction

  // Bursts of random packets on random VOQs at rate zero: after every burst the bucket must have
  // been charged exactly four slots for every cell that the burst opened
  task automatic run_pace_charge();
    int bursts;
    longint charged;
    pace_enable = 1;
    repeat (2 * NV) step();
    bursts = 0;
    for (int b = 0; b < 1500; b++) begin
      int v;
      int n;
      v = $urandom_range(0, NV - 1);
      n = $urandom_range(1, 4);
      for (int i = 0; i < n; i++) begin
        int len;
        bit last;
        case ($urandom_range(0, 7))
          0, 1, 2: len = $urandom_range(20, 48);
          3, 4: len = $urandom_range(49, 129);
          5, 6: len = $urandom_range(130, 1500);
          default: len = $urandom_range(20, 9216);
        endcase
        last = (i == n - 1) && ($urandom_range(0, 4) != 0);
        charge(v, 1, last, len);
      end
      if (m_slot[v] != 0) charge(v, 0, 0, 0);
      charged = -longint'($signed(pacer.tokens[v]));
      if (charged != m_cells[v] * 65536) begin
        fail($sformatf("VOQ %0d charged %0d, expected %0d cells", v, charged, m_cells[v]));
        if (errors > 10) break;
      end
      bursts++;
    end
    $display("checked the charge of %0d bursts", bursts);
  endtask

  // Greedy sender under the pacer, in bursts of packets of random size that end at random or when
  // the VOQ runs out of tokens
  task automatic run_pace();
    longint cycles;
    int cur;
    pace_enable = 1;
    for (int v = 0; v < NV; v++) begin
      pace_rate[v] = 16'((v % 4 == 0) ? $urandom_range(100, 2000) : 0);
    end
    repeat (2000) step();
    cycles = 200000;
    cur = -1;
    for (longint c = 0; c < cycles; c++) begin
      if (cur < 0) cur = pick_paced(c);
      if (cur >= 0) begin
        bit last;
        last = !pace_ok[cur] || $urandom_range(0, 2) == 0;
        charge(cur, 1, last, $urandom_range(64, 1500));
        if (last) cur = -1;
      end else begin
        step();
      end
      repeat (3) step();
      c += 3;
    end
    for (int v = 0; v < NV; v++) begin
      real want;
      real got;
      if (pace_rate[v] == 0) continue;
      want = real'(pace_rate[v]) / 65536.0 * cycles;
      got = real'(m_cells[v]);
      if (got > want + 4 + 1531.0 / 64 * 2 || got < want - 4 - 1531.0 / 64 * 2) begin
        fail($sformatf("VOQ %0d sent %.1f cells against %.1f at rate %0d", v, got, want, pace_rate[v]));
      end
    end
    $display("paced %0d VOQs over %0d cycles", NV / 4, cycles);
  endtask

  // One VOQ at the whole capacity and one at a quarter, 65-byte packets in bursts of one packet,
  // at most one a cycle
  task automatic run_pace_full();
    longint cycles;
    int unsigned next;
    pace_enable = 1;
    for (int v = 0; v < NV; v++) pace_rate[v] = '0;
    pace_rate[0] = 16'(32000);
    pace_rate[5] = 16'(8000);
    repeat (2000) step();
    cycles = 200000;
    next = 0;
    for (longint c = 0; c < cycles; c++) begin
      int pick;
      pick = pick_paced(next);
      if (pick >= 0) begin
        charge(pick, 1, 1, 65);
        next = (pick + 1) % NV;
      end else begin
        step();
      end
    end
    for (int v = 0; v < NV; v++) begin
      real want;
      real got;
      real above;
      if (pace_rate[v] == 0) continue;
      want = real'(pace_rate[v]) / 65536.0 * cycles;
      got = real'(m_cells[v]);
      // The bucket starts full with the burst and one round, and the window can hold one round more
      above = 4 + 2 * real'(pace_rate[v]) * NV / 65536.0 + 2 * 2.0;
      if (got < 0.99 * want || got > want + above) begin
        fail($sformatf("VOQ %0d sent %.1f cells against %.1f at rate %0d", v, got, want, pace_rate[v]));
      end
      $display("VOQ %0d sent %.1f cells against %.1f at rate %0d", v, got, want, pace_rate[v]);
    end
  endtask

  initial begin
    void'($value$plusargs("test=%s", test));
    void'($value$plusargs("to_peer_min=%d", to_peer_min));
    void'($value$plusargs("to_peer_max=%d", to_peer_max));
    void'($value$plusargs("from_peer_min=%d", from_peer_min));
    void'($value$plusargs("from_peer_max=%d", from_peer_max));
    delay_per_peer = $test$plusargs("delay_per_peer");
    void'($value$plusargs("trace_port=%d", trace_port));
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    ram_ctl = '0;
    rx_valid = 0;
    rx_hdr = '0;
    rx_data = '0;
    $display("test %s at %0d ports, seed %0d, cells cross in %0d to %0d cycles to the peers and %0d to %0d from them%s",
             test, PORTS, seed, to_peer_min, to_peer_max, from_peer_min, from_peer_max,
             delay_per_peer ? ", drawn once per peer" : "");

    case (test)
      // Oversubscribed reservations of 251 each: every rate must be 32,000 over the VOQ count
      "alloc251": begin
        string file;
        file = $sformatf("alloc251_%0d.txt", PORTS);
        dump = $fopen(file, "w");
        setup(32000);
        for (int j = 0; j < PORTS; j++) begin
          for (int k = 0; k < 8; k++) begin
            if (j == SELF) reserve(j * 8 + k, 251);
            else p_reserved[j][k] = 251;
            if (j == SELF) own_backlog[j*8+k] = 24'($urandom_range(0, 100000));
            else p_backlog[j][k] = $urandom_range(0, 100000);
          end
        end
        run_periods(6, 0, 0, 0, 1);
        for (int v = 0; v < NV; v++) begin
          if (set_rate[v] != 16'(32000 / NV) && room(`__LINE__)) begin
            fail($sformatf("VOQ %0d got %0d, not %0d", v, set_rate[v], 32000 / NV));
          end
        end
        $display("allocation took %0d cycles of 256 at %0d ports", alloc_cycles, PORTS);
        run_numpy(file);
      end

      // Random reports and capacities against the double-precision rates, and the pass time
      "alloc": begin
        string file;
        file = $sformatf("alloc_%0d_%0d.txt", PORTS, seed);
        dump = $fopen(file, "w");
        setup(32000);
        run_periods(10, 1, 500, 1 << 20, 1);
        capacity = 16'($urandom_range(8000, 60000));
        run_periods(10, 1, 2000, (1 << 24) - 1, 1);
        capacity = 16'(32000);
        run_periods(10, 1, 60, 5000, 1);
        $display("allocation took %0d cycles of 256 at %0d ports", alloc_cycles, PORTS);
        if (alloc_cycles > 256) fail("allocation pass longer than the period");
        run_numpy(file);
      end

      // Lost, late and replaced cells with rates moving between inputs
      "lost": begin
        setup(32000);
        drop_to_peer_pct = 30;
        drop_from_peer_pct = 30;
        for (int round = 0; round < 12; round++) begin
          new_reports(300, 1 << 16);
          dst_credit_ok = '1;
          if (round % 3 == 2) begin
            // Hold credit to some ports so that their cells are replaced
            for (int j = 0; j < PORTS; j++) dst_credit_ok[j] = $urandom_range(0, 2) != 0;
          end
          run_periods(3, 0, 0, 0, 0);
        end
        dst_credit_ok = '1;
        drop_to_peer_pct = 0;
        drop_from_peer_pct = 0;
        begin
          int released_before;
          released_before = int'(u_count.releases);
          run_periods(6, 0, 0, 0, 0);
          if (int'(u_count.releases) == released_before) fail("no set released once cells flowed again");
        end
        $display("highest applied sum %0d of %0d, %0d sets released, %0d cells replaced",
                 max_sum, capacity, u_count.releases, u_count.lost);
        if (u_count.lost == 0) fail("no control cell was replaced");
      end

      // A silent input, counted at base after 24 periods, then back after a reset
      "silent": begin
        int released_before;
        setup(32000);
        new_reports(300, 1 << 16);
        run_periods(6, 0, 0, 0, 0);
        p_silent[3] = 1;
        q_valid[5] = 0;
        run_periods(5, 0, 0, 0, 0);
        if (u_count.last_valid[3]) fail("cells to a silent input still carry valid rates");
        run_periods(COUNTED - 4, 0, 0, 0, 0);
        released_before = int'(u_count.releases);
        run_periods(4, 0, 0, 0, 0);
        if (int'(u_count.releases) == released_before) fail("no set released without the silent input");
        // Raise another input's reservations past the capacity while input 3 is counted at its base
        for (int k = 0; k < 8; k++) p_reserved[7][k] = 4000;
        released_before = int'(u_count.releases);
        run_periods(6, 0, 0, 0, 0);
        if (int'(u_count.releases) == released_before) fail("no set released after the raise");
        $display("highest applied sum %0d of %0d with input 3 at base %0d and input 7 raised", max_sum,
                 capacity, p_base[3][0] + p_base[3][1] + p_base[3][2] + p_base[3][3] +
                 p_base[3][4] + p_base[3][5] + p_base[3][6] + p_base[3][7]);
        for (int k = 0; k < 8; k++) p_reserved[7][k] = 150;
        // The input returns from reset: nothing applied and no echo
        p_silent[3] = 0;
        peer_reset(3);
        q_valid[5] = 1;
        drop_to_peer_pct = 40;
        run_periods(6, 0, 0, 0, 0);
        drop_to_peer_pct = 0;
        released_before = int'(u_count.releases);
        run_periods(6, 0, 0, 0, 0);
        if (int'(u_count.releases) == released_before) fail("no set released after the input returned");
        if (!u_count.last_valid[3]) fail("cells to the returned input are still invalid");
        $display("highest applied sum %0d of %0d, %0d fallbacks", max_sum, capacity,
                 u_count.fallbacks);
      end

      // The block resets while its cells are in flight; peers keep running
      "outreset": begin
        int released_before;
        setup(32000);
        new_reports(300, 1 << 16);
        run_periods(8, 0, 0, 0, 0);
        for (int round = 0; round < 3; round++) begin
          new_reports(300, 1 << 16);
          run_periods(2, 0, 0, 0, 0);
          repeat ($urandom_range(0, 255)) @(posedge clk);
          rst_n = 0;
          rx_queue.delete();
          repeat ($urandom_range(1, 300)) @(posedge clk);
          rst_n = 1;
          init_rams();
          snap_ok = 0;
          for (int j = 0; j < PORTS; j++) begin
            x_sil[j] = 0;
            x_fall[j] = 0;
            x_zero[j] = 0;
            for (int k = 0; k < 8; k++) begin
              x_app[j][k] = 0;
              x_base[j][k] = 0;
            end
          end
          run_periods(3, 0, 0, 0, 0);
        end
        released_before = int'(u_count.releases);
        run_periods(8, 0, 0, 0, 0);
        if (int'(u_count.releases) == released_before) fail("no set released after the resets");
        $display("highest applied sum %0d of %0d after three resets", max_sum, capacity);
      end

      // Inputs 3 and 5 hold half of the capacity each when the block resets. Input 3 is silent
      // from the reset on, the first cell to input 5 after it is lost, and input 7 then reserves
      // the whole capacity. The first set must wait for the 16th boundary.
      "restart_silent": begin
        setup(32000);
        for (int k = 0; k < 8; k++) begin
          p_reserved[3][k] = 2000;
          p_reserved[5][k] = 2000;
        end
        run_periods(8, 0, 0, 0, 0);
        if (peer_sum(3) != 16000 || peer_sum(5) != 16000) begin
          fail($sformatf("inputs 3 and 5 apply %0d and %0d before the reset, not 16000 each",
                         peer_sum(3), peer_sum(5)));
        end
        repeat ($urandom_range(0, 255)) @(posedge clk);
        p_silent[3] = 1;
        p_drop_next[5] = 1;
        reset_block(2);
        for (int k = 0; k < 8; k++) p_reserved[7][k] = 4000;
        for (int i = 0; i < 15; i++) begin
          run_periods(1, 0, 0, 0, 0);
          if (first_release >= 0) fail($sformatf("set %0d released after %0d periods without input 3",
                                                 first_release, i + 1));
        end
        run_periods(1, 0, 0, 0, 0);
        if (first_release != 16) fail($sformatf("first set after the reset is %0d, not 16", first_release));
        if (!zero_seen[5]) fail("input 5 never reported zero after the lost cell");
        run_periods(4, 0, 0, 0, 0);
        if (peer_sum(7) == 0) fail("input 7 applies nothing toward the block after the release");
        if (peer_sum(3) != 0) fail("silent input 3 still applies a rate");
        $display("first set %0d, input 7 applies %0d, highest applied sum %0d of %0d", first_release,
                 peer_sum(7), max_sum, capacity);
      end

      // Reservations that rise and fall every few periods, so that the sets alternate and each
      // release depends on the highest rates that the echoes and reports leave
      "kept": begin
        setup(32000);
        drop_to_peer_pct = 15;
        drop_from_peer_pct = 15;
        for (int round = 0; round < 16; round++) begin
          for (int j = 0; j < PORTS; j++) begin
            for (int k = 0; k < 8; k++) begin
              p_reserved[j][k] = ((round % 2 == 0) ? 80 : 10) * (1 + (j + k + round) % 3);
            end
          end
          run_periods(2 + round % 3, 0, 0, 0, 0);
        end
        $display("highest applied sum %0d of %0d, %0d sets released", max_sum, capacity,
                 u_count.releases);
        if (releases_checked < 8) fail($sformatf("only %0d releases to check", releases_checked));
      end

      // Backlogs that drift by 0.97 to 1.03 each period (drawn anew in drawn, cells lost in
      // drift_loss), and VOQ (3,0) that becomes backlogged at period 12: its rate must reach
      // port 3 within the bound, the sets must keep being released, and the applied rates must
      // stay within the capacity. The crossing bound D is the slowest crossing set by the
      // plusargs, in periods rounded up, and without lost cells the specification bounds the
      // release of every held set by 2D + 3 periods and the rate's arrival by 5D + 8 periods from
      // the snapshot that first holds the backlog.
      "drift", "drawn", "drift_loss": begin
        localparam int unsigned NEW_PORT = 3;
        localparam int START_PERIOD = 12;
        int drift_periods;
        int crossing;
        int bound;
        int reach_periods;
        int unsigned released_before;
        setup(28160 - 256 * (PORTS - 16));
        crossing = (to_peer_max > from_peer_max + int'(RX_FIRST) + 255 - int'(RX_LAST)) ?
            to_peer_max : from_peer_max + int'(RX_FIRST) + 255 - int'(RX_LAST);
        if (test == "drift_loss") begin
          drop_to_peer_pct = 10;
          drop_from_peer_pct = 10;
          bound = 12;
        end else begin
          bound_d = (crossing + 255) / 256;
          bound = 5 * bound_d + 8;
          $display("crossing bound D of %0d periods: releases within %0d periods, the new rate within %0d",
                   bound_d, 2 * bound_d + 3, bound);
        end
        drift_periods = 100 + 4 * bound;
        for (int j = 0; j < PORTS; j++) begin
          for (int k = 0; k < 8; k++) begin
            if (j == SELF) continue;
            p_reserved[j][k] = $urandom_range(0, capacity / (16 * PORTS) - 1);
            p_backlog[j][k] = $urandom_range(20000, 100000);
          end
        end
        p_reserved[NEW_PORT][0] = 0;
        p_backlog[NEW_PORT][0] = 0;
        released_before = u_count.releases;
        sum_total = 0;
        sum_cycles = 0;
        for (int i = 0; i < drift_periods; i++) begin
          for (int j = 0; j < PORTS; j++) begin
            for (int k = 0; k < 8; k++) begin
              longint b;
              if (j == SELF || (j == NEW_PORT && k == 0 && i < START_PERIOD)) continue;
              if (test == "drawn") b = $urandom_range(20000, 100000);
              else b = longint'(p_backlog[j][k]) * $urandom_range(9700, 10300) / 10000;
              p_backlog[j][k] = (b > 24'hFFFFFF) ? 24'hFFFFFF : int'(b);
            end
          end
          if (i == START_PERIOD) begin
            p_backlog[NEW_PORT][0] = 150000;
            watch_port = NEW_PORT;
            $display("period %0d: VOQ (%0d,0) reports a backlog of 150,000 bytes", i, NEW_PORT);
          end
          run_periods(1, 0, 0, 0, 0);
          if (i % 40 == 39) begin
            $display("period %0d: %0d sets released, highest applied sum %0d of %0d", i,
                     u_count.releases - released_before, max_sum, capacity);
          end
        end
        reach_periods = (watch_reach_cycle < 0) ? -1 :
            int'((watch_reach_cycle - watch_snap_cycle + 255) / 256);
        if (reach_periods >= 0) begin
          $display("VOQ (%0d,0) applied a rate of %0d, %0d periods after the snapshot that first held its backlog, bound %0d",
                   NEW_PORT, watch_reach_rate, reach_periods, bound);
        end
        $display("%0d sets released in %0d periods, applied sum %0.1f%% of capacity on average, highest %0d of %0d",
                 u_count.releases - released_before, drift_periods,
                 100.0 * real'(sum_total) / real'(sum_cycles) / real'(capacity), max_sum, capacity);
        if (watch_snap_cycle < 0) fail($sformatf("no report of VOQ (%0d,0) reached the block", NEW_PORT));
        if (reach_periods < 0 || reach_periods > bound) begin
          fail($sformatf("VOQ (%0d,0) applied no rate within %0d periods of the snapshot that first held its backlog",
                         NEW_PORT, bound));
        end
        if (bound_d > 0 && u_count.releases - released_before < drift_periods / (2 * bound_d + 4)) begin
          fail($sformatf("only %0d sets released in %0d periods", u_count.releases - released_before,
                         drift_periods));
        end
      end

      // Oversubscribed reservations, so that bases equal rates. Port 2's rate falls in a set that
      // port 1 gets and port 2 never does, then both fall back: port 1 must fall back to the base
      // of the released set, not to the higher one of the set it got unreleased.
      "fallback_oversub": begin
        int unsigned released_before;
        setup(32000);
        p_reserved[1][0] = 20000;
        p_reserved[2][0] = 30000;
        run_periods(8, 0, 0, 0, 0);
        $display("ports 1 and 2 apply %0d and %0d", p_app[1][0], p_app[2][0]);
        if (p_app[1][0] == 0 || p_app[2][0] == 0) fail("no released set reached ports 1 and 2");
        p_reserved[1][0] = 30000;
        p_reserved[2][0] = 20000;
        p_drop_next[2] = 1000;
        run_periods(4, 0, 0, 0, 0);
        $display("port 1 applies %0d with base %0d, port 2 applies %0d with base %0d",
                 p_app[1][0], p_base[1][0], p_app[2][0], p_base[2][0]);
        p_drop_next[1] = 1000;
        run_periods(7, 0, 0, 0, 0);
        $display("after fallback port 1 applies %0d and port 2 applies %0d", p_app[1][0],
                 p_app[2][0]);
        if (!p_fall[1] || !p_fall[2]) fail("ports 1 and 2 did not fall back");
        p_drop_next[1] = 0;
        p_drop_next[2] = 0;
        released_before = u_count.releases;
        run_periods(6, 0, 0, 0, 0);
        if (u_count.releases == released_before) fail("no set released once cells flowed again");
        $display("highest applied sum %0d of %0d", max_sum, capacity);
      end

      // One-bit and then two-bit flips in the backlog word of the last port: corrected words give
      // the exact rates, and an uncorrectable word counts as no backlog
      "backlog_ecc": begin
        string file;
        file = $sformatf("backlog_ecc_%0d_%0d.txt", PORTS, seed);
        dump = $fopen(file, "w");
        setup(32000);
        run_periods(3, 1, 300, 1 << 20, 1);
        for (int round = 0; round < 3; round++) begin
          backlog_flip = 1;
          run_periods(2, 1, 300, 1 << 20, 1);
        end
        if (backlog_corr == 0) fail("no corrected read of the backlog RAM reported");
        if (backlog_uncorr != 0) fail("a one-bit flip in the backlog RAM reported as uncorrectable");
        for (int round = 0; round < 3; round++) begin
          backlog_flip = 2;
          run_periods(2, 1, 300, 1 << 20, 1);
        end
        run_periods(2, 1, 300, 1 << 20, 1);
        if (backlog_uncorr == 0) fail("no uncorrectable read of the backlog RAM reported");
        $display("backlog RAM: %0d corrected and %0d uncorrectable reads reported", backlog_corr,
                 backlog_uncorr);
        run_numpy(file);
      end

      // Backlogs and reservations that move every three or four periods, peers that fall back
      // because the block's cells to them are lost, and reports that come in the last cycles of
      // a period, after the last cycle in which the block starts an echo's lookup. The late
      // reports name no report number, and those without an echo must move no highest rate.
      "late": begin
        setup(32000);
        drop_to_peer_pct = 5;
        drop_from_peer_pct = 5;
        late_pct = 10;
        late_noecho_pct = 80;
        for (int round = 0; round < 16; round++) begin
          new_reports(300, 1 << 16);
          for (int f = 0; f < 2; f++) p_drop_next[$urandom_range(1, PORTS - 1)] = 4;
          run_periods(8, 0, 0, 0, 0);
        end

        // Reservations alone, rising and falling, and a peer that restarts from its reset in
        // the first period of every round
        for (int round = 0; round < 40; round++) begin
          for (int j = 0; j < PORTS; j++) begin
            for (int k = 0; k < 8; k++) begin
              p_reserved[j][k] = ((round % 2 == 0) ? 80 : 10) * (1 + (j + k + round) % 3);
              p_backlog[j][k] = 0;
            end
          end
          p_reset_next[$urandom_range(1, PORTS - 1)] = 1;
          run_periods(2 + round % 3, 0, 0, 0, 0);
        end
        $display("%0d late reports without an echo, %0d sets released, highest applied sum %0d of %0d",
                 late_noecho_reports, u_count.releases, max_sum, capacity);
        if (late_noecho_reports < 10) fail($sformatf("only %0d late reports without an echo", late_noecho_reports));
        if (model_releases < 8) fail($sformatf("only %0d releases to check", model_releases));
      end

      // Two bits flipped in port 5's rates of the set before the newest: the lookup that reads
      // them must report the word and take it as the highest rate, and releases stay safe
      "kept_ecc": begin
        int uncorr_before;
        setup(32000);
        for (int round = 0; round < 6; round++) begin
          for (int j = 0; j < PORTS; j++) begin
            for (int k = 0; k < 8; k++) p_reserved[j][k] = ((round % 2 == 0) ? 80 : 10) * (1 + (j + k) % 3);
          end
          run_periods(2, 0, 0, 0, 0);
        end
        uncorr_before = ram_uncorr;
        @(posedge clk);
        ram_ctl.inj_valid <= 1'b1;
        ram_ctl.inj_ram <= 8'(RAMID_FABSCHED_EXT_BASE);
        ram_ctl.inj_addr <= 24'(((period + 3) % 4) * PORTS + 5);
        ram_ctl.inj_bit0 <= 10'd3;
        ram_ctl.inj_bit1 <= 10'd70;
        ram_ctl.inj_two <= 1'b1;
        @(posedge clk);
        ram_ctl.inj_valid <= 1'b0;
        run_periods(6, 0, 0, 0, 0);
        if (ram_uncorr == uncorr_before) fail("the flipped word was never reported");
        $display("%0d uncorrectable reads reported, %0d sets released", ram_uncorr - uncorr_before,
                 u_count.releases);
      end

      // Every input hears the block after its reset: the first set goes out at the boundary after
      // the last zero report
      "restart_echo": begin
        setup(32000);
        new_reports(300, 1 << 16);
        run_periods(6, 0, 0, 0, 0);
        for (int round = 0; round < 3; round++) begin
          repeat ($urandom_range(0, 255)) @(posedge clk);
          reset_block(1);
          new_reports(300, 1 << 16);
          run_periods(6, 0, 0, 0, 0);
          for (int j = 0; j < PORTS; j++) begin
            if (j != SELF && !zero_seen[j]) fail($sformatf("input %0d reported no zero", j));
          end
          if (first_release != int'(last_zero_period) + 1) begin
            fail($sformatf("first set after the reset is %0d, the last zero came in period %0d",
                           first_release, last_zero_period));
          end
          $display("reset %0d: last zero in period %0d, first set %0d", round, last_zero_period,
                   first_release);
        end
        $display("highest applied sum %0d of %0d", max_sum, capacity);
      end

      // The block as an input: output 4 goes silent for 20 periods, output 6 resets
      "zero16": begin
        setup(32000);
        for (int k = 0; k < 8; k++) begin
          reserve(4 * 8 + k, 500 + 100 * k);
          reserve(6 * 8 + k, 500 + 100 * k);
        end

        // Start past the block's 124th boundary, from which it takes bases from its reservations
        run_periods(ACK_OPEN + 6, 0, 0, 0, 0);
        q_silent[4] = 1;
        q_fresh[6] = 1;
        run_periods(3, 0, 0, 0, 0);
        for (int j = 0; j < PORTS; j++) begin
          if (j != SELF && u_count.last_zero[j] != (j == 6)) begin
            fail($sformatf("cells to port %0d carry zero %0d", j, u_count.last_zero[j]));
          end
        end
        run_periods(9, 0, 0, 0, 0);
        if (applied[4*8+:8] == '0) fail("output 4 silent for 12 periods: no base applied toward it");
        run_periods(8, 0, 0, 0, 0);
        for (int k = 0; k < 8; k++) begin
          if (applied[4*8+k] != 0) fail($sformatf("rate %0d applied toward silent output 4", applied[4*8+k]));
          if (applied[6*8+k] != 0) fail($sformatf("rate %0d applied toward reset output 6", applied[6*8+k]));
        end
        q_silent[4] = 0;
        q_fresh[6] = 0;
        run_periods(4, 0, 0, 0, 0);
        if (u_count.last_zero[6]) fail("cells to port 6 still carry zero after its release");
        $display("%0d fallbacks", u_count.fallbacks);
      end

      // Ports A and B reserve 0.9 and 0.6 of the capacity in class 0 and every port has a backlog.
      // After the sets from these reservations are released, A and B swap their reservations in
      // one report and then send nothing more, while they still receive. The block counts both at
      // the base of the last set it released to them, so no set sums past the capacity.
      "swap_silent": begin
        localparam int unsigned PORT_A = 1;
        localparam int unsigned PORT_B = 2;
        int unsigned cap;
        int unsigned base_a;
        int unsigned base_b;
        int sum;
        setup(28160 - 256 * (PORTS - 16));
        cap = capacity;
        for (int j = 0; j < PORTS; j++) begin
          if (j != SELF) p_backlog[j][0] = $urandom_range(20000, 100000);
        end
        p_reserved[PORT_A][0] = cap * 9 / 10;
        p_reserved[PORT_B][0] = cap * 6 / 10;
        base_a = int'(longint'(p_reserved[PORT_A][0]) * cap / (p_reserved[PORT_A][0] + p_reserved[PORT_B][0]));
        base_b = int'(longint'(p_reserved[PORT_B][0]) * cap / (p_reserved[PORT_A][0] + p_reserved[PORT_B][0]));
        run_periods(14, 0, 0, 0, 0);
        $display("ports A and B apply %0d and %0d, the oversubscribed rates %0d and %0d", p_app[PORT_A][0],
                 p_app[PORT_B][0], base_a, base_b);
        if (p_app[PORT_A][0] != base_a || p_app[PORT_B][0] != base_b) begin
          fail($sformatf("ports A and B apply %0d and %0d, not %0d and %0d", p_app[PORT_A][0],
                         p_app[PORT_B][0], base_a, base_b));
        end
        p_reserved[PORT_A][0] = cap * 6 / 10;
        p_reserved[PORT_B][0] = cap * 9 / 10;
        run_periods(1, 0, 0, 0, 0);
        p_mute[PORT_A] = 1;
        p_mute[PORT_B] = 1;
        run_periods(COUNTED + 16, 0, 0, 0, 0);
        sum = 0;
        for (int v = 0; v < voq_count; v++) sum += set_rate[v];
        $display("held set %0d gives A %0d and B %0d and sums to %0d of %0d, ports apply %0d and %0d",
                 dut.set_num, set_rate[PORT_A*8], set_rate[PORT_B*8], sum, capacity, p_app[PORT_A][0],
                 p_app[PORT_B][0]);
        if (set_rate[PORT_A*8] != base_a || set_rate[PORT_B*8] != base_b) begin
          fail($sformatf("silent ports A and B counted at %0d and %0d, not at the bases %0d and %0d of the last release",
                         set_rate[PORT_A*8], set_rate[PORT_B*8], base_a, base_b));
        end
        if (sum > int'(capacity)) fail($sformatf("held set sums to %0d past capacity %0d", sum, capacity));
        $display("highest applied sum %0d of %0d", max_sum, capacity);
      end

      // Port A reserves 0.2 of the capacity in class 0 and port B nothing, both with backlogs. A
      // raises its reservation to 0.5 and every report of A is lost from then on, while it still
      // receives: its base stays at the acknowledged reservation, and the block counts it there.
      // Then the same with the block as the input: its reports to output port O are lost from its
      // raise on, so O's cells name older reports and the block falls back to its old reservation.
      "lost_raise": begin
        localparam int unsigned PORT_A = 1;
        localparam int unsigned PORT_B = 2;
        int unsigned out_port;
        int unsigned cap;
        int unsigned low;
        int unsigned high;
        int unsigned share;
        int unsigned only_low[8];
        setup(28160 - 256 * (PORTS - 16));
        cap = capacity;
        out_port = PORTS - 1;
        low = cap / 5;
        high = cap / 2;
        share = (cap - low) / 2;
        for (int k = 0; k < 8; k++) only_low[k] = (k == 0) ? low : 0;
        p_reserved[PORT_A][0] = low;
        p_backlog[PORT_A][0] = 100000;
        p_backlog[PORT_B][0] = 100000;
        run_periods(14, 0, 0, 0, 0);
        $display("ports A and B apply %0d and %0d", p_app[PORT_A][0], p_app[PORT_B][0]);
        if (p_app[PORT_A][0] != low + share || p_app[PORT_B][0] != share) begin
          fail($sformatf("ports A and B apply %0d and %0d, not %0d and %0d", p_app[PORT_A][0],
                         p_app[PORT_B][0], low + share, share));
        end
        if (p_rack[PORT_A][0] != low) fail($sformatf("port A acknowledged %0d, not %0d", p_rack[PORT_A][0], low));
        p_reserved[PORT_A][0] = high;
        p_mute[PORT_A] = 1;
        run_periods(COUNTED + 16, 0, 0, 0, 0);
        $display("port A applies %0d with base %0d and acknowledged reservation %0d, port B applies %0d",
                 p_app[PORT_A][0], p_base[PORT_A][0], p_rack[PORT_A][0], p_app[PORT_B][0]);
        if (p_rack[PORT_A][0] != low || p_base[PORT_A][0] != low || p_app[PORT_A][0] != low) begin
          fail($sformatf("port A applies %0d with base %0d and acknowledged reservation %0d, not %0d",
                         p_app[PORT_A][0], p_base[PORT_A][0], p_rack[PORT_A][0], low));
        end
        if (p_app[PORT_B][0] != cap - low) begin
          fail($sformatf("port B applies %0d, not the %0d left beside A counted at base", p_app[PORT_B][0],
                         cap - low));
        end

        // The block as the input, past its 124th boundary so that it takes acknowledgments
        q_fixed[out_port] = 1;
        q_fixed_rate[out_port] = cap;
        reserve(out_port * 8, low);
        while (x_bounds < ACK_OPEN) run_periods(1, 0, 0, 0, 0);
        run_periods(4, 0, 0, 0, 0);
        fallback_check(out_port, only_low, "before the raise");
        p_drop_next[out_port] = 1000000;
        reserve(out_port * 8, high);
        run_periods(6, 0, 0, 0, 0);
        fallback_check(out_port, only_low, "after a raise that no report carried");
        p_drop_next[out_port] = 0;
        $display("highest applied sum %0d of %0d", max_sum, capacity);
      end

      // The block as an input toward output port O, which releases a fixed rate every period. Its
      // base from a set is the lower of the rate and its acknowledged reservation, which O's cells
      // acknowledge with a report sent after the latest write, never in the first 124 boundaries
      // after a reset. A raised reservation waits for such a report, a lowered one applies at once.
      // Each step makes the block fall back and reads its base from the applied rates.
      "ack": begin
        int unsigned out_port;
        int unsigned first[8];
        int unsigned raised[8];
        int unsigned lowered[8];
        int unsigned none[8];
        int unsigned write_period;
        setup(32000);
        out_port = (PORTS > 4) ? 4 : 2;
        q_fixed[out_port] = 1;
        q_fixed_rate[out_port] = 3000;
        for (int k = 0; k < 8; k++) begin
          first[k] = 500 + 100 * k;
          raised[k] = 2000 + 100 * k;
          lowered[k] = 200 + 50 * k;
          none[k] = 0;
          reserve(out_port * 8 + k, first[k]);
        end
        for (int round = 0; round < (ACK_OPEN - 8) / 8; round++) begin
          run_periods(7, 0, 0, 0, 0);
          fallback_check(out_port, none, $sformatf("at boundary %0d after the reset", x_bounds));
        end
        while (x_bounds < ACK_OPEN) run_periods(1, 0, 0, 0, 0);
        run_periods(2, 0, 0, 0, 0);
        fallback_check(out_port, first, "past the 124th boundary");

        // A raise, with O naming a report from before the write, then one from the period of the
        // write, then a later one
        q_report_hold[out_port] = 1;
        for (int k = 0; k < 8; k++) reserve(out_port * 8 + k, raised[k]);
        repeat (12) @(posedge clk);
        write_period = period;
        run_periods(3, 0, 0, 0, 0);
        fallback_check(out_port, first, "after a raise with older reports");
        q_report_force[out_port] = write_period;
        run_periods(3, 0, 0, 0, 0);
        fallback_check(out_port, first, "after a raise with the report of the period of the write");
        q_report_force[out_port] = -1;
        q_report_hold[out_port] = 0;
        run_periods(3, 0, 0, 0, 0);
        fallback_check(out_port, raised, "after a raise with a later report");

        // A lowering write, with O naming a report from before it
        q_report_hold[out_port] = 1;
        for (int k = 0; k < 8; k++) reserve(out_port * 8 + k, lowered[k]);
        run_periods(2, 0, 0, 0, 0);
        fallback_check(out_port, lowered, "after a lowering write with older reports");
        q_report_hold[out_port] = 0;

        // A reset of the block: nothing acknowledged before its 124th boundary again
        reset_block(2);
        for (int round = 0; round < (ACK_OPEN - 8) / 8; round++) begin
          run_periods(7, 0, 0, 0, 0);
          fallback_check(out_port, none, $sformatf("at boundary %0d after a reset of the block", x_bounds));
        end
        while (x_bounds < ACK_OPEN) run_periods(1, 0, 0, 0, 0);
        run_periods(2, 0, 0, 0, 0);
        fallback_check(out_port, lowered, "past the 124th boundary after a reset of the block");
        $display("highest applied sum %0d of %0d", max_sum, capacity);
      end

      // Port A hears nothing from the block from period 10 on while its reports still arrive, and
      // its backlog falls, so every later set lowers its rate. The release waits until A's report
      // without an echo makes it deaf and the block counts it at base, within 38 periods of the
      // last release that reached it, and then every set is released again.
      "deaf": begin
        localparam int unsigned PORT_A = 1;
        localparam int DEAF_WAIT = 38;
        int released_before;
        setup(28160 - 256 * (PORTS - 16));
        for (int j = 0; j < PORTS; j++) begin
          if (j == SELF) continue;
          p_reserved[j][0] = capacity / (4 * PORTS);
          p_backlog[j][0] = 50000;
        end
        p_backlog[PORT_A][0] = 200000;
        run_periods(10, 0, 0, 0, 0);
        if (p_app[PORT_A][0] == 0) fail("port A applies nothing before it goes deaf");
        p_drop_next[PORT_A] = 1000000;
        p_backlog[PORT_A][0] = 1000;
        max_gap = 0;
        run_periods(DEAF_WAIT + 10, 0, 0, 0, 0);
        $display("longest wait for a release %0d periods, port A applies %0d with base %0d", max_gap,
                 p_app[PORT_A][0], p_base[PORT_A][0]);
        if (max_gap > DEAF_WAIT) fail($sformatf("no set released for %0d periods with port A deaf", max_gap));
        released_before = int'(u_count.releases);
        run_periods(6, 0, 0, 0, 0);
        if (int'(u_count.releases) - released_before < 5) begin
          fail($sformatf("%0d sets released in 6 periods after port A's highest rate fell",
                         int'(u_count.releases) - released_before));
        end
        p_drop_next[PORT_A] = 0;
        $display("highest applied sum %0d of %0d", max_sum, capacity);
      end

      // Port A hears nothing from the block until its report without an echo makes it deaf, and
      // hears it again from the next period on. Its backlog halves meanwhile, so the held set
      // lowers its rate but leaves it well above its base. No input may then apply more than its
      // highest rate, and the applied rates must stay within the capacity.
      "deaf_back": begin
        localparam int unsigned PORT_A = 1;
        int periods;
        setup(28160 - 256 * (PORTS - 16));
        for (int j = 0; j < PORTS; j++) begin
          if (j == SELF) continue;
          p_reserved[j][0] = capacity / (4 * PORTS);
          p_backlog[j][0] = 50000;
        end
        p_backlog[PORT_A][0] = 400000;
        run_periods(10, 0, 0, 0, 0);
        p_drop_next[PORT_A] = 1000000;
        p_backlog[PORT_A][0] = 200000;
        periods = 0;
        while (!m_deaf[PORT_A] && periods < 60) begin
          run_periods(1, 0, 0, 0, 0);
          periods++;
        end
        if (!m_deaf[PORT_A]) fail("port A never became deaf");
        p_drop_next[PORT_A] = 0;
        $display("port A deaf after %0d periods without a cell, applies %0d with base %0d", periods,
                 p_app[PORT_A][0], p_base[PORT_A][0]);
        run_periods(10, 0, 0, 0, 0);
        $display("port A applies %0d, highest applied sum %0d of %0d", p_app[PORT_A][0], max_sum,
                 capacity);
      end

      // Port P's reports pause for five periods, and the block's cell to it in the next period
      // waits for credit until P's next report has arrived. That cell must carry rates_valid as
      // decided at the boundary that started the period, clear. Three rounds.
      "valid_credit": begin
        int unsigned port_p;
        setup(32000);
        port_p = (PORTS > 4) ? 5 : 2;
        new_reports(300, 1 << 16);
        run_periods(6, 0, 0, 0, 0);
        for (int round = 0; round < 3; round++) begin
          p_mute[port_p] = 1;
          run_periods(5, 0, 0, 0, 0);
          dst_credit_ok[port_p] = 0;
          p_mute[port_p] = 0;
          fork
            run_periods(1, 0, 0, 0, 0);
            begin
              mzp_cell_hdr_t h;
              wait_boundary();
              repeat (120) @(posedge clk);
              dst_credit_ok[port_p] = 1;
              @(posedge clk);
              h = mzp_cell_hdr_t'(ctrl_hdr);
              while (!(ctrl_valid && ctrl_ready && 32'(h.dst) == port_p)) begin
                @(posedge clk);
                h = mzp_cell_hdr_t'(ctrl_hdr);
              end
              $display("round %0d: cell to port %0d sent %0d cycles after its report, rates_valid %0d",
                       round, port_p, now - last_report_cycle[port_p], ctrl_data[32]);
              if (last_report_cycle[port_p] < 0 || now - last_report_cycle[port_p] > 200) begin
                fail($sformatf("round %0d: port %0d's report did not arrive before the waiting cell",
                               round, port_p));
              end
              if (ctrl_data[32]) begin
                fail($sformatf("round %0d: cell to port %0d carries rates_valid, though it had been silent for five periods at the boundary",
                               round, port_p));
              end
            end
          join
          run_periods(3, 0, 0, 0, 0);
          if (!u_count.last_valid[port_p]) fail($sformatf("round %0d: no valid rates to port %0d again", round, port_p));
        end
      end

      // The block resets while output port O names one of the block's reports from before the
      // reset, and O hears nothing from the block after it, so it keeps naming that report, which
      // a count from the reset would take as newer than any write. The block must take no
      // acknowledgment before its 124th boundary, and must take one from then on.
      "ack_reset": begin
        int unsigned out_port;
        int unsigned first[8];
        int unsigned none[8];
        setup(32000);
        out_port = (PORTS > 4) ? 4 : 2;
        q_fixed[out_port] = 1;
        q_fixed_rate[out_port] = 3000;
        for (int k = 0; k < 8; k++) begin
          first[k] = 500 + 100 * k;
          none[k] = 0;
          reserve(out_port * 8 + k, first[k]);
        end
        run_periods(20, 0, 0, 0, 0);
        q_report_hold[out_port] = 1;
        p_drop_next[out_port] = 1000000;
        reset_block(2);
        $display("port %0d names report %0d from before the reset", out_port, q_report_held[out_port]);
        for (int round = 0; round < (ACK_OPEN - 8) / 8; round++) begin
          run_periods(7, 0, 0, 0, 0);
          fallback_check(out_port, none, $sformatf("at boundary %0d after the reset", x_bounds));
        end
        while (x_bounds < ACK_OPEN) run_periods(1, 0, 0, 0, 0);
        run_periods(2, 0, 0, 0, 0);
        fallback_check(out_port, first, "past the 124th boundary");
        p_drop_next[out_port] = 0;
      end

      // Port A hears one of the block's cells in eight while its backlog drifts. Releases must go
      // on within the 51 periods in which the block counts a deaf input at base, and the applied
      // rates must stay within the capacity.
      "deaf_flicker": begin
        localparam int unsigned PORT_A = 1;
        localparam int DEAF_BOUND = 51;
        int unsigned released_before;
        setup(28160 - 256 * (PORTS - 16));
        for (int j = 0; j < PORTS; j++) begin
          if (j == SELF) continue;
          p_reserved[j][0] = capacity / (4 * PORTS);
          p_backlog[j][0] = $urandom_range(20000, 100000);
        end
        run_periods(10, 0, 0, 0, 0);
        p_hear_every[PORT_A] = 8;
        max_gap = 0;
        released_before = u_count.releases;
        for (int i = 0; i < 150; i++) begin
          for (int j = 0; j < PORTS; j++) begin
            longint b;
            if (j == SELF) continue;
            b = longint'(p_backlog[j][0]) * $urandom_range(9700, 10300) / 10000;
            p_backlog[j][0] = int'(b);
          end
          run_periods(1, 0, 0, 0, 0);
        end
        $display("%0d sets released in 150 periods, longest wait for a release %0d periods, highest applied sum %0d of %0d",
                 u_count.releases - released_before, max_gap, max_sum, capacity);
        if (max_gap > DEAF_BOUND) fail($sformatf("no set released for %0d periods", max_gap));
        if (u_count.releases - released_before < 150 / DEAF_BOUND) fail("releases stopped");
        p_hear_every[PORT_A] = 0;
      end

      // Port A's rate falls and it echoes only a set that the block no longer keeps, so the held
      // set that lowers its rate waits for about 250 periods, past a wrap of the period counter.
      // Then A echoes what it gets and the sets are released every period again. No ready set may
      // take the number of the long-held set while it is held or in the 40 periods after its last
      // send, and the model checks that the block keeps the held set instead.
      "long_hold": begin
        localparam int unsigned PORT_A = 1;
        int unsigned long_set;
        int held_periods;
        setup(32000);
        new_reports(300, 1 << 16);
        for (int k = 0; k < 8; k++) p_backlog[PORT_A][k] = 200000;
        run_periods(10, 0, 0, 0, 0);
        p_echo_force[PORT_A] = (p_new[PORT_A] + 200) % 256;
        for (int k = 0; k < 8; k++) p_backlog[PORT_A][k] = 1000;
        run_periods(3, 0, 0, 0, 0);
        long_set = m_newest;
        while (m_boundaries - m_newest_first < 250 && m_newest == long_set) run_periods(1, 0, 0, 0, 0);
        held_periods = m_boundaries - m_newest_first;
        $display("set %0d held for %0d periods, released %0d", long_set, held_periods, m_held_released);
        if (m_newest != long_set || held_periods < LONG_HOLD) fail($sformatf("set %0d was not held for %0d periods",
                                                                             long_set, LONG_HOLD));
        p_echo_force[PORT_A] = -1;
        run_periods(LONG_KEEP, 0, 0, 0, 0);
        if (!m_long_ok || m_long_num != long_set) fail($sformatf("set %0d never counted as held long", long_set));
        $display("after the long hold: %0d sets released in all, newest set %0d", u_count.releases, m_newest);
      end

      // Ports A and B reserve 4,000 and 28,000 in class 0, and the block's cells take 600 cycles
      // to reach A and 30 to reach the others, so A echoes the set of three periods before. For
      // one report the two swap their reservations, so that A's rate rises and B's falls in set S,
      // and then both reserve 16,000. S is released once B echoes it, and in that period A echoes
      // the set before S, which must leave A's highest rate at S's 28,000: A is about to take S.
      // The next set gives A 16,000 and must wait for A's echo of it.
      "kept_released": begin
        localparam int unsigned PORT_A = 1;
        localparam int unsigned PORT_B = 2;
        int folds_before;
        setup(32000);
        delay_per_peer = 1;
        for (int j = 0; j < PORTS; j++) p_to_delay[j] = 30;
        p_to_delay[PORT_A] = 600;
        $display("cells cross in %0d cycles to port A and %0d to the others", p_to_delay[PORT_A],
                 p_to_delay[PORT_B]);
        p_reserved[PORT_A][0] = 4000;
        p_reserved[PORT_B][0] = 28000;
        run_periods(12, 0, 0, 0, 0);
        if (p_app[PORT_A][0] != 4000 || p_app[PORT_B][0] != 28000) begin
          fail($sformatf("ports A and B apply %0d and %0d, not 4000 and 28000", p_app[PORT_A][0],
                         p_app[PORT_B][0]));
        end

        // Swap for one report, then meet halfway
        p_reserved[PORT_A][0] = 28000;
        p_reserved[PORT_B][0] = 4000;
        run_periods(1, 0, 0, 0, 0);
        p_reserved[PORT_A][0] = 16000;
        p_reserved[PORT_B][0] = 16000;
        folds_before = echo_fold_newest;
        run_periods(12, 0, 0, 0, 0);
        $display("%0d echoes of an older set after the newest was released, ports A and B apply %0d and %0d",
                 echo_fold_newest - folds_before, p_app[PORT_A][0], p_app[PORT_B][0]);
        if (echo_fold_newest == folds_before) fail("no echo of an older set came after the newest set's release");
        if (p_app[PORT_A][0] != 16000 || p_app[PORT_B][0] != 16000) begin
          fail($sformatf("ports A and B apply %0d and %0d at the end, not 16000 each", p_app[PORT_A][0],
                         p_app[PORT_B][0]));
        end
        $display("highest applied sum %0d of %0d", max_sum, capacity);
      end

      // The same crossings, with ports A and B at 16,000 and 4,000. A's rate falls to 4,000 and B's
      // rises to 14,000 in set S1, then A reserves 12,000 and B 6,000 for one report, then they go
      // back. CAPACITY falls by 1,000 at each of these three snapshots, so S2 (A at 12,000) and S3
      // (A at 4,000) each replace the held set unreleased. A's echo of S1 must then lower its
      // highest rate to 4,000, leaving out S2, which was never released, and S3 must be released
      // at the next boundary.
      "kept_unreleased": begin
        localparam int unsigned PORT_A = 1;
        localparam int unsigned PORT_B = 2;
        int skips_before;
        int unsigned releases_before;
        setup(32000);
        delay_per_peer = 1;
        for (int j = 0; j < PORTS; j++) p_to_delay[j] = 30;
        p_to_delay[PORT_A] = 600;
        $display("cells cross in %0d cycles to port A and %0d to the others", p_to_delay[PORT_A],
                 p_to_delay[PORT_B]);
        p_reserved[PORT_A][0] = 16000;
        p_reserved[PORT_B][0] = 4000;
        run_periods(12, 0, 0, 0, 0);
        if (p_app[PORT_A][0] != 16000 || p_app[PORT_B][0] != 4000) begin
          fail($sformatf("ports A and B apply %0d and %0d, not 16000 and 4000", p_app[PORT_A][0],
                         p_app[PORT_B][0]));
        end

        // Three reports, each taken into a snapshot with a lower capacity
        skips_before = echo_skip_unreleased;
        releases_before = u_count.releases;
        max_gap = 0;
        p_reserved[PORT_A][0] = 4000;
        p_reserved[PORT_B][0] = 14000;
        run_periods(1, 0, 0, 0, 0);
        capacity = 16'(31000);
        p_reserved[PORT_A][0] = 12000;
        p_reserved[PORT_B][0] = 6000;
        run_periods(1, 0, 0, 0, 0);
        capacity = 16'(30000);
        p_reserved[PORT_A][0] = 4000;
        p_reserved[PORT_B][0] = 14000;
        run_periods(1, 0, 0, 0, 0);
        capacity = 16'(29000);
        run_periods(12, 0, 0, 0, 0);
        $display("%0d echoes left out an unreleased set, %0d sets released, ports A and B apply %0d and %0d",
                 echo_skip_unreleased - skips_before, u_count.releases - releases_before,
                 p_app[PORT_A][0], p_app[PORT_B][0]);
        if (echo_skip_unreleased == skips_before) fail("no echo came across a set that was never released");

        // S1 is first sent two boundaries after its report and A's echo of it comes three periods
        // later, so S3 goes out with the fifth boundary from S1's
        if (max_gap > 4) fail($sformatf("no set released for %0d periods, S3 was due after 4", max_gap));
        if (p_app[PORT_A][0] != 4000 || p_app[PORT_B][0] != 14000) begin
          fail($sformatf("ports A and B apply %0d and %0d at the end, not 4000 and 14000", p_app[PORT_A][0],
                         p_app[PORT_B][0]));
        end
        $display("highest applied sum %0d of %0d", max_sum, capacity);
      end

      "pace": begin
        setup(32000);
        enable = 0;
        run_pace();
      end

      "pace_full": begin
        setup(32000);
        enable = 0;
        run_pace_full();
      end

      "pace_charge": begin
        setup(32000);
        enable = 0;
        run_pace_charge();
      end

      default: fail($sformatf("unknown test %s", test));
    endcase

    $display("%0d releases checked against the rates the peers may still apply", releases_checked);
    $display("model: %0d releases checked against the highest rates, %0d boundaries held a set back, %0d sets sent, %0d cells and %0d reports followed",
             model_releases, model_held, m_replaced, model_cells, model_reports);
    $display("model: %0d boundaries checked for a due release, longest wait for a release %0d periods, oldest held set %0d periods",
             model_late_checks, max_gap, max_age);
    $display("acknowledgments taken: %0d by the peers, %0d by the block", p_acks, x_acks);
    $display("model: %0d cells named a report for a set computed without one", report_unnamed);
    $display("model: %0d echoes lowered to a newest set released in their period, %0d left out an unreleased set",
             echo_fold_newest, echo_skip_unreleased);
    if (errors == 0) $display("PASS");
    $finish;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      u_count.releases <= 0;
      u_count.lost <= 0;
      u_count.fallbacks <= 0;
    end else begin
      if (release_pulse) u_count.releases <= u_count.releases + 1;
      if (release_pulse && first_release < 0) first_release = int'(released_num);
      if (lost_pulse) u_count.lost <= u_count.lost + 1;
      if (fallback_pulse) u_count.fallbacks <= u_count.fallbacks + 1;
      if (ctrl_valid && ctrl_ready) u_count.last_valid[ctrl_hdr[5:1]] <= ctrl_data[32];
      if (ctrl_valid && ctrl_ready) u_count.last_zero[ctrl_hdr[5:1]] <= ctrl_data[36];
    end
  end

  initial begin
    #50ms;
    $display("FAIL: time-out");
    $finish;
  end

endmodule

module tb_fabsched_xchg;
  tb_fabsched_xchg_core #(.PORTS(16)) core ();
endmodule

module tb_fabsched_xchg32;
  tb_fabsched_xchg_core #(.PORTS(32)) core ();
endmodule

module tb_fabsched_xchg4;
  tb_fabsched_xchg_core #(.PORTS(4)) core ();
endmodule
