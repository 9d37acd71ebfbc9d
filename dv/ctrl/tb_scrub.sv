// Scrub coverage bench

module tb_scrub;

  import mzp_pkg::*;
  import ctrl_tb_pkg::*;

  // The deepest RAMs of the default build (descriptors, links, copy counts) have 65,536 words
  localparam int unsigned DEPTH = MZP_CFG_DEFAULT.num_desc;
  localparam int unsigned DATA_W = 16;
  localparam int unsigned RAM_ID = RAMID_QM_BASE;
  localparam int unsigned SCRUB_DEFAULT = 64;
  // A tick is registered at the wrapper, and its read takes the first free cycle two cycles later
  localparam int unsigned TICK_TO_REPORT = 16;
  localparam longint unsigned COVER_LIMIT = longint'(DEPTH) * SCRUB_DEFAULT + TICK_TO_REPORT;
  localparam int unsigned NUM_INIT_UNITS = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = ~clk;

  initial #1 rst_n = 1'b0;

  ctrl_axil_if axil (.clk(clk));

  logic run;
  mzp_ram_ctl_t ram_ctl;
  mzp_ram_err_t [NUM_RAM_IDS-1:0] ram_err;
  mzp_ram_err_t big_err;
  logic ctrl_init_done;
  logic big_init_done;
  mzp_csr_req_t csr_req;
  mzp_csr_rsp_t csr_rsp;
  logic irq;
  logic [NUM_TBL_OWN-1:0] tbl_req_valid;
  mzp_tbl_req_t tbl_req;
  logic [NUM_TBL_OWN-1:0] tbl_barrier_req;
  logic rvalid;
  logic [DATA_W-1:0] rdata;
  logic rerr_corr;
  logic rerr_uncorr;

  always_comb begin
    ram_err = '0;
    ram_err[RAM_ID] = big_err;
  end

  mzp_ctrl #(
      .NUM_INIT_UNITS(NUM_INIT_UNITS)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .run             (run),
      .ram_ctl         (ram_ctl),
      .ram_err         (ram_err),
      .init_done       (ctrl_init_done),
      .csr_req         (csr_req),
      .csr_rsp         (csr_rsp),
      .unit_init_done  ({big_init_done, ctrl_init_done}),
      .unit_csr_rsp    (csr_rsp),
      .unit_irq_evt    ('0),
      .irq             (irq),
      .csr_awaddr      (axil.awaddr),
      .csr_awvalid     (axil.awvalid),
      .csr_awready     (axil.awready),
      .csr_wdata       (axil.wdata),
      .csr_wstrb       (axil.wstrb),
      .csr_wvalid      (axil.wvalid),
      .csr_wready      (axil.wready),
      .csr_bresp       (axil.bresp),
      .csr_bvalid      (axil.bvalid),
      .csr_bready      (axil.bready),
      .csr_araddr      (axil.araddr),
      .csr_arvalid     (axil.arvalid),
      .csr_arready     (axil.arready),
      .csr_rdata       (axil.rdata),
      .csr_rresp       (axil.rresp),
      .csr_rvalid      (axil.rvalid),
      .csr_rready      (axil.rready),
      .tbl_req_valid   (tbl_req_valid),
      .tbl_req_ready   ('0),
      .tbl_req         (tbl_req),
      .tbl_rsp_valid   ('0),
      .tbl_rsp         ('0),
      .tbl_barrier_req (tbl_barrier_req),
      .tbl_barrier_done('0)
  );

  // The largest RAM, idle apart from scrub and injection
  mzp_ram_sp #(
      .DATA_W  (DATA_W),
      .DEPTH   (DEPTH),
      .RAM_ID  (RAM_ID),
      .READ_REG(1'b1)
  ) u_big (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (1'b0),
      .we         (1'b0),
      .addr       ('0),
      .wdata      ('0),
      .rvalid     (rvalid),
      .rdata      (rdata),
      .rerr_corr  (rerr_corr),
      .rerr_uncorr(rerr_uncorr),
      .ctl        (ram_ctl),
      .err        (big_err),
      .init_done  (big_init_done)
  );

  axil_master master;
  longint unsigned cycle = 0;
  longint unsigned run_cycle = 0;
  longint unsigned found_cycle[int unsigned];
  int unsigned reports = 0;

  // Note when the scrub reports each flipped word
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && run && run_cycle == 0) run_cycle <= cycle;
    if (rst_n && big_err.valid) begin
      check(!big_err.uncorr, "single flips are correctable");
      if (!found_cycle.exists(int'(big_err.addr))) found_cycle[int'(big_err.addr)] = cycle;
      reports <= reports + 1;
    end
    if (rst_n && rvalid) check(0, "no functional read in this bench");
  end

  task automatic inject(int unsigned addr, int unsigned bit_index);
    master.expect_write(INJ_ADDR, 32'(addr));
    master.expect_write(INJ_BIT, 32'(bit_index));
    master.expect_write(INJ_CTRL, 32'h8000_0000 | 32'(RAM_ID));
  endtask

  initial begin
    int unsigned flipped[4] = '{0, 1, DEPTH / 2, DEPTH - 1};
    logic [31:0] data;
    test_label = "ctrl_scrub_cover";
    $display("tb_scrub: %0d words, scrub period %0d at reset", DEPTH, SCRUB_DEFAULT);
    master = new(axil);
    master.idle();
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    while (!run) @(posedge clk);
    $display("scrub: initialization done at cycle %0d", cycle);
    master.expect_read(SCRUB_PERIOD, SCRUB_DEFAULT);

    // Flip one bit in the first, second, middle and last words
    foreach (flipped[n]) inject(flipped[n], n * 3);
    $display("scrub: four words flipped by cycle %0d, waiting up to %0d cycles after run", cycle,
             COVER_LIMIT);
    while (found_cycle.size() < 4 && cycle - run_cycle <= COVER_LIMIT + 1000) begin
      repeat (100_000) @(posedge clk);
      $display("scrub: cycle %0d, %0d of 4 flipped words found", cycle, found_cycle.size());
    end
    foreach (flipped[n]) begin
      check(found_cycle.exists(flipped[n]), $sformatf("word %0d scrubbed", flipped[n]));
      check(found_cycle[flipped[n]] - run_cycle <= COVER_LIMIT, $sformatf(
            "word %0d scrubbed %0d cycles after run, limit %0d",
            flipped[n],
            found_cycle[flipped[n]] - run_cycle,
            COVER_LIMIT
            ));
    end
    check(found_cycle[DEPTH-1] - run_cycle > COVER_LIMIT - 2 * SCRUB_DEFAULT - TICK_TO_REPORT,
          "the last word is reached by the last tick of the pass");
    check(reports == 4, $sformatf("%0d reports for 4 flipped words", reports));
    master.read_value(ECC_COUNT + 16'(4 * RAM_ID), data);
    check(data == 32'd4, $sformatf("ECC_COUNT of RAM %0d reads 0x%08h", RAM_ID, data));
    master.read_value(ECC_FIRST, data);
    check(data == {1'b1, 1'b0, 7'(RAM_ID), 23'd0}, $sformatf("ECC_FIRST reads 0x%08h", data));
    $display("scrub: word %0d of %0d reached %0d cycles after run (%0.1f ms at 80 MHz), limit %0d",
             DEPTH - 1, DEPTH, found_cycle[DEPTH-1] - run_cycle,
             real'(found_cycle[DEPTH-1] - run_cycle) * 12.5e-6, COVER_LIMIT);
    finish();
  end

endmodule
