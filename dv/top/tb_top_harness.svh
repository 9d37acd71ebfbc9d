// Top-level testbench harness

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

  mzp_top_cover #(
      .CFG(CFG)
  ) port_cover (
      .clk    (clk),
      .rst_n  (ctl.rst_n),
      .irq    (ctl.irq),
      .line_rx(line_rx),
      .line_tx(line_tx),
      .proc_rx(proc_rx),
      .proc_tx(proc_tx),
      .fab    (fab),
      .mem0   (mem0),
      .mem1   (mem1)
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
