// Control block tests at the top level

module tb_ctrl_top;

  import mzp_pkg::*;
  import ctrl_tb_pkg::*;

  parameter int unsigned BUILD = MZP_BUILD_DEFAULT;
  localparam mzp_cfg_t CFG = mzp_cfg_preset(BUILD);

  localparam logic [31:0] POST_INIT_STATUS = STATUS_INIT_DONE | STATUS_LINK_UP;
  localparam logic [31:0] POST_INIT_IRQ = 32'h1 << IRQ_INIT_DONE;
  localparam int unsigned SYNC_EDGES = 3;
  localparam logic [15:0] BUILD_OFFSET = 16'h0008;
  localparam logic [31:0] INJ_GO = 32'h8000_0000;
  localparam logic [15:0] UNDECODED_OFFSET = 16'h07FC;
  localparam logic [15:0] REASM_TIMEOUT = 16'h1000;
  localparam logic [31:0] REASM_TIMEOUT_RESET = 32'h0001_0000;

  // Initialization writes the deepest RAM once
  localparam int unsigned INIT_LIMIT = ((CFG.num_chunks > CFG.route_node_words) ?
      CFG.num_chunks : CFG.route_node_words) + 1000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = ~clk;

  // Assert the reset by an edge, so that it acts before the first clock
  initial #1 rst_n = 1'b0;

  // Hold assertions off until the first edge has passed. A two-state simulator starts flops at
  // random, and those behind the synchronized reset see no reset edge when that net starts low,
  // so they take the reset level only at the first clock.
  initial begin
    $assertoff;
    @(posedge clk);
    #1 $asserton;
  end

  ctrl_axil_if axil (.clk(clk));

  logic line_rx_tvalid = '0;
  logic line_rx_tready;
  logic [LINE_DATA_W-1:0] line_rx_tdata = '0;
  logic [LINE_KEEP_W-1:0] line_rx_tkeep = '0;
  logic line_rx_tlast = '0;
  logic [IF_W-1:0] line_rx_tid = '0;
  logic line_rx_tuser = '0;
  logic line_tx_tvalid;
  logic line_tx_tready = '0;
  logic [LINE_DATA_W-1:0] line_tx_tdata;
  logic [LINE_KEEP_W-1:0] line_tx_tkeep;
  logic line_tx_tlast;
  logic [IF_W-1:0] line_tx_tid;
  logic line_tx_tuser;
  logic proc_rx_tvalid = '0;
  logic proc_rx_tready;
  logic [PROC_DATA_W-1:0] proc_rx_tdata = '0;
  logic [PROC_KEEP_W-1:0] proc_rx_tkeep = '0;
  logic proc_rx_tlast = '0;
  logic proc_rx_tuser = '0;
  logic proc_tx_tvalid;
  logic proc_tx_tready = '0;
  logic [PROC_DATA_W-1:0] proc_tx_tdata;
  logic [PROC_KEEP_W-1:0] proc_tx_tkeep;
  logic proc_tx_tlast;
  logic proc_tx_tuser;
  logic fab_rx_valid = '0;
  logic [CELL_HDR_W-1:0] fab_rx_hdr = '0;
  logic [CELL_DATA_W-1:0] fab_rx_data = '0;
  logic fab_rx_credit;
  logic fab_tx_valid;
  logic [CELL_HDR_W-1:0] fab_tx_hdr;
  logic [CELL_DATA_W-1:0] fab_tx_data;
  logic fab_tx_credit_valid = '0;
  logic [PORT_W-1:0] fab_tx_credit_dst = '0;
  logic fab_link_up;
  logic [MEM_ID_W-1:0] mem0_awid;
  logic [MEM_ADDR_W-1:0] mem0_awaddr;
  logic [7:0] mem0_awlen;
  logic [2:0] mem0_awsize;
  logic [1:0] mem0_awburst;
  logic mem0_awvalid;
  logic mem0_awready = '0;
  logic [MEM_DATA_W-1:0] mem0_wdata;
  logic [MEM_STRB_W-1:0] mem0_wstrb;
  logic mem0_wlast;
  logic mem0_wvalid;
  logic mem0_wready = '0;
  logic [MEM_ID_W-1:0] mem0_bid = '0;
  logic [1:0] mem0_bresp = '0;
  logic mem0_bvalid = '0;
  logic mem0_bready;
  logic [MEM_ID_W-1:0] mem0_arid;
  logic [MEM_ADDR_W-1:0] mem0_araddr;
  logic [7:0] mem0_arlen;
  logic [2:0] mem0_arsize;
  logic [1:0] mem0_arburst;
  logic mem0_arvalid;
  logic mem0_arready = '0;
  logic [MEM_ID_W-1:0] mem0_rid = '0;
  logic [MEM_DATA_W-1:0] mem0_rdata = '0;
  logic [1:0] mem0_rresp = '0;
  logic mem0_rlast = '0;
  logic mem0_rvalid = '0;
  logic mem0_rready;
  logic [MEM_ID_W-1:0] mem1_awid;
  logic [MEM_ADDR_W-1:0] mem1_awaddr;
  logic [7:0] mem1_awlen;
  logic [2:0] mem1_awsize;
  logic [1:0] mem1_awburst;
  logic mem1_awvalid;
  logic mem1_awready = '0;
  logic [MEM_DATA_W-1:0] mem1_wdata;
  logic [MEM_STRB_W-1:0] mem1_wstrb;
  logic mem1_wlast;
  logic mem1_wvalid;
  logic mem1_wready = '0;
  logic [MEM_ID_W-1:0] mem1_bid = '0;
  logic [1:0] mem1_bresp = '0;
  logic mem1_bvalid = '0;
  logic mem1_bready;
  logic [MEM_ID_W-1:0] mem1_arid;
  logic [MEM_ADDR_W-1:0] mem1_araddr;
  logic [7:0] mem1_arlen;
  logic [2:0] mem1_arsize;
  logic [1:0] mem1_arburst;
  logic mem1_arvalid;
  logic mem1_arready = '0;
  logic [MEM_ID_W-1:0] mem1_rid = '0;
  logic [MEM_DATA_W-1:0] mem1_rdata = '0;
  logic [1:0] mem1_rresp = '0;
  logic mem1_rlast = '0;
  logic mem1_rvalid = '0;
  logic mem1_rready;
  logic irq;

  mzp_top #(
      .BUILD(BUILD)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .line_rx_tvalid     (line_rx_tvalid),
      .line_rx_tready     (line_rx_tready),
      .line_rx_tdata      (line_rx_tdata),
      .line_rx_tkeep      (line_rx_tkeep),
      .line_rx_tlast      (line_rx_tlast),
      .line_rx_tid        (line_rx_tid),
      .line_rx_tuser      (line_rx_tuser),
      .line_tx_tvalid     (line_tx_tvalid),
      .line_tx_tready     (line_tx_tready),
      .line_tx_tdata      (line_tx_tdata),
      .line_tx_tkeep      (line_tx_tkeep),
      .line_tx_tlast      (line_tx_tlast),
      .line_tx_tid        (line_tx_tid),
      .line_tx_tuser      (line_tx_tuser),
      .proc_rx_tvalid     (proc_rx_tvalid),
      .proc_rx_tready     (proc_rx_tready),
      .proc_rx_tdata      (proc_rx_tdata),
      .proc_rx_tkeep      (proc_rx_tkeep),
      .proc_rx_tlast      (proc_rx_tlast),
      .proc_rx_tuser      (proc_rx_tuser),
      .proc_tx_tvalid     (proc_tx_tvalid),
      .proc_tx_tready     (proc_tx_tready),
      .proc_tx_tdata      (proc_tx_tdata),
      .proc_tx_tkeep      (proc_tx_tkeep),
      .proc_tx_tlast      (proc_tx_tlast),
      .proc_tx_tuser      (proc_tx_tuser),
      .fab_rx_valid       (fab_rx_valid),
      .fab_rx_hdr         (fab_rx_hdr),
      .fab_rx_data        (fab_rx_data),
      .fab_rx_credit      (fab_rx_credit),
      .fab_tx_valid       (fab_tx_valid),
      .fab_tx_hdr         (fab_tx_hdr),
      .fab_tx_data        (fab_tx_data),
      .fab_tx_credit_valid(fab_tx_credit_valid),
      .fab_tx_credit_dst  (fab_tx_credit_dst),
      .fab_link_up        (fab_link_up),
      .mem0_awid          (mem0_awid),
      .mem0_awaddr        (mem0_awaddr),
      .mem0_awlen         (mem0_awlen),
      .mem0_awsize        (mem0_awsize),
      .mem0_awburst       (mem0_awburst),
      .mem0_awvalid       (mem0_awvalid),
      .mem0_awready       (mem0_awready),
      .mem0_wdata         (mem0_wdata),
      .mem0_wstrb         (mem0_wstrb),
      .mem0_wlast         (mem0_wlast),
      .mem0_wvalid        (mem0_wvalid),
      .mem0_wready        (mem0_wready),
      .mem0_bid           (mem0_bid),
      .mem0_bresp         (mem0_bresp),
      .mem0_bvalid        (mem0_bvalid),
      .mem0_bready        (mem0_bready),
      .mem0_arid          (mem0_arid),
      .mem0_araddr        (mem0_araddr),
      .mem0_arlen         (mem0_arlen),
      .mem0_arsize        (mem0_arsize),
      .mem0_arburst       (mem0_arburst),
      .mem0_arvalid       (mem0_arvalid),
      .mem0_arready       (mem0_arready),
      .mem0_rid           (mem0_rid),
      .mem0_rdata         (mem0_rdata),
      .mem0_rresp         (mem0_rresp),
      .mem0_rlast         (mem0_rlast),
      .mem0_rvalid        (mem0_rvalid),
      .mem0_rready        (mem0_rready),
      .mem1_awid          (mem1_awid),
      .mem1_awaddr        (mem1_awaddr),
      .mem1_awlen         (mem1_awlen),
      .mem1_awsize        (mem1_awsize),
      .mem1_awburst       (mem1_awburst),
      .mem1_awvalid       (mem1_awvalid),
      .mem1_awready       (mem1_awready),
      .mem1_wdata         (mem1_wdata),
      .mem1_wstrb         (mem1_wstrb),
      .mem1_wlast         (mem1_wlast),
      .mem1_wvalid        (mem1_wvalid),
      .mem1_wready        (mem1_wready),
      .mem1_bid           (mem1_bid),
      .mem1_bresp         (mem1_bresp),
      .mem1_bvalid        (mem1_bvalid),
      .mem1_bready        (mem1_bready),
      .mem1_arid          (mem1_arid),
      .mem1_araddr        (mem1_araddr),
      .mem1_arlen         (mem1_arlen),
      .mem1_arsize        (mem1_arsize),
      .mem1_arburst       (mem1_arburst),
      .mem1_arvalid       (mem1_arvalid),
      .mem1_arready       (mem1_arready),
      .mem1_rid           (mem1_rid),
      .mem1_rdata         (mem1_rdata),
      .mem1_rresp         (mem1_rresp),
      .mem1_rlast         (mem1_rlast),
      .mem1_rvalid        (mem1_rvalid),
      .mem1_rready        (mem1_rready),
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
      .irq                (irq)
  );

  axil_master master;
  reg_model model;
  string test_name;
  longint unsigned cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // Outputs that must be known from the first cycle after reset
  logic [17:0] control_outputs;
  assign control_outputs = {
    line_rx_tready,
    proc_rx_tready,
    line_tx_tvalid,
    proc_tx_tvalid,
    fab_tx_valid,
    fab_rx_credit,
    fab_link_up,
    irq,
    mem0_awvalid,
    mem0_wvalid,
    mem0_arvalid,
    mem0_bready,
    mem0_rready,
    mem1_awvalid,
    mem1_wvalid,
    mem1_arvalid,
    mem1_bready,
    mem1_rready
  };

  logic dram_requests;
  assign dram_requests = mem0_awvalid | mem0_wvalid | mem0_arvalid |
                         mem1_awvalid | mem1_wvalid | mem1_arvalid;

  // Start checking at the second edge, because flops that start at random see the reset
  // level only at the first one
  bit started = 0;
  int unsigned rx_credits = 0;
  int unsigned link_cycles = 0;
  int unsigned link_rises = 0;

  // Ports of a block that is offered no traffic and granted no fabric credit
  always @(posedge clk) begin
    started <= 1;
    if (started) begin
      if (rst_n) check(!$isunknown(control_outputs), "control outputs known after reset");
      if (!rst_n) check(!fab_link_up && !irq, "link-up and irq low in reset");
      check(!(line_tx_tvalid === 1'b1 || proc_tx_tvalid === 1'b1),
            "no packet leaves a block that received none");
      check(fab_tx_valid !== 1'b1, "no cell sent without a transmit credit");
      check(dram_requests !== 1'b1, "DRAM masters idle without traffic");
      if (fab_link_up !== 1'b1) begin
        check(line_rx_tready !== 1'b1 && proc_rx_tready !== 1'b1,
              "input ports closed until link-up");
        check(fab_rx_credit !== 1'b1, "no receive credit before link-up");
        rx_credits  <= 0;
        link_cycles <= 0;
      end else begin
        if (link_cycles == 0) link_rises <= link_rises + 1;
        link_cycles <= link_cycles + 1;
        if (fab_rx_credit) rx_credits <= rx_credits + 1;
        check(rx_credits <= CFG.fab_rx_fifo_cells, $sformatf(
              "%0d receive credits, more than the %0d FIFO cells", rx_credits, CFG.fab_rx_fifo_cells
              ));
        if (link_cycles == CFG.fab_rx_fifo_cells + 16) begin
          check(rx_credits == CFG.fab_rx_fifo_cells, $sformatf(
                "%0d receive credits after link-up, expected %0d", rx_credits, CFG.fab_rx_fifo_cells
                ));
        end
      end
    end
  end

  task automatic wait_cycles(int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_init();
    logic [31:0] status;
    longint unsigned start = cycle;
    do begin
      master.read_value(STATUS, status);
      check(cycle - start < INIT_LIMIT, $sformatf(
            "initialization ends within %0d cycles", INIT_LIMIT));
    end while (!(status & STATUS_INIT_DONE));
    check(fab_link_up, "fab_link_up with INIT_DONE");
    $display("init: done after %0d cycles", cycle - start);
  endtask

  task automatic wait_table(output logic [31:0] status);
    int unsigned polls = 0;
    do begin
      master.read_value(TBL_STATUS, status);
      check(++polls < 100, "table access completes");
    end while (status & TBL_BUSY);
  endtask

  // Reset with the pin released between clock edges
  task automatic apply_reset();
    @(negedge clk);
    rst_n = 1'b0;
    master.idle();
    wait_cycles(5);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Expected value of every register after initialization
  function automatic void model_after_init();
    model = new();
    model.set(BUILD_OFFSET,
              CFG.num_if | (CFG.num_fab_ports << 10) |
              ((CFG.num_flows / 256) << 16) | ((CFG.num_rules / 16) << 24));
    model.set(STATUS, POST_INIT_STATUS);
    model.set(IRQ_STATUS, POST_INIT_IRQ);
  endfunction

  task automatic check_all(string when);
    for (int i = 0; i < CTRL_REG_COUNT; i++) begin
      master.expect_read(CTRL_REG_OFFSET[i], model.predict_read(i));
    end
    check(irq == |(model.get(IRQ_STATUS) & model.get(IRQ_ENABLE)), {"irq pin ", when});
    $display("regs: %0d registers match %s", CTRL_REG_COUNT, when);
  endtask

  // Reset values, then random writes against the model
  task automatic test_regs();
    logic [31:0] data;
    wait_init();
    model_after_init();
    check_all("after reset");
    for (int round = 0; round < 3; round++) begin
      for (int i = 0; i < CTRL_REG_COUNT; i++) begin
        // A command write would start a table access, and a push or a queue control would queue
        // or restart table writes
        if (CTRL_REG_OFFSET[i] inside {TBL_CMD, SEQ_PUSH, SEQ_CTRL}) continue;
        data = $urandom;
        // Keep GO clear, because an injection now reaches the units' RAMs and the scrub reports it
        if (CTRL_REG_OFFSET[i] == INJ_CTRL) data &= ~INJ_GO;
        master.expect_write(CTRL_REG_OFFSET[i], data);
        model.predict_write(i, data);
        master.expect_read(CTRL_REG_OFFSET[i], model.predict_read(i));
        check(irq == |(model.get(IRQ_STATUS) & model.get(IRQ_ENABLE)), $sformatf(
              "irq pin after writing %s", ctrl_reg_name(i)));
      end
      check_all($sformatf("after write round %0d", round));
    end

    $display("regs: undecoded addresses");
    for (int n = 0; n < 40; n++) begin
      logic [15:0] addr;
      do addr = 16'($urandom_range(0, 16'h0FFF)) & 16'hFFFC; while (reg_index(addr) >= 0);
      if (n < 4) addr = (n == 0) ? 16'h0014 : (n == 1) ? 16'h0180 : (n == 2) ? 16'h0400 : 16'h0FFC;
      master.expect_read(addr, 32'h0, RESP_SLVERR);
      master.expect_write(addr, $urandom, RESP_SLVERR);
    end
    // Every unit answers an offset it does not decode with an error
    for (int block = 1; block < 16; block++) begin
      logic [15:0] addr = {4'(block), UNDECODED_OFFSET[11:0]};
      master.expect_read(addr, 32'h0, RESP_SLVERR);
      master.expect_write(addr, $urandom, RESP_SLVERR);
    end

    // Blocks past the statistics block have no owner, so nothing answers
    for (int n = 0; n < 12; n++) begin
      logic [15:0] addr = {
        4'($urandom_range(15, int'(CSR_BLK_STATS) + 1)), 12'($urandom) & 12'hFFC
      };
      master.expect_read(addr, 32'h0, RESP_SLVERR);
      master.expect_write(addr, $urandom, RESP_SLVERR);
    end
    check_all("after undecoded accesses");

    $display("regs: partial strobes and unaligned addresses");
    master.expect_write(SCRATCH, 32'h1111_2222);
    master.expect_write(SCRATCH, 32'hFFFF_FFFF, RESP_SLVERR, 4'h3);
    master.expect_write(SCRATCH, 32'hFFFF_FFFF, RESP_SLVERR, 4'h0);
    master.expect_read(SCRATCH, 32'h1111_2222);
    master.expect_read(ID | 16'h3, ID_VALUE);
    master.expect_write(SCRATCH | 16'h1, 32'h3333_4444);
    master.expect_read(SCRATCH, 32'h3333_4444);
  endtask

  // Interrupt status, enable and pin, with table completions as the source
  task automatic test_irq();
    logic [31:0] status;
    logic [5:0] ids[7] = '{6'd0, 6'd15, 6'd16, 6'd24, 6'd32, 6'd48, 6'd63};
    wait_init();
    master.expect_read(IRQ_STATUS, POST_INIT_IRQ);
    check(!irq, "irq low with nothing enabled");
    master.expect_write(IRQ_ENABLE, 32'h1 << IRQ_INIT_DONE);
    check(irq, "irq high once INIT_DONE is enabled");
    master.expect_write(IRQ_STATUS, 32'h0);
    master.expect_write(IRQ_STATUS, ~POST_INIT_IRQ);
    master.expect_read(IRQ_STATUS, POST_INIT_IRQ);
    check(irq, "irq held by writes of zero");
    master.expect_write(IRQ_STATUS, POST_INIT_IRQ);
    master.expect_read(IRQ_STATUS, 32'h0);
    check(!irq, "irq low after the clear");

    $display("irq: table accesses that end with an error");
    for (int n = 0; n < 7; n++) begin
      master.expect_write(TBL_DATA, 32'h5A5A_0000 | 32'(n));
      master.expect_write(TBL_ID, 32'(ids[n]));
      master.expect_write(TBL_ADDR, 32'h000F_FFFF);
      master.expect_write(TBL_CMD, 32'(n % 2));
      wait_table(status);
      check(status == TBL_ERR, $sformatf("id %0d ends with ERR, status 0x%0h", ids[n], status));
      master.expect_read(TBL_DATA, 32'h5A5A_0000 | 32'(n));
      master.expect_read(IRQ_STATUS, 32'h1 << IRQ_TBL_DONE);
      check(!irq, "TBL_DONE masked");
      master.expect_write(IRQ_ENABLE, 32'h1 << IRQ_TBL_DONE);
      check(irq, "TBL_DONE enabled raises irq");
      master.expect_write(IRQ_STATUS, 32'h1 << IRQ_TBL_DONE);
      check(!irq, "TBL_DONE cleared");
      master.expect_write(IRQ_ENABLE, 32'h0);
    end

    // A built owner completes a write and a read without an error
    $display("irq: a route root word written and read back");
    master.expect_write(TBL_ID, 32'(TBL_ROUTE_ROOT4));
    master.expect_write(TBL_ADDR, 32'd5);
    master.expect_write(TBL_DATA, 32'hA5C3_0F01);
    master.expect_write(TBL_DATA + 16'h4, 32'h2);
    master.expect_write(TBL_CMD, 32'h1);
    wait_table(status);
    check(status == 0, $sformatf("root write ends with status 0x%0h", status));
    master.expect_read(IRQ_STATUS, 32'h1 << IRQ_TBL_DONE);
    master.expect_write(IRQ_STATUS, 32'h1 << IRQ_TBL_DONE);
    master.expect_write(TBL_DATA, 32'h0);
    master.expect_write(TBL_DATA + 16'h4, 32'h0);
    master.expect_write(IRQ_ENABLE, 32'h1 << IRQ_TBL_DONE);
    master.expect_write(TBL_CMD, 32'h0);
    wait_table(status);
    check(status == 0, $sformatf("root read ends with status 0x%0h", status));
    check(irq, "irq raised by a completion without an error");
    master.expect_read(TBL_DATA, 32'hA5C3_0F01);
    master.read_value(TBL_DATA + 16'h4, status);
    check(status[1:0] == 2'b10, $sformatf("root word bits 33:32 read 0x%0h", status[1:0]));
    master.expect_write(IRQ_STATUS, 32'h1 << IRQ_TBL_DONE);
    master.expect_write(IRQ_ENABLE, 32'h0);
    check(!irq, "irq low after the last clear");
  endtask

  // First access after reset, and reset in the middle of an access
  task automatic test_reset();
    logic [31:0] data;
    int unsigned edges;
    for (int pass = 0; pass < 3; pass++) begin
      $display("reset: pass %0d", pass);

      // Present a read before the pin rises
      @(negedge clk);
      rst_n = 1'b0;
      master.idle();
      axil.araddr  = (pass == 1) ? SCRATCH : ID;
      axil.arvalid = 1'b1;
      axil.rready  = 1'b1;
      wait_cycles(4);
      @(negedge clk);
      #1;
      check(!axil.arready && !axil.awready && !axil.wready, "no ready in reset");
      check(!axil.rvalid && !axil.bvalid, "no response in reset");
      rst_n = 1'b1;
      edges = 0;
      #1;
      while (!axil.arready) begin
        check(!axil.awready && !axil.wready, "no write ready before the block leaves reset");
        @(negedge clk);
        #1;
        edges++;
        check(edges < SYNC_EDGES, "read accepted within the reset release");
      end
      check(edges == SYNC_EDGES - 1, $sformatf(
            "read accepted at rising edge %0d after the pin, expected %0d", edges + 1, SYNC_EDGES));
      @(negedge clk);
      axil.arvalid = 1'b0;
      #1;
      while (!axil.rvalid) begin
        @(negedge clk);
        #1;
      end
      check(axil.rresp == RESP_OKAY && axil.rdata == ((pass == 1) ? 32'h0 : ID_VALUE), $sformatf(
            "first read returned 0x%08h", axil.rdata));
      @(negedge clk);
      axil.rready = 1'b0;

      // Leave a write in flight and reset under it
      master.expect_write(SCRATCH, 32'hC0DE_0000 | 32'(pass));
      master.expect_read(SCRATCH, 32'hC0DE_0000 | 32'(pass));
      master.expect_write(REASM_TIMEOUT, 32'h0000_4321 + 32'(pass));
      master.expect_read(REASM_TIMEOUT, 32'h0000_4321 + 32'(pass));
      @(negedge clk);
      axil.awaddr  = 16'h5000;
      axil.awvalid = 1'b1;
      axil.wdata   = 32'hFFFF_FFFF;
      axil.wstrb   = 4'hF;
      axil.wvalid  = 1'b1;
      axil.bready  = 1'b0;
      wait_cycles(3 + pass * 4);
      #2;
      rst_n = 1'b0;
      #1;
      check(!axil.bvalid && !axil.rvalid && !irq && !fab_link_up, "reset drops the responses");
      wait_cycles(3);
      master.idle();
      @(negedge clk);
      rst_n = 1'b1;
      wait_cycles(2);

      // Write in the first cycle after reset, then check the state was reset
      master.expect_write(SCRATCH, 32'h600D_0000 | 32'(pass));
      master.expect_read(SCRATCH, 32'h600D_0000 | 32'(pass));
      wait_init();
      master.expect_read(IRQ_STATUS, POST_INIT_IRQ);
      master.expect_read(SCRATCH, 32'h600D_0000 | 32'(pass));
      master.expect_read(REASM_TIMEOUT, REASM_TIMEOUT_RESET);
      master.expect_write(SCRATCH, 32'h0);
    end
  endtask

  // Route and queue words queued through the update queue with barriers, then read back
  task automatic test_seq();
    typedef struct {
      logic [5:0]  id;
      logic [19:0] addr;
      logic [63:0] data;
      logic [63:0] mask;
    } word_t;
    word_t words[$];
    logic [31:0] status;
    logic [31:0] data;
    int unsigned barriers = 0;
    int unsigned polls;
    wait_init();
    master.expect_write(IRQ_STATUS, 32'hFFFF);
    for (int w = 2; w < 16; w++) master.expect_write(TBL_DATA + 16'(4 * w), 32'h0);

    // Stage and queue every word, with a barrier after every fourth
    for (int n = 0; n < 40; n++) begin
      word_t word;
      case (n % 4)
        0:
        word = '{
            TBL_ROUTE_ROOT4 + 6'(n % 8 / 4),
            20'($urandom_range(0, 4095)),
            '0,
            64'h3_FFFF_FFFF
        };
        1:
        word = '{
            TBL_ROUTE_BANK0 + 6'($urandom_range(0, 5)),
            20'($urandom_range(0, CFG.route_node_words - 1)),
            '0,
            '1
        };
        2:
        word = '{
            TBL_ROUTE_RESULT,
            20'($urandom_range(0, CFG.route_node_words - 1)),
            '0,
            64'h7_FFFF_FFFF
        };
        default: word = '{TBL_QM_QCFG, 20'($urandom_range(0, 1000)), '0, 64'h0701_FFFF};
      endcase
      word.data = {$urandom, $urandom} & word.mask;
      foreach (words[k]) if (words[k].id == word.id && words[k].addr == word.addr) words.delete(k);
      words.push_back(word);
      master.expect_write(TBL_ID, 32'(word.id));
      master.expect_write(TBL_ADDR, 32'(word.addr));
      master.expect_write(TBL_DATA, word.data[31:0]);
      master.expect_write(TBL_DATA + 16'h4, word.data[63:32]);
      master.expect_write(SEQ_PUSH, SEQ_OP_WRITE);
      if (n % 4 == 3) begin
        master.expect_write(SEQ_PUSH, SEQ_OP_BARRIER);
        barriers++;
      end
    end
    polls = 0;
    do begin
      master.read_value(SEQ_STATUS, status);
      check(++polls < 500, "update queue drains");
    end while (status != 0);
    master.expect_read(SEQ_BARRIERS, 32'(barriers));
    master.read_value(IRQ_STATUS, data);
    check(data[IRQ_TBL_DONE], "TBL_DONE after the barriers");
    $display("seq: %0d words and %0d barriers carried out", 40, barriers);

    // Read every word back through the window
    foreach (words[k]) begin
      master.expect_write(TBL_ID, 32'(words[k].id));
      master.expect_write(TBL_ADDR, 32'(words[k].addr));
      master.expect_write(TBL_CMD, 32'h0);
      wait_table(status);
      check(status == 0, $sformatf(
            "read of table %0d word %0d ends with 0x%0h", words[k].id, words[k].addr, status));
      master.expect_read(TBL_DATA, words[k].data[31:0]);
      master.read_value(TBL_DATA + 16'h4, data);
      check(data == words[k].data[63:32], $sformatf(
            "table %0d word %0d bits 63:32 read 0x%08h, wrote 0x%08h",
            words[k].id,
            words[k].addr,
            data,
            words[k].data[63:32]
            ));
    end
    $display("seq: %0d words read back through the window", words.size());

    // A write to an identifier of the fabric scheduler that holds no table halts the queue, with
    // the owner's error rather than a missing owner
    master.expect_write(TBL_ID, 32'(TBL_FABSCHED_BASE + 1));
    master.expect_write(TBL_ADDR, 32'h5);
    master.expect_write(SEQ_PUSH, SEQ_OP_WRITE);
    master.expect_write(SEQ_PUSH, SEQ_OP_BARRIER);
    master.expect_read(SEQ_STATUS, SEQ_HALTED | 32'h1);
    master.expect_read(SEQ_ERR, 32'h8000_0000 | (32'(TBL_FABSCHED_BASE + 1) << 20) | 32'h5);
    master.expect_write(SEQ_CTRL, SEQ_RESUME);
    polls = 0;
    do begin
      master.read_value(SEQ_STATUS, status);
      check(++polls < 100, "barrier after the resume completes");
    end while (status != 0);
    master.expect_read(SEQ_BARRIERS, 32'(barriers + 1));
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = "regs";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    test_label = {"ctrl_top_", test_name};
    $display("tb_ctrl_top: test %s seed %0d", test_name, seed);
    master = new(axil);
    master.idle();
    if (test_name != "reset") apply_reset();
    case (test_name)
      "regs":  test_regs();
      "irq":   test_irq();
      "reset": test_reset();
      "seq":   test_seq();
      default: check(0, {"unknown test ", test_name});
    endcase

    // Let the receive credits of the last link-up arrive
    wait_cycles(CFG.fab_rx_fifo_cells + 20);
    check(link_rises == ((test_name == "reset") ? 3 : 1), $sformatf(
          "fab_link_up rose %0d times", link_rises));
    $display("%s: link-up seen %0d times, %0d receive credits since the last", test_name,
             link_rises, rx_credits);
    finish();
  end

  initial begin
    #20_000_000;
    check(0, "time limit");
  end

endmodule
