// Port statistics at the top level

module tb_stats_top;

  import mzp_pkg::*;
  import mzp_stats_pkg::*;
  import mzp_top_env_pkg::*;

  parameter int unsigned BUILD = MZP_BUILD_SMALL;
  localparam mzp_cfg_t CFG = mzp_cfg_preset(BUILD);
  localparam int unsigned STATS_BASE = 16'hC000;
  localparam int unsigned STAT_READ = STATS_BASE + 'h000;
  localparam int unsigned STAT_STATUS = STATS_BASE + 'h004;
  localparam int unsigned STAT_PACKETS_LO = STATS_BASE + 'h008;
  localparam int unsigned STAT_LOST = STATS_BASE + 'h020;
  localparam int unsigned STAT_BAD_INDEX = STATS_BASE + 'h024;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  mzp_top_ctl_if ctl (.clk(clk));
  `include "tb_top_harness.svh"

  // Count what crosses each port, independently of the taps
  longint unsigned sent_packets[int unsigned];
  longint unsigned sent_bytes  [int unsigned];

  function automatic void count(int unsigned index, int unsigned bytes, bit packet);
    if (!sent_packets.exists(index)) begin
      sent_packets[index] = 0;
      sent_bytes[index]   = 0;
    end
    sent_bytes[index] += bytes;
    if (packet) sent_packets[index]++;
  endfunction

  always @(posedge clk) begin
    if (ctl.rst_n) begin
      if (line_rx.tvalid && line_rx.tready) begin
        count(int'(line_rx.tid), $countones(line_rx.tkeep), line_rx.tlast);
      end
      if (line_tx.tvalid && line_tx.tready) begin
        count('h200 + int'(line_tx.tid), $countones(line_tx.tkeep), line_tx.tlast);
      end
      if (proc_rx.tvalid && proc_rx.tready) begin
        count('h300, $countones(proc_rx.tkeep), proc_rx.tlast);
      end
      if (proc_tx.tvalid && proc_tx.tready) begin
        count('h301, $countones(proc_tx.tkeep), proc_tx.tlast);
      end
      if (fab.rx_valid) count('h400 + int'(fab.rx_hdr[10:6]), CELL_BYTES, 1'b1);
      if (fab.tx_valid) count('h600 + int'(fab.tx_hdr[5:1]), CELL_BYTES, 1'b1);
    end
  end

  mzp_top_env env;

  // Read one counter pair and compare it with the count of the port
  task automatic compare(int unsigned index, string what);
    logic [31:0] word[4];
    logic [31:0] status;
    longint unsigned packets;
    longint unsigned bytes;
    longint unsigned want_packets;
    longint unsigned want_bytes;
    int unsigned polls = 0;
    env.write(STAT_READ, index);
    do begin
      env.read(STAT_STATUS, status);
      polls++;
    end while (status[0] && polls < 20);
    for (int w = 0; w < 4; w++) env.read(STAT_PACKETS_LO + 4 * w, word[w]);
    packets = {word[1], word[0]};
    bytes = {word[3], word[2]};
    want_packets = sent_packets.exists(index) ? sent_packets[index] : 0;
    want_bytes = sent_bytes.exists(index) ? sent_bytes[index] : 0;
    env.checks++;
    if (status != 0 || packets != want_packets || bytes != want_bytes) begin
      env.fail($sformatf(
               "%s (0x%03h) counted %0d packets and %0d bytes, the port carried %0d and %0d",
               what,
               index,
               packets,
               bytes,
               want_packets,
               want_bytes
               ));
    end
  endtask

  initial begin
    logic [31:0] value;
    int unsigned compared = 0;
    int unsigned tap_base[6] = '{
        STAT_LINE_RX,
        STAT_LINE_TX,
        STAT_FAB_RX,
        STAT_FAB_TX,
        STAT_PROC_RX,
        STAT_PROC_TX
    };
    int unsigned tap_size[6] = '{256, 256, 32, 32, 1, 1};
    env = new(CFG, ctl, axil, line_rx, line_tx, proc_rx, proc_tx, fab, mem0, mem1);
    env.test = "ctrl_stats";
    env.load_regs();
    env.load_templates();
    env.start();
    env.reset();
    env.wait_init();
    env.unicast("proc");

    // Every counter of the taps, including those of ports that carried nothing
    for (int i = 0; i < CFG.num_if; i++) begin
      compare(STAT_LINE_RX + i, $sformatf("line receive, interface %0d", i));
      compare(STAT_LINE_TX + i, $sformatf("line transmit, interface %0d", i));
      compared += 2;
    end
    for (int p = 0; p < 32; p++) begin
      compare(STAT_FAB_RX + p, $sformatf("fabric receive, port %0d", p));
      compare(STAT_FAB_TX + p, $sformatf("fabric transmit, port %0d", p));
      compared += 2;
    end
    compare(STAT_PROC_RX, "processor receive");
    compare(STAT_PROC_TX, "processor transmit");
    compared += 2;
    foreach (sent_packets[index]) begin
      if (index >= STAT_LINE_RX + CFG.num_if && index < STAT_LINE_TX)
        env.fail("traffic on an interface past the build");
    end
    // Every tap must have seen traffic, or the comparison proves little
    foreach (tap_base[t]) begin
      automatic bit carried = 1'b0;
      foreach (sent_packets[index]) begin
        if (index >= tap_base[t] && index < tap_base[t] + tap_size[t] && sent_packets[index] != 0)
          carried = 1'b1;
      end
      if (!carried) env.fail($sformatf("no traffic at the tap of counters 0x%03h", tap_base[t]));
    end
    env.read(STAT_LOST, value);
    env.expect_eq(value, 0, "no statistics update lost");
    env.read(STAT_BAD_INDEX, value);
    env.expect_eq(value, 0, "no update outside the counter map");
    env.note($sformatf(
             "%0d counter pairs match the traffic at the ports: %0d line packets in, %0d out",
             compared,
             env.line_in.sent_packets,
             env.line_out.beats
             ));
    env.finish();
  end

endmodule
