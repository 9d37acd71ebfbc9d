// Rate exchange of the other switch ports

localparam int unsigned XCHG_PERIOD = 256;
localparam int unsigned XCHG_CLASSES = 8;
localparam int unsigned XCHG_HISTORY = 4;
localparam int unsigned XCHG_FALLBACK_PERIODS = 4;
localparam int unsigned XCHG_COUNTED_PERIODS = 24;
localparam int unsigned XCHG_REPORT_PERIODS = 64;
localparam int unsigned XCHG_ACK_OPEN_PERIODS = 124;
localparam int unsigned XCHG_UNECHOED_PERIODS = 34;

typedef struct {
  logic [CELL_DATA_W-1:0] data;
  int unsigned src;
  longint unsigned due;
  bit lost;
} xchg_cell_t;

// Fields of a control cell payload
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
  int unsigned backlog[XCHG_CLASSES];
  int unsigned reserved[XCHG_CLASSES];
  int unsigned rate[XCHG_CLASSES];
} xchg_payload_t;

// Cell of the block on its way to another port
typedef struct {
  int unsigned dst;
  xchg_payload_t fields;
  longint unsigned due;
} xchg_arrival_t;

// Reservation write of another port, due at one of its boundaries
typedef struct {
  longint unsigned period;
  int unsigned voq;
  int unsigned value;
} xchg_write_t;

// Change of a rate bound at a cycle
typedef struct {
  longint unsigned cycle;
  int unsigned value;
} xchg_step_t;

typedef xchg_step_t xchg_steps_t[$];

