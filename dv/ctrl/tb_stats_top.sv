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
  mzp_axil_if axil (
      .clk  (clk),
      .rst_n(ctl.rst_n)
  );
  mzp_axis_if #(
      .DATA_W(LINE_DATA_W),
      .ID_W  (IF_W)
  ) line_rx (
      .clk  (clk),
      .rst_n(ctl.rst_n)
  );
  mzp_axis_if #(
      .DATA_W(LINE_DATA_W),
      .ID_W  (IF_W)
  ) line_tx (
      .clk  (clk),
      .rst_n(ctl.rst_n)
  );
  mzp_axis_if #(
      .DATA_W(PROC_DATA_W),
      .ID_W  (1)
  ) proc_rx (
      .clk  (clk),
      .rst_n(ctl.rst_n)
  );
  mzp_axis_if #(
      .DATA_W(PROC_DATA_W),
      .ID_W  (1)
  ) proc_tx (
      .clk  (clk),
      .rst_n(ctl.rst_n)
  );
  mzp_fab_if fab (
      .clk  (clk),
      .rst_n(ctl.rst_n)
  );
  mzp_axi_if mem0 (
      .clk  (clk),
      .rst_n(ctl.rst_n)
  );
  mzp_axi_if mem1 (
      .clk  (clk),
      .rst_n(ctl.rst_n)
  );

  // Reset is asserted by an edge, so that it acts before the first clock
  initial begin
    ctl.rst_n = 1'b1;
    #1 ctl.rst_n = 1'b0;
  end

  // Hold assertions off until the first edge has passed. A two-state simulator starts flops at
  // random, and those behind the synchronized reset see no reset edge when that net starts low,
  // so they take the reset level only at the first clock.
  initial begin
    $assertoff;
    @(posedge clk);
    #1 $asserton;
  end

  assign proc_tx.tid = '0;
  assign ctl.link_up = fab.link_up;
  assign ctl.rx_ready_any = line_rx.tready | proc_rx.tready | fab.rx_credit;
  assign ctl.dram_busy = mem0.awvalid | mem0.wvalid | mem0.arvalid |
                         mem1.awvalid | mem1.wvalid | mem1.arvalid;

  mzp_top #(
      .BUILD(BUILD)
  ) dut (
      .clk                (clk),
      .rst_n              (ctl.rst_n),
      .line_rx_tvalid     (line_rx.tvalid),
      .line_rx_tready     (line_rx.tready),
      .line_rx_tdata      (line_rx.tdata),
      .line_rx_tkeep      (line_rx.tkeep),
      .line_rx_tlast      (line_rx.tlast),
      .line_rx_tid        (line_rx.tid),
      .line_rx_tuser      (line_rx.tuser),
      .line_tx_tvalid     (line_tx.tvalid),
      .line_tx_tready     (line_tx.tready),
      .line_tx_tdata      (line_tx.tdata),
      .line_tx_tkeep      (line_tx.tkeep),
      .line_tx_tlast      (line_tx.tlast),
      .line_tx_tid        (line_tx.tid),
      .line_tx_tuser      (line_tx.tuser),
      .proc_rx_tvalid     (proc_rx.tvalid),
      .proc_rx_tready     (proc_rx.tready),
      .proc_rx_tdata      (proc_rx.tdata),
      .proc_rx_tkeep      (proc_rx.tkeep),
      .proc_rx_tlast      (proc_rx.tlast),
      .proc_rx_tuser      (proc_rx.tuser),
      .proc_tx_tvalid     (proc_tx.tvalid),
      .proc_tx_tready     (proc_tx.tready),
      .proc_tx_tdata      (proc_tx.tdata),
      .proc_tx_tkeep      (proc_tx.tkeep),
      .proc_tx_tlast      (proc_tx.tlast),
      .proc_tx_tuser      (proc_tx.tuser),
      .fab_rx_valid       (fab.rx_valid),
      .fab_rx_hdr         (fab.rx_hdr),
      .fab_rx_data        (fab.rx_data),
      .fab_rx_credit      (fab.rx_credit),
      .fab_tx_valid       (fab.tx_valid),
      .fab_tx_hdr         (fab.tx_hdr),
      .fab_tx_data        (fab.tx_data),
      .fab_tx_credit_valid(fab.tx_credit_valid),
      .fab_tx_credit_dst  (fab.tx_credit_dst),
      .fab_link_up        (fab.link_up),
      .mem0_awid          (mem0.awid),
      .mem0_awaddr        (mem0.awaddr),
      .mem0_awlen         (mem0.awlen),
      .mem0_awsize        (mem0.awsize),
      .mem0_awburst       (mem0.awburst),
      .mem0_awvalid       (mem0.awvalid),
      .mem0_awready       (mem0.awready),
      .mem0_wdata         (mem0.wdata),
      .mem0_wstrb         (mem0.wstrb),
      .mem0_wlast         (mem0.wlast),
      .mem0_wvalid        (mem0.wvalid),
      .mem0_wready        (mem0.wready),
      .mem0_bid           (mem0.bid),
      .mem0_bresp         (mem0.bresp),
      .mem0_bvalid        (mem0.bvalid),
      .mem0_bready        (mem0.bready),
      .mem0_arid          (mem0.arid),
      .mem0_araddr        (mem0.araddr),
      .mem0_arlen         (mem0.arlen),
      .mem0_arsize        (mem0.arsize),
      .mem0_arburst       (mem0.arburst),
      .mem0_arvalid       (mem0.arvalid),
      .mem0_arready       (mem0.arready),
      .mem0_rid           (mem0.rid),
      .mem0_rdata         (mem0.rdata),
      .mem0_rresp         (mem0.rresp),
      .mem0_rlast         (mem0.rlast),
      .mem0_rvalid        (mem0.rvalid),
      .mem0_rready        (mem0.rready),
      .mem1_awid          (mem1.awid),
      .mem1_awaddr        (mem1.awaddr),
      .mem1_awlen         (mem1.awlen),
      .mem1_awsize        (mem1.awsize),
      .mem1_awburst       (mem1.awburst),
      .mem1_awvalid       (mem1.awvalid),
      .mem1_awready       (mem1.awready),
      .mem1_wdata         (mem1.wdata),
      .mem1_wstrb         (mem1.wstrb),
      .mem1_wlast         (mem1.wlast),
      .mem1_wvalid        (mem1.wvalid),
      .mem1_wready        (mem1.wready),
      .mem1_bid           (mem1.bid),
      .mem1_bresp         (mem1.bresp),
      .mem1_bvalid        (mem1.bvalid),
      .mem1_bready        (mem1.bready),
      .mem1_arid          (mem1.arid),
      .mem1_araddr        (mem1.araddr),
      .mem1_arlen         (mem1.arlen),
      .mem1_arsize        (mem1.arsize),
      .mem1_arburst       (mem1.arburst),
      .mem1_arvalid       (mem1.arvalid),
      .mem1_arready       (mem1.arready),
      .mem1_rid           (mem1.rid),
      .mem1_rdata         (mem1.rdata),
      .mem1_rresp         (mem1.rresp),
      .mem1_rlast         (mem1.rlast),
      .mem1_rvalid        (mem1.rvalid),
      .mem1_rready        (mem1.rready),
      .csr_awaddr         (axil.awaddr),
      .csr_awvalid        (axil.awvalid),
      .csr_awready        (axil.awready),
      .csr_wdata          (axil.wdata),
      .csr_wstrb          (axil.wstrb),
      .csr_wvalid         (axil.wvalid),
      .csr_wready         (axil.wready),
      .csr_bresp          (axil.bresp),
      .csr_bvalid         (axil.bvalid),
      .csr_bready         (axil.bready),
      .csr_araddr         (axil.araddr),
      .csr_arvalid        (axil.arvalid),
      .csr_arready        (axil.arready),
      .csr_rdata          (axil.rdata),
      .csr_rresp          (axil.rresp),
      .csr_rvalid         (axil.rvalid),
      .csr_rready         (axil.rready),
      .irq                (ctl.irq)
  );

  // Control outputs are known from the first cycle after reset
  a_outputs_known :
  assert property (@(posedge clk) disable iff (!ctl.rst_n) !$isunknown(
      {
        line_rx.tready,
        proc_rx.tready,
        line_tx.tvalid,
        proc_tx.tvalid,
        fab.tx_valid,
        fab.rx_credit,
        fab.link_up,
        ctl.irq,
        mem0.awvalid,
        mem0.wvalid,
        mem0.arvalid,
        mem0.bready,
        mem0.rready,
        mem1.awvalid,
        mem1.wvalid,
        mem1.arvalid,
        mem1.bready,
        mem1.rready
      }
  ));
  a_ports_closed_in_reset :
  assert property (@(posedge clk) !ctl.rst_n |-> !line_rx.tready && !proc_rx.tready &&
                   !axil.arready && !axil.awready && !axil.wready);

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
