// Statistics counters of the top level

typedef class mzp_top_env;

// One counter pair of the engine and its prediction
class mzp_stat_counter;
  int unsigned index;
  string name;
  longint unsigned packets;
  longint unsigned bytes;
  bit broken;

  function new(int unsigned index, string name);
    this.index = index;
    this.name = name;
    packets = 0;
    bytes = 0;
    broken = 1'b0;
  endfunction
endclass

// A counted event, kept for a while so that a read under traffic can be bounded
typedef struct {
  longint unsigned cycle;
  int unsigned index;
  int unsigned bytes;
  bit packet;
} mzp_stat_event_t;

// Model of the statistics engine: the port taps of the counter map, fed at the testbench's ports,
// and a table of every counter pair that the check reads back. Units' own counters join the table
// with add() and are fed with count().
class mzp_stats_model;
  localparam int unsigned STAT_LINE_RX = 'h000;
  localparam int unsigned STAT_LINE_TX = 'h200;
  localparam int unsigned STAT_PROC_RX = 'h300;
  localparam int unsigned STAT_PROC_TX = 'h301;
  localparam int unsigned STAT_FAB_RX = 'h400;
  localparam int unsigned STAT_FAB_TX = 'h600;
  localparam int unsigned STAT_PACKET_BYTES_MAX = 65535;
  localparam int unsigned READ_SLACK = 48;

  mzp_stat_counter pairs[int unsigned];
  int unsigned order[$];
  mzp_stat_event_t recent[$];
  longint unsigned events;
  longint unsigned cycle;
  bit skip;

  function new();
    events = 0;
    cycle  = 0;
    skip   = 1'b0;
  endfunction

  function void add(int unsigned index, string name);
    if (pairs.exists(index)) return;
    pairs[index] = new(index, name);
    order.push_back(index);
  endfunction

  // Counters of the port taps at a build
  function void add_ports(mzp_cfg_t cfg);
    for (int i = 0; i < cfg.num_if; i++) begin
      add(STAT_LINE_RX + i, $sformatf("line receive if %0d", i));
      add(STAT_LINE_TX + i, $sformatf("line transmit if %0d", i));
    end
    add(STAT_PROC_RX, "processor receive");
    add(STAT_PROC_TX, "processor transmit");
    for (int p = 0; p < cfg.num_fab_ports; p++) begin
      add(STAT_FAB_RX + p, $sformatf("fabric receive from %0d", p));
    end
    for (int p = 0; p < cfg.num_fab_ports; p++) begin
      add(STAT_FAB_TX + p, $sformatf("fabric transmit to %0d", p));
    end
  endfunction

  // One update: bytes always, one packet when the update ends a packet
  function void count(int unsigned index, int unsigned bytes, bit packet);
    mzp_stat_event_t evt;
    if (!pairs.exists(index)) return;
    if (bytes > STAT_PACKET_BYTES_MAX) bytes = STAT_PACKET_BYTES_MAX;
    if (pairs[index].broken) begin
      pairs[index].packets = 0;
      pairs[index].bytes   = 0;
      pairs[index].broken  = 1'b0;
    end
    pairs[index].bytes += bytes;
    if (packet) pairs[index].packets++;
    events++;
    evt.cycle  = cycle;
    evt.index  = index;
    evt.bytes  = bytes;
    evt.packet = packet;
    recent.push_back(evt);
    while (recent.size() > 0 && recent[0].cycle + 4 * READ_SLACK < cycle) void'(recent.pop_front());
  endfunction

  // An uncorrectable word: the next update or read finds it and the pair restarts from zero
  function void corrupt(int unsigned index);
    if (pairs.exists(index)) pairs[index].broken = 1'b1;
  endfunction

  // The block's counters start from zero after every reset
  function void clear();
    foreach (pairs[index]) begin
      pairs[index].packets = 0;
      pairs[index].bytes   = 0;
      pairs[index].broken  = 1'b0;
    end
    recent.delete();
  endfunction

  // Counts of a pair without the updates made after a cycle
  function void counts_before(int unsigned index, longint unsigned limit,
                              output longint unsigned packets, output longint unsigned bytes);
    packets = pairs[index].packets;
    bytes   = pairs[index].bytes;
    foreach (recent[i]) begin
      if (recent[i].index == index && recent[i].cycle >= limit) begin
        bytes -= recent[i].bytes;
        if (recent[i].packet) packets--;
      end
    end
  endfunction

  // Port taps, sampled where the agents sample their handshakes. Line receive counts every beat,
  // the other line and processor taps one update of the whole packet at its last beat.
  task watch(virtual mzp_axis_if #(LINE_DATA_W, IF_W) line_rx,
             virtual mzp_axis_if #(LINE_DATA_W, IF_W) line_tx,
             virtual mzp_axis_if #(PROC_DATA_W, 1) proc_rx,
             virtual mzp_axis_if #(PROC_DATA_W, 1) proc_tx, virtual mzp_fab_if fab);
    int unsigned line_tx_bytes;
    int unsigned proc_rx_bytes;
    int unsigned proc_tx_bytes;
    line_tx_bytes = 0;
    proc_rx_bytes = 0;
    proc_tx_bytes = 0;
    fork
      forever begin
        @(negedge fab.clk);
        cycle++;
        if (fab.rst_n !== 1'b1) begin
          clear();
          line_tx_bytes = 0;
          proc_rx_bytes = 0;
          proc_tx_bytes = 0;
        end else begin
          if (line_rx.tvalid === 1'b1 && line_rx.tready === 1'b1) begin
            count(STAT_LINE_RX + int'(line_rx.tid), $countones(line_rx.tkeep), line_rx.tlast);
          end
          if (line_tx.tvalid === 1'b1 && line_tx.tready === 1'b1) begin
            line_tx_bytes += $countones(line_tx.tkeep);
            if (line_tx.tlast) begin
              count(STAT_LINE_TX + int'(line_tx.tid), line_tx_bytes, 1'b1);
              line_tx_bytes = 0;
            end
          end
          if (proc_rx.tvalid === 1'b1 && proc_rx.tready === 1'b1) begin
            proc_rx_bytes += $countones(proc_rx.tkeep);
            if (proc_rx.tlast) begin
              count(STAT_PROC_RX, proc_rx_bytes, 1'b1);
              proc_rx_bytes = 0;
            end
          end
          if (proc_tx.tvalid === 1'b1 && proc_tx.tready === 1'b1) begin
            proc_tx_bytes += $countones(proc_tx.tkeep);
            if (proc_tx.tlast) begin
              count(STAT_PROC_TX, proc_tx_bytes, 1'b1);
              proc_tx_bytes = 0;
            end
          end
          if (fab.rx_valid === 1'b1) count(STAT_FAB_RX + int'(fab.rx_hdr[10:6]), CELL_BYTES, 1'b1);
          if (fab.tx_valid === 1'b1) count(STAT_FAB_TX + int'(fab.tx_hdr[5:1]), CELL_BYTES, 1'b1);
        end
      end
    join_none
  endtask

  // Read one pair whole through the register window
  task read_pair(mzp_top_env env, int unsigned index, output logic [31:0] status,
                 output longint unsigned packets, output longint unsigned bytes);
    logic [31:0] word[4];
    int unsigned polls;
    env.write_reg("stats", "STAT_READ", index);
    polls = 0;
    do begin
      env.read(env.regs.find("stats", "STAT_STATUS"), status);
    end while (status[0] &&
    ++polls
    < 50);
    env.read(env.regs.find("stats", "STAT_PACKETS_LO"), word[0]);
    env.read(env.regs.find("stats", "STAT_PACKETS_HI"), word[1]);
    env.read(env.regs.find("stats", "STAT_BYTES_LO"), word[2]);
    env.read(env.regs.find("stats", "STAT_BYTES_HI"), word[3]);
    packets = {word[1], word[0]};
    bytes   = {word[3], word[2]};
  endtask

  // Every pair of the table against its prediction. Under traffic a read may miss the updates of
  // its last few cycles, so it must lie between the counts just before it and just after it.
  task check(mzp_top_env env);
    logic [31:0] status;
    logic [31:0] value;
    longint unsigned packets;
    longint unsigned bytes;
    longint unsigned low_packets;
    longint unsigned low_bytes;
    longint unsigned start;
    int unsigned compared;
    int unsigned mismatches;
    int unsigned nonzero;
    longint unsigned total_packets;
    compared = 0;
    mismatches = 0;
    nonzero = 0;
    total_packets = 0;
    env.note($sformatf(
             "statistics: reading %0d counter pairs after %0d port updates", order.size(), events));
    foreach (order[i]) begin
      int unsigned index;
      mzp_stat_counter counter;
      bit want_err;
      index = order[i];
      counter = pairs[index];
      start = cycle;
      want_err = counter.broken;
      read_pair(env, index, status, packets, bytes);
      counts_before(index, (start > READ_SLACK) ? start - READ_SLACK : 0, low_packets, low_bytes);
      if (want_err) begin
        low_packets = 0;
        low_bytes = 0;
        counter.broken = 1'b0;
        counter.packets = 0;
        counter.bytes = 0;
      end
      compared++;
      env.checks++;
      if (status[0] || status[1] != want_err || packets < low_packets ||
          packets > counter.packets || bytes < low_bytes || bytes > counter.bytes) begin
        if (mismatches++ < 10) begin
          env.fail($sformatf(
                   {
                     "statistics 0x%03h (%s): read %0d packets and %0d bytes with ",
                     "status 0x%0x, the model counts %0d packets and %0d bytes"
                   },
                   index,
                   counter.name,
                   packets,
                   bytes,
                   status,
                   counter.packets,
                   counter.bytes
                   ));
        end
      end
      if (packets != 0) nonzero++;
      total_packets += packets;
    end
    env.read(env.regs.find("stats", "STAT_LOST"), value);
    env.expect_eq(value, 0, "stats.STAT_LOST");
    env.read(env.regs.find("stats", "STAT_BAD_INDEX"), value);
    env.expect_eq(value, 0, "stats.STAT_BAD_INDEX");
    env.note($sformatf(
             {
               "statistics: %0d pairs compared, %0d with packets, %0d packets in all, ",
               "%0d mismatches"
             },
             compared,
             nonzero,
             total_packets,
             mismatches
             ));
  endtask
endclass