class mzp_xchg_player;
  int unsigned num_ports;
  int unsigned own_port;
  int unsigned capacity;
  longint unsigned cycle;
  bit running;
  string errors[$];

  // Losses and crossing delays toward the block and from it, in cycles
  int unsigned loss_in_pct;
  int unsigned loss_out_pct;
  int unsigned delay_min;
  int unsigned delay_max;
  int unsigned out_delay_min;
  int unsigned out_delay_max;
  int unsigned lost_in_row_max;
  bit fixed_rates;
  int unsigned fixed_rate[int unsigned];
  bit mute[int unsigned];
  longint unsigned mute_from[int unsigned];
  xchg_write_t writes_due[$];

  // Reports that the other ports make as inputs toward the block, with their acknowledged
  // reservations and the period of the latest write toward the block
  int unsigned report_reserved[int unsigned];
  int unsigned report_backlog[int unsigned];
  int unsigned acked[int unsigned];
  longint unsigned write_period[int unsigned];

  // Block's own reservations, for its base rates and its reports
  int unsigned block_reserved[int unsigned];
  int unsigned block_reserved_before[int unsigned];
  longint unsigned block_write_cycle[int unsigned];

  // Virtual outputs: sets sent to the block, the block's highest rate and base per class, and
  // the newest report of the block that reached each of them
  longint unsigned origin;
  int unsigned period;
  longint unsigned period_count;
  int unsigned set_rates[int unsigned][int unsigned][XCHG_CLASSES];
  int unsigned set_bases[int unsigned][int unsigned][XCHG_CLASSES];
  bit set_released[int unsigned][int unsigned];
  int unsigned set_order[int unsigned][$];
  int unsigned newest_released[int unsigned];
  bit any_released[int unsigned];
  bit heard[int unsigned];
  bit synced[int unsigned];
  bit counting[int unsigned];
  bit deaf[int unsigned];
  longint unsigned last_report[int unsigned];
  longint unsigned last_valid_release[int unsigned];
  int unsigned report_period[int unsigned];
  int unsigned reported_reserved[int unsigned];
  int unsigned highest[int unsigned][XCHG_CLASSES];
  int unsigned highest_base[int unsigned][XCHG_CLASSES];
  int unsigned released_rate[int unsigned][XCHG_CLASSES];
  int unsigned lost_in_row[int unsigned];
  int unsigned hold[int unsigned];
  int unsigned current_rate[int unsigned];
  int unsigned releases;
  int unsigned counted_sets;
  int unsigned block_set_heard[int unsigned];
  bit block_set_known[int unsigned];
  xchg_cell_t queue[$];
  longint unsigned last_due[int unsigned];
  xchg_arrival_t arrivals[$];
  longint unsigned last_arrival_due[int unsigned];
  int unsigned cells_in;
  int unsigned cells_dropped_in;

  // Block as an input: what the rules let it apply toward each other port, and its acknowledged
  // reservations with the block's period of its latest write toward each port
  int unsigned allowed[int unsigned];
  int unsigned base[int unsigned];
  bit base_known[int unsigned];
  int unsigned block_acked[int unsigned];
  longint unsigned block_write_period[int unsigned];
  int unsigned block_acks;
  longint unsigned last_delivery[int unsigned];
  xchg_steps_t allowed_steps[int unsigned];
  xchg_steps_t base_steps[int unsigned];
  xchg_steps_t highest_steps[int unsigned];
  int unsigned sets_delivered[int unsigned][$];

  // Block as an output: its period phase, the sets it must compute and the report number that
  // each set carries to each port
  bit phase_known;
  int unsigned phase;
  int unsigned block_period;
  longint unsigned block_period_count;
  longint unsigned block_period_cycle;
  bit block_period_known;
  int unsigned delivered_reserved[int unsigned];
  int unsigned delivered_backlog[int unsigned];
  int unsigned delivered_period[int unsigned];
  bit delivered_known[int unsigned];
  bit delivered_echo[int unsigned];
  longint unsigned last_echo_delivery[int unsigned];
  longint unsigned block_started;
  int unsigned own_backlog[int unsigned];
  int unsigned expected[int unsigned][int unsigned];
  real expected_real[int unsigned][int unsigned];
  bit expected_valid[int unsigned];
  int unsigned expected_report[int unsigned][int unsigned];
  bit snapshot_known[int unsigned];
  int unsigned period_set[int unsigned];
  longint unsigned held_first;
  real tolerance;
  real worst_deviation;
  bit snapshot_taken;
  int unsigned cells_out;
  int unsigned cells_dropped_out;
  int unsigned rates_checked;
  int unsigned sets_checked;
  int unsigned sums_checked;
  int unsigned echoes_checked;
  int unsigned reports_checked;
  int unsigned worst_sum;
  bit predict_sets;

  // Rates of each set of the block as its cells carry them, and the sums of released sets
  int unsigned cell_rates[int unsigned][int unsigned];
  longint unsigned cell_set_period[int unsigned];
  bit set_sum_checked[int unsigned];
  int unsigned released_sums_checked;
  int unsigned worst_released_sum;

  // Faults in the fields of the block's cells, given at the end of a test
  int unsigned field_faults;
  string first_field_fault;

  function new(int unsigned num_ports, int unsigned own_port, int unsigned capacity);
    this.num_ports = num_ports;
    this.own_port = own_port;
    this.capacity = capacity;
    running = 1'b0;
    loss_in_pct = 0;
    loss_out_pct = 0;
    delay_min = 0;
    delay_max = 0;
    out_delay_min = 0;
    out_delay_max = 0;
    lost_in_row_max = 2;
    fixed_rates = 1'b0;
    period = 0;
    period_count = 0;
    phase_known = 1'b0;
    block_period_known = 1'b0;
    block_period_count = 0;
    snapshot_taken = 1'b0;
    cells_in = 0;
    cells_dropped_in = 0;
    cells_out = 0;
    cells_dropped_out = 0;
    rates_checked = 0;
    sets_checked = 0;
    sums_checked = 0;
    echoes_checked = 0;
    reports_checked = 0;
    worst_sum = 0;
    released_sums_checked = 0;
    worst_released_sum = 0;
    field_faults = 0;
    first_field_fault = "";
    predict_sets = 1'b1;
    tolerance = -1.0;
    worst_deviation = 0.0;
    releases = 0;
    counted_sets = 0;
    block_acks = 0;
    for (int v = 0; v < num_ports * XCHG_CLASSES; v++) begin
      report_reserved[v] = 0;
      report_backlog[v] = 0;
      acked[v] = 0;
      block_reserved[v] = 0;
      block_reserved_before[v] = 0;
      block_write_cycle[v] = 0;
      block_acked[v] = 0;
      reported_reserved[v] = 0;
      delivered_reserved[v] = 0;
      delivered_backlog[v] = 0;
      own_backlog[v] = 0;
      allowed[v] = 0;
      base[v] = 0;
      base_known[v] = 1'b0;
    end
    for (int p = 0; p < num_ports; p++) begin
      any_released[p] = 1'b0;
      newest_released[p] = 0;
      heard[p] = 1'b0;
      synced[p] = 1'b0;
      counting[p] = 1'b0;
      deaf[p] = 1'b0;
      last_report[p] = 0;
      last_valid_release[p] = 0;
      report_period[p] = 0;
      lost_in_row[p] = 0;
      hold[p] = 0;
      mute[p] = 1'b0;
      block_set_known[p] = 1'b0;
      last_due[p] = 0;
      last_arrival_due[p] = 0;
      last_delivery[p] = 0;
      write_period[p] = 0;
      block_write_period[p] = 0;
      delivered_period[p] = 0;
      delivered_known[p] = 1'b0;
      delivered_echo[p] = 1'b0;
      last_echo_delivery[p] = 0;
      for (int k = 0; k < XCHG_CLASSES; k++) begin
        highest[p][k] = 0;
        highest_base[p][k] = 0;
        released_rate[p][k] = 0;
      end
    end
  endfunction

  function void error(string text);
    errors.push_back($sformatf("[%0d] %s", cycle, text));
  endfunction

  // Count a fault in a cell's fields and keep the first
  function void field_fault(string text);
    if (field_faults == 0) first_field_fault = $sformatf("[%0d] %s", cycle, text);
    field_faults++;
  endfunction

  // Faults in the cells' fields, as one error at the end of a test
  function void finish();
    if (field_faults > 0) begin
      errors.push_back($sformatf("%0d faults in the fields of the block's control cells, the first %s",
                                 field_faults, first_field_fault));
    end
  endfunction

  // Start the other ports' periods
  function void start(longint unsigned now);
    running = 1'b1;
    origin = now;
    block_started = now;
    period = 0;
    for (int p = 0; p < num_ports; p++) begin
      last_delivery[p] = now;
      last_valid_release[p] = now;
    end
  endfunction

  // Crossing delays from plusargs, each a range of cycles
  function void crossing_from_plusargs();
    int unsigned value;
    if ($value$plusargs("xchg_in_min=%d", value)) delay_min = value;
    if ($value$plusargs("xchg_in_max=%d", value)) delay_max = value;
    if ($value$plusargs("xchg_out_min=%d", value)) out_delay_min = value;
    if ($value$plusargs("xchg_out_max=%d", value)) out_delay_max = value;
    if (delay_max < delay_min) delay_max = delay_min;
    if (out_delay_max < out_delay_min) out_delay_max = out_delay_min;
  endfunction

  // Longest crossing of a cell and of the answer to it, in whole periods. A cell toward the block
  // is held up to 88 cycles more, away from the block's boundaries.
  function int unsigned crossing_periods();
    int unsigned longest;
    longest = out_delay_max;
    if (delay_max + 88 > longest) longest = delay_max + 88;
    return (longest + XCHG_PERIOD - 1) / XCHG_PERIOD;
  endfunction

  // Write of another port's reservation toward the block
  function void reserve(int unsigned v, int unsigned value);
    if (value < acked[v]) acked[v] = value;
    report_reserved[v] = value;
    write_period[v/XCHG_CLASSES] = period_count;
  endfunction

  // A reservation write and a silence of another port from one of its boundaries on, made at the
  // boundary before the cell of that period is built
  function void reserve_at(longint unsigned when, int unsigned v, int unsigned value);
    xchg_write_t item;
    item.period = when;
    item.voq = v;
    item.value = value;
    writes_due.push_back(item);
  endfunction

  function void mute_at(longint unsigned when, int unsigned p);
    mute_from[p] = when;
  endfunction

  // Write of the block's own reservation, made just before the register write
  function void block_write(int unsigned v, int unsigned value);
    block_reserved_before[v] = block_reserved[v];
    block_write_cycle[v] = cycle;
    block_reserved[v] = value;
    if (value < block_acked[v]) block_acked[v] = value;
    block_write_period[v/XCHG_CLASSES] = block_period_known ? block_now() : 0;
  endfunction

  // Unpack and pack the payload
  function xchg_payload_t unpack(logic [CELL_DATA_W-1:0] data);
    xchg_payload_t fields;
    fields.period = data[7:0];
    fields.set = data[15:8];
    fields.released = data[23:16];
    fields.echo = data[31:24];
    fields.rates_valid = data[32];
    fields.released_valid = data[33];
    fields.echo_valid = data[34];
    fields.oversub = data[35];
    fields.zero = data[36];
    fields.report_valid = data[37];
    fields.report = data[47:40];
    for (int k = 0; k < XCHG_CLASSES; k++) begin
      fields.backlog[k] = data[64+24*k+:24];
      fields.reserved[k] = data[256+16*k+:16];
      fields.rate[k] = data[384+16*k+:16];
    end
    return fields;
  endfunction

  function logic [CELL_DATA_W-1:0] pack(xchg_payload_t fields);
    logic [CELL_DATA_W-1:0] data;
    data = '0;
    data[7:0] = 8'(fields.period);
    data[15:8] = 8'(fields.set);
    data[23:16] = 8'(fields.released);
    data[31:24] = 8'(fields.echo);
    data[32] = fields.rates_valid;
    data[33] = fields.released_valid;
    data[34] = fields.echo_valid;
    data[35] = fields.oversub;
    data[36] = fields.zero;
    data[37] = fields.report_valid;
    data[47:40] = 8'(fields.report);
    for (int k = 0; k < XCHG_CLASSES; k++) begin
      data[64+24*k+:24] = 24'(fields.backlog[k]);
      data[256+16*k+:16] = 16'(fields.reserved[k]);
      data[384+16*k+:16] = 16'(fields.rate[k]);
    end
    return data;
  endfunction

  // Allocation of one output from a snapshot, in exact integers
  static function void allocate(int unsigned capacity, int unsigned reserved[int unsigned],
                                int unsigned backlog[int unsigned], int unsigned count,
                                ref int unsigned rates[int unsigned]);
    longint unsigned sum_reserved;
    longint unsigned sum_backlog;
    longint unsigned excess;
    sum_reserved = 0;
    sum_backlog = 0;
    for (int v = 0; v < count; v++) begin
      sum_reserved += reserved[v];
      sum_backlog += backlog[v];
    end
    for (int v = 0; v < count; v++) begin
      if (sum_reserved > capacity) begin
        rates[v] = int'(longint'(reserved[v]) * capacity / sum_reserved);
      end else if (sum_backlog == 0) begin
        rates[v] = reserved[v];
      end else begin
        excess = capacity - sum_reserved;
        rates[v] = reserved[v] + int'(excess * backlog[v] / sum_backlog);
      end
    end
  endfunction

  // Allocation of one output from a snapshot in double precision
  static function void allocate_real(int unsigned capacity, int unsigned reserved[int unsigned],
                                     int unsigned backlog[int unsigned], int unsigned count,
                                     ref real rates[int unsigned]);
    real sum_reserved;
    real sum_backlog;
    sum_reserved = 0.0;
    sum_backlog = 0.0;
    for (int v = 0; v < count; v++) begin
      sum_reserved += real'(reserved[v]);
      sum_backlog += real'(backlog[v]);
    end
    for (int v = 0; v < count; v++) begin
      if (sum_reserved > real'(capacity)) begin
        rates[v] = real'(reserved[v]) * real'(capacity) / sum_reserved;
      end else if (sum_backlog == 0.0) begin
        rates[v] = real'(reserved[v]);
      end else begin
        rates[v] = real'(reserved[v]) +
            (real'(capacity) - sum_reserved) * real'(backlog[v]) / sum_backlog;
      end
    end
  endfunction

  // Highest value of a bound over a window of cycles
  function int unsigned window_max(ref xchg_steps_t history[int unsigned], input int unsigned v,
                                   input longint unsigned from);
    int unsigned best;
    best = 0;
    if (!history.exists(v)) return 0;
    for (int i = history[v].size() - 1; i >= 0; i--) begin
      if (history[v][i].value > best) best = history[v][i].value;
      if (history[v][i].cycle <= from) break;
    end
    return best;
  endfunction

  function void append(ref xchg_steps_t history[int unsigned], input int unsigned v,
                       input int unsigned value);
    xchg_step_t step;
    step.cycle = cycle;
    step.value = value;
    history[v].push_back(step);
    if (history[v].size() > 64) void'(history[v].pop_front());
  endfunction

  // Bound on what the block may apply toward VOQ v during a window
  function int unsigned ceiling(int unsigned v, longint unsigned from);
    int unsigned best;
    best = window_max(allowed_steps, v, from);
    if (base_known[v] && cycle - last_delivery[v/XCHG_CLASSES] > 3 * XCHG_PERIOD) begin
      int unsigned fallback;
      fallback = window_max(base_steps, v, from);
      if (fallback > best) best = fallback;
    end
    return best;
  endfunction

  function int unsigned output_bound(int unsigned v, longint unsigned from);
    return window_max(highest_steps, v, from);
  endfunction

  // The block's period, counted from its reset, at this cycle
  function longint unsigned block_now();
    return block_period_count + (cycle - block_period_cycle) / XCHG_PERIOD;
  endfunction

  // One cycle of the other ports
  function void tick(longint unsigned now);
    cycle = now;
    if (!running) return;
    // Cells of the block whose crossing ends, in order per port
    for (int i = 0; i < arrivals.size(); i++) begin
      if (arrivals[i].due <= cycle) begin
        xchg_arrival_t item;
        item = arrivals[i];
        arrivals.delete(i);
        i--;
        arrive(item.dst, item.fields);
      end
    end
    if ((cycle - origin) % XCHG_PERIOD == 0) begin
      boundary();
      period_end();
    end
    if (phase_known && !snapshot_taken && offset() >= XCHG_PERIOD - 48) take_snapshot();
    if (phase_known && offset() < XCHG_PERIOD - 48) snapshot_taken = 1'b0;
  endfunction

  virtual function void period_end();
  endfunction

  // Position in the block's period, from the first cell seen after each of its boundaries
  function int unsigned offset();
    return int'((cycle + XCHG_PERIOD - phase) % XCHG_PERIOD);
  endfunction

  // New sets of the virtual outputs, with their release, and one cell each toward the block
  function void boundary();
    period = (period + 1) % 256;
    period_count++;
    for (int i = 0; i < writes_due.size(); i++) begin
      if (writes_due[i].period <= period_count) begin
        reserve(writes_due[i].voq, writes_due[i].value);
        writes_due.delete(i);
        i--;
      end
    end
    foreach (mute_from[p]) if (mute_from[p] <= period_count) mute[p] = 1'b1;
    for (int p = 0; p < num_ports; p++) begin
      bit may_release;
      bit valid;
      longint unsigned quiet;
      xchg_payload_t fields;
      xchg_cell_t item;
      if (p == own_port || silent(p)) continue;

      // Rates valid while the block reports, and the block counted at its base after long
      // silence, or while deaf with valid rates
      quiet = cycle - last_report[p];
      if (heard[p] && quiet >= XCHG_COUNTED_PERIODS * XCHG_PERIOD && !counting[p]) begin
        counting[p] = 1'b1;
        synced[p] = 1'b0;
        deaf[p] = 1'b0;
      end
      valid = heard[p] && quiet < XCHG_FALLBACK_PERIODS * XCHG_PERIOD &&
          (deaf[p] || (synced[p] && !counting[p]));

      // Make and record the set. Rates hold for a few periods, so that sets can be released.
      may_release = 1'b1;
      if (hold[p] == 0) begin
        hold[p] = $urandom_range(8, 1);
        for (int k = 0; k < XCHG_CLASSES; k++) begin
          int unsigned v;
          v = p * XCHG_CLASSES + k;
          if (fixed_rates) current_rate[v] = fixed_rate[v];
          else if ($urandom_range(2, 0) == 0) current_rate[v] = block_reserved[v];
          else current_rate[v] = block_reserved[v] + $urandom_range(3000, 0);
        end
      end
      hold[p]--;
      for (int k = 0; k < XCHG_CLASSES; k++) begin
        int unsigned v;
        int unsigned rate;
        v = p * XCHG_CLASSES + k;
        if (counting[p] || deaf[p]) begin
          rate = highest_base[p][k];
          set_bases[p][period][k] = rate;
        end else begin
          rate = current_rate[v];
          set_bases[p][period][k] = rate < reported_reserved[v] ? rate : reported_reserved[v];
          if (highest[p][k] > rate) may_release = 1'b0;
        end
        set_rates[p][period][k] = rate;
      end
      set_released[p][period] = may_release;
      set_order[p].push_back(period);
      if (set_order[p].size() > XCHG_HISTORY) begin
        set_rates[p].delete(set_order[p][0]);
        set_bases[p].delete(set_order[p][0]);
        set_released[p].delete(set_order[p][0]);
        void'(set_order[p].pop_front());
      end

      // Only a release raises the highest rate and base: to the set's where it is valid, and the
      // rate to the base where the set counts the block at base
      if (may_release) begin
        releases++;
        if (valid) last_valid_release[p] = cycle;
        if (counting[p] || deaf[p]) counted_sets++;
        newest_released[p] = period;
        any_released[p] = 1'b1;
        for (int k = 0; k < XCHG_CLASSES; k++) begin
          released_rate[p][k] = set_rates[p][period][k];
          if (counting[p] || deaf[p]) highest[p][k] = highest_base[p][k];
          else if (valid) begin
            if (set_rates[p][period][k] > highest[p][k]) highest[p][k] = set_rates[p][period][k];
            if (set_bases[p][period][k] > highest_base[p][k]) begin
              highest_base[p][k] = set_bases[p][period][k];
            end
          end
          append(highest_steps, p*XCHG_CLASSES+k, highest[p][k]);
        end
      end

      // Build the cell
      fields.period = period;
      fields.set = period;
      fields.released = newest_released[p];
      fields.released_valid = any_released[p];
      fields.rates_valid = valid;
      fields.echo = 0;
      fields.echo_valid = 1'b0;
      fields.oversub = 1'b0;
      fields.zero = zero_toward_block(p);
      fields.report = report_period[p];
      fields.report_valid = valid && !deaf[p];
      for (int k = 0; k < XCHG_CLASSES; k++) begin
        fields.backlog[k] = report_backlog[p*XCHG_CLASSES+k];
        fields.reserved[k] = report_reserved[p*XCHG_CLASSES+k];
        fields.rate[k] = set_rates[p][period][k];
      end
      if (block_set_known[p]) begin
        fields.echo = block_set_heard[p];
        fields.echo_valid = 1'b1;
      end
      item.data = pack(fields);
      item.src = p;
      item.due = cycle + $urandom_range(delay_max, delay_min);
      if (item.due < last_due[p]) item.due = last_due[p];
      last_due[p] = item.due;
      item.lost = mute[p] ||
          ($urandom_range(99, 0) < loss_in_pct && lost_in_row[p] < lost_in_row_max);
      lost_in_row[p] = item.lost ? lost_in_row[p] + 1 : 0;
      queue.push_back(item);
    end
  endfunction

  // Next cell toward the block, held away from the block's boundaries so that every snapshot is known
  function bit next_cell(output mzp_cell_hdr_t hdr, output logic [CELL_DATA_W-1:0] data);
    if (!running || queue.size() == 0) return 1'b0;
    if (!phase_known || offset() < 24 || offset() >= XCHG_PERIOD - 64) return 1'b0;
    for (int i = 0; i < queue.size(); i++) begin
      xchg_cell_t item;
      if (queue[i].due > cycle) continue;
      item = queue[i];
      queue.delete(i);
      if (item.lost) begin
        cells_dropped_in++;
        return 1'b0;
      end
      hdr = '0;
      hdr.ctype = CELL_CTRL;
      hdr.dst = PORT_W'(own_port);
      hdr.src = PORT_W'(item.src);
      data = item.data;
      deliver(item.src, unpack(item.data));
      cells_in++;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // Follow the rules of an input for the block as a cell reaches it
  function void deliver(int unsigned p, xchg_payload_t fields);
    longint unsigned now;
    last_delivery[p] = cycle;
    delivered_period[p] = fields.period;
    delivered_known[p] = 1'b1;
    delivered_echo[p] = fields.echo_valid;
    if (fields.echo_valid) last_echo_delivery[p] = cycle;

    // An acknowledgment from the block's 124th boundary on, of a report sent after its last write
    now = block_now();
    if (fields.rates_valid && fields.report_valid && now >= XCHG_ACK_OPEN_PERIODS) begin
      longint unsigned count;
      int unsigned age;
      count = now - block_write_period[p];
      if (count > 255) count = 255;
      age = (int'(now % 256) - fields.report) & 8'hFF;
      if (age < count) begin
        block_acks++;
        for (int k = 0; k < XCHG_CLASSES; k++) begin
          block_acked[p*XCHG_CLASSES+k] = block_reserved[p*XCHG_CLASSES+k];
        end
      end
    end
    for (int k = 0; k < XCHG_CLASSES; k++) begin
      int unsigned v;
      int unsigned set_base;
      v = p * XCHG_CLASSES + k;
      delivered_reserved[v] = fields.reserved[k];
      delivered_backlog[v] = fields.backlog[k];
      set_base = fields.rate[k] < block_acked[v] ? fields.rate[k] : block_acked[v];
      if (!fields.released_valid) begin
        allowed[v] = 0;
        base[v] = 0;
        base_known[v] = 1'b1;
      end else if (!fields.rates_valid) begin
        allowed[v] = base_known[v] ? base[v] : 0;
      end else if (fields.released == fields.set) begin
        allowed[v] = fields.rate[k];
        base[v] = set_base;
        base_known[v] = 1'b1;
      end else begin
        if (fields.rate[k] < allowed[v]) allowed[v] = fields.rate[k];
        if (base_known[v] && set_base < base[v]) base[v] = set_base;
      end
      append(allowed_steps, v, allowed[v]);
      append(base_steps, v, base_known[v] ? base[v] : 0);
    end
    if (fields.rates_valid) begin
      sets_delivered[p].push_back(fields.set);
      if (sets_delivered[p].size() > 16) void'(sets_delivered[p].pop_front());
    end
  endfunction

  // An input that the block may count at base as deaf: its reports have carried no echo for
  // nearly the 34 periods after which the block marks it so
  function bit maybe_deaf(int unsigned p);
    longint unsigned since;
    if (!delivered_known[p] || delivered_echo[p]) return 1'b0;
    since = last_echo_delivery[p] > block_started ? last_echo_delivery[p] : block_started;
    return cycle - since > (XCHG_UNECHOED_PERIODS - 4) * XCHG_PERIOD;
  endfunction

  // Snapshot of the reports as the block takes it at its next boundary. An input silent for long
  // is counted at its highest base, which the model does not follow, so no set is predicted then.
  virtual function void take_snapshot();
    int unsigned reserved[int unsigned];
    int unsigned backlog[int unsigned];
    int unsigned rates[int unsigned];
    real exact[int unsigned];
    int unsigned label;
    snapshot_taken = 1'b1;
    if (!block_period_known) return;

    // The set computed after this boundary is first sent one period later, and names the newest
    // report of each input that its snapshot holds
    label = int'((block_now() + 2) % 256);
    snapshot_known[label] = 1'b1;
    snapshot_known.delete((label + 128) % 256);
    expected_report.delete(label);
    for (int p = 0; p < num_ports; p++) begin
      if (p != own_port && delivered_known[p] && !maybe_deaf(p)) begin
        expected_report[label][p] = delivered_period[p];
      end
    end
    if (!predict_sets) return;
    for (int p = 0; p < num_ports; p++) begin
      if (p != own_port && delivered_known[p] &&
          (cycle - last_delivery[p] > (XCHG_COUNTED_PERIODS - 4) * XCHG_PERIOD || maybe_deaf(p))) begin
        return;
      end
    end
    for (int v = 0; v < num_ports * XCHG_CLASSES; v++) begin
      if (v / XCHG_CLASSES == own_port) begin
        reserved[v] = block_reserved[v];
        backlog[v]  = own_backlog[v];
      end else begin
        reserved[v] = delivered_reserved[v];
        backlog[v]  = delivered_backlog[v];
      end
    end
    allocate(capacity, reserved, backlog, num_ports * XCHG_CLASSES, rates);
    allocate_real(capacity, reserved, backlog, num_ports * XCHG_CLASSES, exact);

    foreach (rates[v]) expected[label][v] = rates[v];
    foreach (exact[v]) expected_real[label][v] = exact[v];
    expected_valid[label] = 1'b1;
    expected_valid.delete((label + 128) % 256);
  endfunction

  // Check a control cell from the block and send it on toward the receiving output
  function void take(mzp_cell_hdr_t hdr, logic [CELL_DATA_W-1:0] data);
    xchg_payload_t fields;
    xchg_arrival_t item;
    int unsigned p;
    int unsigned sum;
    int unsigned age;
    p = hdr.dst;
    fields = unpack(data);
    cells_out++;

    // Learn the block's period phase from the first cell of each period
    if (!block_period_known || fields.period != block_period) begin
      int unsigned candidate;
      candidate = int'(cycle % XCHG_PERIOD);
      if (!phase_known || ((candidate + XCHG_PERIOD - phase) % XCHG_PERIOD) >= XCHG_PERIOD - 64) begin
        phase = candidate;
      end
      phase_known = 1'b1;
      if (block_period_known) block_period_count += (fields.period - block_period) & 8'hFF;
      else block_period_count = fields.period;
      block_period = fields.period;

      // A first cell that waited for credit still belongs to the period that began at the phase
      block_period_cycle = cycle - (cycle + XCHG_PERIOD - phase) % XCHG_PERIOD;
      if (!block_period_known || !period_set.exists((block_period + 255) % 256) ||
          period_set[(block_period+255)%256] != fields.set) begin
        held_first = block_period_count - ((fields.period - fields.set) & 8'hFF);
      end
      block_period_known = 1'b1;
      period_set[block_period] = fields.set;
    end else if (period_set[block_period] != fields.set) begin
      field_fault($sformatf("cell to port %0d in period %0d carries set %0d, another cell of the period set %0d",
                            p, fields.period, fields.set, period_set[block_period]));
    end

    // Reports must carry the block's own reservations, the earlier value just after a write
    for (int k = 0; k < XCHG_CLASSES; k++) begin
      int unsigned v;
      v = p * XCHG_CLASSES + k;
      if (fields.reserved[k] != block_reserved[v] &&
          (cycle > block_write_cycle[v] + 64 || fields.reserved[k] != block_reserved_before[v])) begin
        error($sformatf("cell to port %0d reports reservation %0d in class %0d, programmed %0d",
                        p, fields.reserved[k], k, block_reserved[v]));
      end
    end

    // Rates of the block's set toward the sender, against the model
    if (fields.rates_valid && expected_valid.exists(fields.set)) begin
      sets_checked++;
      for (int k = 0; k < XCHG_CLASSES; k++) begin
        int unsigned want;
        real deviation;
        want = expected[fields.set][p*XCHG_CLASSES+k];
        rates_checked++;

        // Against double precision within the allowed error where a tolerance is given
        if (tolerance >= 0.0) begin
          deviation = real'(fields.rate[k]) - expected_real[fields.set][p*XCHG_CLASSES+k];
          if (deviation < 0.0) deviation = -deviation;
          if (deviation > worst_deviation) worst_deviation = deviation;
          if (deviation > tolerance) begin
            error($sformatf("set %0d to port %0d class %0d: rate %0d, %.2f in double precision",
                            fields.set, p, k, fields.rate[k],
                            expected_real[fields.set][p*XCHG_CLASSES+k]));
          end
        end else if (fields.rate[k] != want) begin
          error($sformatf("set %0d to port %0d class %0d: rate %0d, expected %0d", fields.set,
                          p, k, fields.rate[k], want));
        end
      end
    end
    sum = 0;
    for (int k = 0; k < XCHG_CLASSES; k++) sum += fields.rate[k];
    if (sum > capacity) error($sformatf("cell to port %0d carries rates summing to %0d", p, sum));

    // Report numbers: given with valid rates for 64 periods after the set's first send, counted
    // without wrapping, and naming the receiver's report in the set's snapshot. A snapshot that
    // held no report of the receiver may give report_valid either way.
    age = int'(block_now() - held_first);
    if (fields.rates_valid && snapshot_known.exists(fields.set)) begin
      bit had_report;
      had_report = expected_report.exists(fields.set) && expected_report[fields.set].exists(p);
      reports_checked++;
      if (had_report && age < XCHG_REPORT_PERIODS && !fields.report_valid) begin
        field_fault($sformatf("cell to port %0d with valid rates of set %0d, first sent %0d periods before, has report_valid clear",
                              p, fields.set, age));
      end
      if (had_report && fields.report_valid && fields.report != expected_report[fields.set][p]) begin
        field_fault($sformatf("set %0d to port %0d names report %0d, computed from the report of period %0d",
                              fields.set, p, fields.report, expected_report[fields.set][p]));
      end
    end
    if (fields.report_valid && !fields.rates_valid) begin
      field_fault($sformatf("cell to port %0d with rates_valid clear has report_valid set", p));
    end
    if (fields.report_valid && age >= XCHG_REPORT_PERIODS) begin
      field_fault($sformatf("cell to port %0d names a report for set %0d, first sent %0d periods before",
                            p, fields.set, age));
    end

    // Rates of each set toward every port, and the sum of a released set
    note_set_rates(p, fields);

    // Echoes name a set that reached the block with valid rates
    if (fields.echo_valid) begin
      bit found;
      found = 1'b0;
      foreach (sets_delivered[p][i]) if (sets_delivered[p][i] == fields.echo) found = 1'b1;
      echoes_checked++;
      if (!found) error($sformatf("cell to port %0d echoes set %0d, never delivered", p, fields.echo));
    end

    // Lose some cells on their way to the other ports, and delay the rest in order per port
    sent(p, fields);
    if (lost_out(p)) begin
      cells_dropped_out++;
      return;
    end
    item.dst = p;
    item.fields = fields;
    item.due = cycle + $urandom_range(out_delay_max, out_delay_min);
    if (item.due < last_arrival_due[p]) item.due = last_arrival_due[p];
    last_arrival_due[p] = item.due;
    arrivals.push_back(item);
  endfunction

  // A set's rates as the cells carry them to each port, and the sum once it is released
  function void note_set_rates(int unsigned p, xchg_payload_t fields);
    if (!cell_set_period.exists(fields.set) ||
        block_now() - cell_set_period[fields.set] >= 128) begin
      cell_rates.delete(fields.set);
      set_sum_checked.delete(fields.set);
      cell_set_period[fields.set] = block_now();
    end
    for (int k = 0; k < XCHG_CLASSES; k++) cell_rates[fields.set][p*XCHG_CLASSES+k] = fields.rate[k];
    if (fields.released_valid && cell_rates.exists(fields.released) &&
        !set_sum_checked.exists(fields.released) &&
        cell_rates[fields.released].num() == (num_ports - 1) * XCHG_CLASSES) begin
      int unsigned sum;
      sum = 0;
      foreach (cell_rates[fields.released][v]) sum += cell_rates[fields.released][v];
      set_sum_checked[fields.released] = 1'b1;
      released_sums_checked++;
      if (sum > worst_released_sum) worst_released_sum = sum;
      if (sum > capacity) begin
        error($sformatf("released set %0d gives the other ports rates summing to %0d past capacity %0d",
                        fields.released, sum, capacity));
      end
    end
  endfunction

  // A cell of the block reaches the output that it was sent to
  function void arrive(int unsigned p, xchg_payload_t fields);
    heard[p] = 1'b1;
    last_report[p] = cycle;
    report_period[p] = fields.period;
    for (int k = 0; k < XCHG_CLASSES; k++) begin
      reported_reserved[p*XCHG_CLASSES+k] = fields.reserved[k];
    end
    if (!fields.echo_valid) synced[p] = 1'b1;
    counting[p] = 1'b0;

    // A report without an echo, long after the last release that the block could take, makes it
    // deaf: its highest rate comes down to the highest base and it is counted at base until it
    // echoes again
    if (fields.echo_valid) deaf[p] = 1'b0;
    else if (cycle - last_valid_release[p] > XCHG_UNECHOED_PERIODS * XCHG_PERIOD) begin
      deaf[p] = 1'b1;
      for (int k = 0; k < XCHG_CLASSES; k++) begin
        highest[p][k] = highest_base[p][k];
        append(highest_steps, p*XCHG_CLASSES+k, highest[p][k]);
      end
    end
    if (fields.rates_valid) begin
      block_set_heard[p] = fields.set;
      block_set_known[p] = 1'b1;
    end

    // An echo of one of the last four sets lowers the highest rate and base to those of the echoed
    // set and every later released set. Other echoes and reports without one change neither.
    if (fields.echo_valid && set_rates[p].exists(fields.echo)) begin
      for (int k = 0; k < XCHG_CLASSES; k++) begin
        int unsigned bound;
        int unsigned base_bound;
        bit later;
        bound = set_rates[p][fields.echo][k];
        base_bound = set_bases[p][fields.echo][k];
        later = 1'b0;
        foreach (set_order[p][i]) begin
          int unsigned label;
          label = set_order[p][i];
          if (later && set_released[p][label]) begin
            if (set_rates[p][label][k] > bound) bound = set_rates[p][label][k];
            if (set_bases[p][label][k] > base_bound) base_bound = set_bases[p][label][k];
          end
          if (label == fields.echo) later = 1'b1;
        end
        if (bound < highest[p][k]) highest[p][k] = bound;
        if (base_bound < highest_base[p][k]) highest_base[p][k] = base_bound;
        append(highest_steps, p*XCHG_CLASSES+k, highest[p][k]);
      end
    end
    reached(p, fields);
  endfunction

  // Ports that send nothing, cells lost toward the other ports, and what a cell that reaches one
  // does there, for the players that change them
  virtual function bit silent(int unsigned p);
    return 1'b0;
  endfunction

  virtual function bit lost_out(int unsigned p);
    return $urandom_range(99, 0) < loss_out_pct;
  endfunction

  virtual function bit zero_toward_block(int unsigned p);
    return 1'b0;
  endfunction

  virtual function void sent(int unsigned p, xchg_payload_t fields);
  endfunction

  virtual function void reached(int unsigned p, xchg_payload_t fields);
  endfunction
endclass

// Other ports as inputs toward the block, applying its sets by the input rules, through a reset
// of the block with one port silent and chosen cells from the block lost. The ports were up long
// before the block, so their acknowledgments are taken from the start.
class mzp_xchg_reset_player extends mzp_xchg_player;
  localparam int unsigned ZERO_PERIODS = 16;

  int silent_port;
  bit mute_out[int unsigned];
  int unsigned drop_next[int unsigned];
  longint unsigned last_heard[int unsigned];
  bit sent_since_reset[int unsigned];
  bit zero_pending[int unsigned];
  int unsigned first_released_set;
  xchg_payload_t last_sent[int unsigned];
  bit first_cell_seen;
  longint unsigned first_cell_cycle;
  int unsigned first_cells_checked;
  int unsigned applied_in[int unsigned];
  int unsigned base_in[int unsigned];
  bit base_in_known[int unsigned];
  int unsigned applied_sum_max;
  int unsigned applied_checks;
  bit after_reset;
  longint unsigned first_release_cycle;
  bit release_seen;
  int unsigned zero_cells;
  int unsigned acks;

  function new(int unsigned num_ports, int unsigned own_port, int unsigned capacity);
    super.new(num_ports, own_port, capacity);
    silent_port = -1;
    acks = 0;
    applied_sum_max = 0;
    applied_checks = 0;
    after_reset = 1'b0;
    release_seen = 1'b0;
    zero_cells = 0;
    for (int p = 0; p < num_ports; p++) begin
      last_heard[p] = 0;
      mute_out[p] = 1'b0;
      drop_next[p] = 0;
      sent_since_reset[p] = 1'b0;
      zero_pending[p] = 1'b0;
    end
    first_cell_seen = 1'b0;
    first_cells_checked = 0;
    for (int v = 0; v < num_ports * XCHG_CLASSES; v++) begin
      applied_in[v] = 0;
      base_in[v] = 0;
      base_in_known[v] = 1'b0;
    end
  endfunction

  virtual function bit silent(int unsigned p);
    return int'(p) == silent_port;
  endfunction

  virtual function bit lost_out(int unsigned p);
    if (silent(p) || mute_out[p]) return 1'b1;
    if (drop_next[p] > 0) begin
      drop_next[p]--;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // Reports carry zero from a cell that names no released set until one that names a set
  virtual function bit zero_toward_block(int unsigned p);
    return zero_pending[p];
  endfunction

  // Newest cell of the block toward a port, for the log
  function string describe_sent(int unsigned p);
    if (!last_sent.exists(p)) return $sformatf("port %0d: no cell", p);
    return $sformatf("port %0d: period %0d set %0d released %0d%s echo %0d%s rates%s, rate[0] %0d",
                     p, last_sent[p].period, last_sent[p].set, last_sent[p].released,
                     last_sent[p].released_valid ? "" : " (none)", last_sent[p].echo,
                     last_sent[p].echo_valid ? "" : " (none)",
                     last_sent[p].rates_valid ? " valid" : " invalid", last_sent[p].rate[0]);
  endfunction

  // Sum of the rates that the other ports apply toward the block, never past its capacity
  function void check_sum(string when);
    int unsigned sum;
    sum = 0;
    foreach (applied_in[v]) if (v / XCHG_CLASSES != own_port) sum += applied_in[v];
    applied_checks++;
    if (sum > applied_sum_max) applied_sum_max = sum;
    if (sum > capacity) begin
      error($sformatf("rates applied toward the block sum to %0d past capacity %0d %s", sum,
                      capacity, when));
    end
  endfunction

  // The block's first cell to each port after its reset names no released set. It can name
  // none, because the first set after the reset is computed in the period after the first
  // boundary and released at the earliest in the cells of the period after that.
  virtual function void sent(int unsigned p, xchg_payload_t fields);
    last_sent[p] = fields;
    if (after_reset && fields.released_valid && !release_seen) begin
      release_seen = 1'b1;
      first_release_cycle = cycle;
      first_released_set = fields.released;
    end
    if (!after_reset || sent_since_reset[p]) return;
    sent_since_reset[p] = 1'b1;
    if (!first_cell_seen) begin
      first_cell_seen = 1'b1;
      first_cell_cycle = cycle;
    end
    first_cells_checked++;
    if (fields.released_valid) begin
      error($sformatf("first cell to port %0d after the reset names released set %0d", p,
                      fields.released));
    end
  endfunction

  // Input rules at a cell from the block
  virtual function void reached(int unsigned p, xchg_payload_t fields);
    last_heard[p] = cycle;
    zero_pending[p] = !fields.released_valid;

    // Acknowledge the present reservations with a report sent after the latest write
    if (fields.rates_valid && fields.report_valid) begin
      longint unsigned count;
      int unsigned age;
      count = period_count - write_period[p];
      if (count > 255) count = 255;
      age = (period - fields.report) & 8'hFF;
      if (age < count) begin
        acks++;
        for (int k = 0; k < XCHG_CLASSES; k++) begin
          acked[p*XCHG_CLASSES+k] = report_reserved[p*XCHG_CLASSES+k];
        end
      end
    end
    for (int k = 0; k < XCHG_CLASSES; k++) begin
      int unsigned v;
      v = p * XCHG_CLASSES + k;
      if (!fields.released_valid) begin
        applied_in[v] = 0;
        base_in_known[v] = 1'b0;
      end else if (!fields.rates_valid) begin
        applied_in[v] = base_in_known[v] ? base_in[v] : 0;
      end else begin
        int unsigned set_base;

        // The base follows the rates: set by a released set, lowered by any valid one
        set_base = fields.rate[k] < acked[v] ? fields.rate[k] : acked[v];
        if (fields.released == fields.set) begin
          applied_in[v] = fields.rate[k];
          base_in[v] = set_base;
          base_in_known[v] = 1'b1;
        end else begin
          if (fields.rate[k] < applied_in[v]) applied_in[v] = fields.rate[k];
          if (base_in_known[v] && set_base < base_in[v]) base_in[v] = set_base;
        end
      end
    end
    if (!fields.released_valid) zero_cells++;
    check_sum($sformatf("after a cell to port %0d", p));
  endfunction

  // Fallback to the base after four periods without a cell and zero after sixteen
  virtual function void period_end();
    for (int p = 0; p < num_ports; p++) begin
      longint unsigned quiet;
      if (p == own_port) continue;
      quiet = cycle - last_heard[p];
      if (quiet < XCHG_FALLBACK_PERIODS * XCHG_PERIOD) continue;
      block_set_known[p] = 1'b0;
      for (int k = 0; k < XCHG_CLASSES; k++) begin
        int unsigned v;
        v = p * XCHG_CLASSES + k;
        if (quiet >= ZERO_PERIODS * XCHG_PERIOD) begin
          applied_in[v] = 0;
          base_in_known[v] = 1'b0;
        end else if (base_in_known[v] && base_in[v] < applied_in[v]) applied_in[v] = base_in[v];
      end
    end
    check_sum("at a period boundary");
  endfunction

  // The block forgot every report, set and echo; its cells toward it were lost with the link
  function void block_reset();
    after_reset = 1'b1;
    block_started = cycle;
    zero_cells = 0;
    predict_sets = 1'b0;
    release_seen = 1'b0;
    phase_known = 1'b0;
    block_period_known = 1'b0;
    snapshot_taken = 1'b0;
    block_period_count = 0;
    expected_valid.delete();
    expected_report.delete();
    snapshot_known.delete();
    period_set.delete();
    cell_rates.delete();
    cell_set_period.delete();
    set_sum_checked.delete();
    queue.delete();
    for (int p = 0; p < num_ports; p++) begin
      sent_since_reset[p] = 1'b0;
      block_set_known[p] = 1'b0;
      sets_delivered[p].delete();
      last_due[p] = 0;
      delivered_known[p] = 1'b0;
      delivered_echo[p] = 1'b0;
      block_write_period[p] = 0;
    end
    for (int v = 0; v < num_ports * XCHG_CLASSES; v++) begin
      allowed[v] = 0;
      base[v] = 0;
      base_known[v] = 1'b0;
      block_acked[v] = 0;
      allowed_steps.delete(v);
      base_steps.delete(v);
      delivered_reserved[v] = 0;
      delivered_backlog[v] = 0;
    end
  endfunction
endclass

// Other ports as inputs that report drifting backlogs and take the block's released sets by the
// input rules, with the time from each set to its input noted. They echo the newest set that
// reached them with valid rates.
class mzp_xchg_drift_player extends mzp_xchg_reset_player;
  int unsigned lost_out_row_max;
  int unsigned lost_out_row[int unsigned];
  bit drawn;
  real factor_low;
  real factor_high;
  int unsigned backlog_low;
  int unsigned backlog_high;

  // Late VOQ: no reservation and no backlog until a period, then a fixed backlog
  int unsigned late_voq;
  int unsigned late_period;
  int unsigned late_backlog;
  bit late_offered;
  longint unsigned late_boundary;
  longint unsigned late_first_rate;
  longint unsigned late_applied;

  // Sets taken by each input, and the block's periods, each with its newest set, that no set
  // taken yet covers
  int unsigned taken_set[int unsigned];
  bit taken_known[int unsigned];
  int unsigned waiting[int unsigned][$];
  int unsigned newest_period[int unsigned];
  bit any_sent[int unsigned];
  int unsigned delay_count[int unsigned];
  int unsigned takes;
  int unsigned released_seen[$];

  // Delays past the bound, at takes and at the boundaries, and the applied sum
  int unsigned check_from;
  int unsigned stale_bound;
  int unsigned loss_periods;
  int unsigned stale_max;
  int unsigned stale_over;
  int unsigned past_target;
  string first_stale;
  int unsigned loss_mark[int unsigned];
  int unsigned marked_period;
  bit any_marked;
  real applied_fraction_sum;
  int unsigned applied_samples;
  int unsigned boundaries;

  function new(int unsigned num_ports, int unsigned own_port, int unsigned capacity);
    super.new(num_ports, own_port, capacity);
    lost_out_row_max = 2;
    drawn = 1'b0;
    factor_low = 0.97;
    factor_high = 1.03;
    backlog_low = 20000;
    backlog_high = 100000;
    late_offered = 1'b0;
    late_boundary = 0;
    late_first_rate = 0;
    late_applied = 0;
    takes = 0;
    check_from = 20;
    stale_bound = 8;
    loss_periods = 5;
    stale_max = 0;
    stale_over = 0;
    past_target = 0;
    first_stale = "";
    any_marked = 1'b0;
    applied_fraction_sum = 0.0;
    applied_samples = 0;
    boundaries = 0;
    for (int p = 0; p < num_ports; p++) begin
      lost_out_row[p] = 0;
      taken_known[p] = 1'b0;
      any_sent[p] = 1'b0;
    end
  endfunction

  // The block's first boundary whose snapshot holds the late VOQ's backlog
  virtual function void take_snapshot();
    super.take_snapshot();
    if (late_offered && late_boundary == 0 && delivered_backlog[late_voq] > 0) begin
      late_boundary = cycle + XCHG_PERIOD - offset();
    end
  endfunction

  function real draw(real low, real high);
    return low + (high - low) * real'($urandom_range(1000000, 0)) / 1000000.0;
  endfunction

  // Reservations below capacity / (16 * ports) and starting backlogs of every other port
  function void start_reports(int unsigned late);
    int unsigned most;
    most = capacity / (16 * num_ports);
    late_voq = late;
    for (int v = 0; v < num_ports * XCHG_CLASSES; v++) begin
      if (v / XCHG_CLASSES == own_port) continue;
      reserve(v, $urandom_range(most - 1, 0));
      report_backlog[v] = $urandom_range(backlog_high, backlog_low);
    end
    reserve(late_voq, 0);
    report_backlog[late_voq] = 0;
  endfunction

  // Cells from the block lost at random, never more than a few in a row
  virtual function bit lost_out(int unsigned p);
    bit lost;
    lost = $urandom_range(99, 0) < loss_out_pct && lost_out_row[p] < lost_out_row_max;
    lost_out_row[p] = lost ? lost_out_row[p] + 1 : 0;
    return lost;
  endfunction

  // Valid sets sent to each input wait until the input takes that set or a newer one
  virtual function void sent(int unsigned p, xchg_payload_t fields);
    super.sent(p, fields);
    if (!any_marked || marked_period != fields.period) begin
      loss_mark[fields.period] = cells_dropped_in + cells_dropped_out;
      marked_period = fields.period;
      any_marked = 1'b1;
    end
    if (fields.released_valid) begin
      if (released_seen.size() == 0 || released_seen[$] != fields.released) begin
        released_seen.push_back(fields.released);
      end
    end
    if (!fields.rates_valid && !any_sent[p]) return;
    if (!any_sent[p] || newest_period[p] != fields.period) begin
      waiting[p].push_back(fields.period);
      newest_period[p] = fields.period;
      any_sent[p] = 1'b1;
    end
    if (p == late_voq / XCHG_CLASSES && late_offered && late_first_rate == 0 &&
        (fields.rate[late_voq%XCHG_CLASSES] > 0 ||
         (expected_valid.exists(fields.period) && expected[fields.period][late_voq] > 0))) begin
      late_first_rate = cycle;
    end
  endfunction

  // Cells lost either way since the period before a given one of the block's periods
  function int unsigned lost_since(int unsigned period);
    int unsigned total;
    total = cells_dropped_in + cells_dropped_out;
    if (loss_mark.exists((period + 255) % 256)) return total - loss_mark[(period + 255) % 256];
    if (loss_mark.exists(period)) return total - loss_mark[period];
    return total;
  endfunction

  // Bound on a wait: the progress bound, and five periods more for each cell lost since
  function int unsigned wait_bound(int unsigned period);
    return stale_bound + loss_periods * lost_since(period);
  endfunction

  // Input rules, then the delay of every allocation that a take covers
  virtual function void reached(int unsigned p, xchg_payload_t fields);
    super.reached(p, fields);
    if (fields.rates_valid && fields.released_valid && fields.released == fields.set) begin
      taken_set[p] = fields.set;
      taken_known[p] = 1'b1;
      takes++;
      while (waiting[p].size() > 0 && ((fields.set - waiting[p][0]) & 8'hFF) < 128) begin
        int unsigned delay;
        delay = (fields.period - waiting[p][0]) & 8'hFF;
        delay_count[delay] = delay_count.exists(delay) ? delay_count[delay] + 1 : 1;
        if (delay > stale_max) stale_max = delay;
        if (delay > stale_bound && boundaries >= check_from) past_target++;
        if (delay > wait_bound(waiting[p][0]) && boundaries >= check_from) begin
          stale_over++;
          if (first_stale == "") begin
            first_stale = $sformatf("[%0d] port %0d took set %0d at the block's period %0d, %0d periods after the allocation of period %0d, with %0d cells lost since",
                                    cycle, p, fields.set, fields.period, delay, waiting[p][0],
                                    lost_since(waiting[p][0]));
          end
        end
        void'(waiting[p].pop_front());
      end
    end
    if (!fields.rates_valid) block_set_known[p] = 1'b0;
    if (late_first_rate != 0 && late_applied == 0 && applied_in[late_voq] > 0) late_applied = cycle;
  endfunction

  // Waits of every input, the applied share and the next reports
  virtual function void period_end();
    int unsigned sum;
    super.period_end();
    boundaries++;
    for (int p = 0; p < num_ports; p++) begin
      int unsigned stale;
      if (p == own_port) continue;
      if (boundaries < check_from || !any_sent[p]) continue;
      stale = (waiting[p].size() == 0) ? 0 : (newest_period[p] - waiting[p][0]) & 8'hFF;
      if (stale > stale_max) stale_max = stale;
      if (waiting[p].size() > 0 && stale > wait_bound(waiting[p][0])) begin
        stale_over++;
        if (first_stale == "") begin
          first_stale = $sformatf("[%0d] port %0d has taken %s at the block's period %0d, the set of period %0d untaken",
                                  cycle, p, taken_known[p] ? $sformatf("set %0d", taken_set[p]) :
                                  "no set", newest_period[p], waiting[p][0]);
        end
      end
    end

    // Share of the capacity that the inputs may apply
    if (boundaries >= check_from) begin
      sum = 0;
      foreach (applied_in[v]) if (v / XCHG_CLASSES != own_port) sum += applied_in[v];
      applied_fraction_sum += real'(sum) / real'(capacity);
      applied_samples++;
    end

    // Backlogs for the next reports
    for (int v = 0; v < num_ports * XCHG_CLASSES; v++) begin
      if (v / XCHG_CLASSES == own_port || v == late_voq) continue;
      if (drawn) report_backlog[v] = $urandom_range(backlog_high, backlog_low);
      else begin
        report_backlog[v] = int'(real'(report_backlog[v]) * draw(factor_low, factor_high));
        if (report_backlog[v] > 24'hFFFFFF) report_backlog[v] = 24'hFFFFFF;
      end
    end
    if (period + 1 >= late_period && !late_offered) begin
      report_backlog[late_voq] = late_backlog;
      late_offered = 1'b1;
    end
  endfunction
endclass
