// Control block unit bench

module tb_ctrl;

  import mzp_pkg::*;
  import ctrl_tb_pkg::*;

  localparam int unsigned NUM_INIT_UNITS = 2;
  localparam logic [NUM_TBL_OWN-1:0] TBL_OWNERS =
      (1 << TBL_OWN_ROUTE) | (1 << TBL_OWN_EXACT) | (1 << TBL_OWN_GFILTER) | (1 << TBL_OWN_SCHED);
  localparam logic [3:0] UNIT_BLOCK = CSR_BLK_ROUTE;
  localparam int unsigned SCRUB_DEFAULT = 64;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = ~clk;

  // Assert the reset by an edge, so that it acts before the first clock
  initial #1 rst_n = 1'b0;

  ctrl_axil_if axil (.clk(clk));

  logic run;
  mzp_ram_ctl_t ram_ctl;
  mzp_ram_err_t [NUM_RAM_IDS-1:0] ram_err = '0;
  logic init_done;
  mzp_csr_req_t csr_req;
  mzp_csr_rsp_t csr_rsp;
  logic [NUM_INIT_UNITS-1:0] unit_init_done;
  mzp_csr_rsp_t unit_csr_rsp;
  mzp_csr_rsp_t fake_rsp = '0;
  logic [NUM_IRQ-1:0] unit_irq_evt = '0;
  logic irq;
  logic [NUM_TBL_OWN-1:0] tbl_req_valid;
  logic [NUM_TBL_OWN-1:0] tbl_req_ready = '0;
  mzp_tbl_req_t tbl_req;
  logic [NUM_TBL_OWN-1:0] tbl_rsp_valid = '0;
  mzp_tbl_rsp_t [NUM_TBL_OWN-1:0] tbl_rsp = '0;
  logic [NUM_TBL_OWN-1:0] tbl_barrier_req;
  logic [NUM_TBL_OWN-1:0] tbl_barrier_done = '0;
  logic other_done = 1'b0;

  assign unit_init_done = {other_done, init_done};
  assign unit_csr_rsp   = csr_rsp | fake_rsp;

  mzp_ctrl #(
      .NUM_INIT_UNITS(NUM_INIT_UNITS),
      .TBL_OWNERS    (TBL_OWNERS)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .run             (run),
      .ram_ctl         (ram_ctl),
      .ram_err         (ram_err),
      .init_done       (init_done),
      .csr_req         (csr_req),
      .csr_rsp         (csr_rsp),
      .unit_init_done  (unit_init_done),
      .unit_csr_rsp    (unit_csr_rsp),
      .unit_irq_evt    (unit_irq_evt),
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
      .tbl_req_ready   (tbl_req_ready),
      .tbl_req         (tbl_req),
      .tbl_rsp_valid   (tbl_rsp_valid),
      .tbl_rsp         (tbl_rsp),
      .tbl_barrier_req (tbl_barrier_req),
      .tbl_barrier_done(tbl_barrier_done)
  );

  axil_master master;
  string test_name;
  longint unsigned cycle = 0;

  // Events seen at the RAM control broadcast
  int unsigned init_starts = 0;
  int unsigned scrub_ticks = 0;
  longint unsigned last_tick = 0;
  longint unsigned tick_gap = 0;
  int unsigned inj_pulses = 0;
  mzp_ram_ctl_t last_inj;
  bit run_seen = 0;

  bit all_done_q = 0;
  bit bus_valid_q = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    all_done_q <= &unit_init_done;
    bus_valid_q <= csr_req.valid;
    if (!rst_n) run_seen <= 0;
    if (rst_n) begin
      if (ram_ctl.init_start) init_starts <= init_starts + 1;
      if (ram_ctl.scrub_tick) begin
        scrub_ticks <= scrub_ticks + 1;
        tick_gap <= cycle - last_tick;
        last_tick <= cycle;
        check(run, "scrub tick only while running");
      end
      if (ram_ctl.inj_valid) begin
        inj_pulses <= inj_pulses + 1;
        last_inj   <= ram_ctl;
      end
      if (run && !run_seen) begin
        run_seen <= 1;
        check(all_done_q, "run rises only after every unit is done");
      end
      check(!run_seen || run, "run stays high");
      check(!(csr_req.valid && bus_valid_q), "register bus valid lasts one cycle");
    end
  end

  // Register bus unit model at one block
  int unsigned unit_delay = 1;
  bit unit_err = 0;
  bit unit_silent = 0;
  logic [31:0] unit_rdata = '0;
  mzp_csr_req_t unit_seen;
  int unsigned unit_requests = 0;

  always @(posedge clk) begin
    if (csr_req.valid && csr_req.addr[15:12] == UNIT_BLOCK) begin
      unit_seen <= csr_req;
      unit_requests <= unit_requests + 1;
      if (!unit_silent) begin
        fork
          begin
            automatic mzp_csr_rsp_t rsp;
            rsp.ack   = 1'b1;
            rsp.err   = unit_err;
            rsp.rdata = csr_req.we ? '0 : unit_rdata;
            repeat (unit_delay - 1) @(posedge clk);
            fake_rsp <= rsp;
            @(posedge clk);
            fake_rsp <= '0;
          end
        join_none
      end
    end
  end

  // Table owner model: one access at a time, driven between the clock edges and reset with the DUT
  typedef struct {
    int index;
    mzp_tbl_req_t req;
    bit err;
    longint unsigned cycle;
  } owner_access_t;

  typedef enum {
    OWNER_IDLE,
    OWNER_READY,
    OWNER_RSP
  } owner_state_e;

  int unsigned owner_ready_delay = 0;
  int unsigned owner_rsp_delay = 1;
  bit owner_err = 0;
  bit owner_random = 0;
  int unsigned owner_err_pct = 0;
  logic [TBL_DATA_W-1:0] owner_rdata = '0;
  mzp_tbl_req_t owner_seen;
  int owner_seen_index = -1;
  int unsigned owner_requests = 0;
  owner_access_t owner_log[$];
  owner_state_e owner_state = OWNER_IDLE;
  int owner_index = 0;
  int unsigned owner_wait = 0;
  bit owner_this_err = 0;

  // Barrier owner models, each answering after a random delay
  int unsigned barrier_max_delay = 1;
  int unsigned barrier_reqs[NUM_TBL_OWN];
  int unsigned barrier_dones[NUM_TBL_OWN];
  int unsigned barrier_wait[NUM_TBL_OWN];
  bit barrier_open[NUM_TBL_OWN];

  function automatic bit barrier_outstanding();
    for (int i = 0; i < NUM_TBL_OWN; i++) if (barrier_open[i]) return 1;
    return 0;
  endfunction

  always @(negedge clk) begin
    tbl_req_ready <= '0;
    if (!rst_n) begin
      owner_state <= OWNER_IDLE;
      tbl_rsp_valid <= '0;
      tbl_rsp <= '0;
    end else begin
      case (owner_state)
        OWNER_IDLE: begin
          tbl_rsp_valid <= '0;
          tbl_rsp <= '0;
          if (|tbl_req_valid) begin
            for (int i = 0; i < NUM_TBL_OWN; i++) if (tbl_req_valid[i]) owner_index = i;
            check(!barrier_outstanding(), "no table request while a barrier is open");
            if (owner_random) begin
              owner_wait = $urandom_range(0, 4);
              owner_rsp_delay = $urandom_range(1, 12);
              owner_this_err = ($urandom_range(0, 99) < owner_err_pct);
            end else begin
              owner_wait = owner_ready_delay;
              owner_this_err = owner_err;
            end
            owner_state <= OWNER_READY;
            if (owner_wait == 0) begin
              tbl_req_ready[owner_index] <= 1'b1;
              owner_state <= OWNER_RSP;
            end
          end
        end

        // Check the request is held, then take it
        OWNER_READY: begin
          check(tbl_req_valid[owner_index], "table request held until ready");
          owner_wait = owner_wait - 1;
          if (owner_wait == 0) begin
            tbl_req_ready[owner_index] <= 1'b1;
            owner_state <= OWNER_RSP;
          end
        end

        OWNER_RSP: begin
          if (owner_wait == 0) begin
            owner_seen = tbl_req;
            owner_seen_index = owner_index;
            owner_requests++;
            owner_log.push_back('{owner_index, tbl_req, owner_this_err, cycle});
            owner_wait = owner_rsp_delay;
          end
          owner_wait = owner_wait - 1;
          if (owner_wait == 0) begin
            tbl_rsp_valid[owner_index] <= 1'b1;
            tbl_rsp[owner_index].err <= owner_this_err;
            tbl_rsp[owner_index].rdata <= owner_rdata;
            owner_state <= OWNER_IDLE;
          end
        end

        default: owner_state <= OWNER_IDLE;
      endcase
    end
  end

  always @(negedge clk) begin
    tbl_barrier_done <= '0;
    if (rst_n && |tbl_barrier_req) owner_log.push_back('{-1, '0, 0, cycle});
    for (int i = 0; i < NUM_TBL_OWN; i++) begin
      if (!rst_n) begin
        barrier_open[i] = 0;
      end else begin
        if (tbl_barrier_req[i]) begin
          check(TBL_OWNERS[i], $sformatf("barrier request to owner %0d, which is not built", i));
          check(owner_state == OWNER_IDLE && !(|tbl_rsp_valid),
                "barrier only after the last write was answered");
          check(!barrier_open[i], "one barrier at a time per owner");
          barrier_reqs[i]++;
          barrier_open[i] = 1;
          barrier_wait[i] = $urandom_range(1, barrier_max_delay);
        end
        if (barrier_open[i]) begin
          barrier_wait[i]--;
          if (barrier_wait[i] == 0) begin
            tbl_barrier_done[i] <= 1'b1;
            barrier_dones[i]++;
            barrier_open[i] = 0;
          end
        end
      end
    end
  end

  // Helpers
  task automatic wait_cycles(int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_run();
    int unsigned cycles = 0;
    while (!run) begin
      @(posedge clk);
      if (++cycles > 1000) begin
        check(0, "initialization ends");
        return;
      end
    end
  endtask

  task automatic wait_table(output logic [31:0] status);
    int unsigned polls = 0;
    do begin
      master.read_value(TBL_STATUS, status);
      polls++;
    end while ((status & TBL_BUSY) && polls < 100);
    check(!(status & TBL_BUSY), "table access completes");
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    master.idle();
    other_done = 1'b0;
    wait_cycles(4);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Initialization holds, then opens
  task automatic test_init();
    logic [31:0] status;
    $display("init: holding one unit in initialization");
    wait_cycles(20);
    check(init_starts == 1, $sformatf("one init_start pulse, saw %0d", init_starts));
    check(init_done, "own init_done after init_start");
    check(!run, "run low while a unit initializes");
    master.expect_read(STATUS, '0);
    master.expect_read(IRQ_STATUS, '0);
    master.expect_read(ID, ID_VALUE);
    master.expect_write(SCRATCH, 32'hA5A5_0F0F);
    master.expect_read(SCRATCH, 32'hA5A5_0F0F);

    $display("init: window access to an absent owner waits");
    master.expect_write(TBL_ID, 32'(TBL_QM_QCFG));
    master.expect_write(TBL_CMD, 32'h0);
    repeat (5) master.expect_read(TBL_STATUS, TBL_BUSY);
    master.expect_write(TBL_DATA + 4, 32'h1234_5678, RESP_SLVERR);
    master.expect_read(TBL_DATA + 4, 32'h0);
    master.expect_write(TBL_ID, 32'h3, RESP_SLVERR);
    master.expect_write(TBL_CMD, 32'h1, RESP_SLVERR);
    check(scrub_ticks == 0, "no scrub tick during initialization");

    $display("init: releasing the unit");
    @(negedge clk);
    other_done = 1'b1;
    wait_run();
    check(init_starts == 1, "still one init_start pulse");
    wait_table(status);
    check(status == TBL_ERR, $sformatf("absent owner ends with ERR, status 0x%0h", status));
    check(owner_requests == 0, "no request to any owner");
    master.expect_read(STATUS, STATUS_INIT_DONE | STATUS_LINK_UP);
    master.expect_read(IRQ_STATUS, (32'h1 << IRQ_INIT_DONE) | (32'h1 << IRQ_TBL_DONE));
    master.expect_read(TBL_ID, 32'(TBL_QM_QCFG));
  endtask

  // Owner of a table identifier, from the identifier ranges of the package
  function automatic int owner_of(logic [5:0] id);
    if (id >= TBL_FABSCHED_BASE) return TBL_OWN_FABSCHED;
    if (id >= TBL_SCHED_BASE) return TBL_OWN_SCHED;
    if (id >= TBL_RESOLVE_BASE) return TBL_OWN_RESOLVE;
    if (id >= TBL_GFILTER_BASE) return TBL_OWN_GFILTER;
    if (id >= TBL_EXACT_BASE) return TBL_OWN_EXACT;
    if (id >= TBL_QM_QCFG) return TBL_OWN_QM;
    return TBL_OWN_ROUTE;
  endfunction

  // Window accesses against the owner model
  task automatic test_tbl();
    logic [31:0] data_model[16];
    logic [31:0] status;
    logic [5:0] edge_ids[12] = '{
        6'd0,
        6'd15,
        6'd16,
        6'd23,
        6'd24,
        6'd31,
        6'd32,
        6'd47,
        6'd48,
        6'd55,
        6'd56,
        6'd63
    };
    int unsigned present = 0;
    wait_run();
    for (int w = 0; w < 16; w++) data_model[w] = '0;
    for (int n = 0; n < 80; n++) begin
      automatic logic [5:0] id = (n < 12) ? edge_ids[n] : 6'($urandom);
      automatic int owner = owner_of(id);
      automatic bit has_owner = TBL_OWNERS[owner];
      automatic logic [19:0] addr = 20'($urandom);
      automatic bit do_write = $urandom_range(0, 1);
      automatic int unsigned requests = owner_requests;
      owner_ready_delay = $urandom_range(0, 4);
      owner_rsp_delay = ($urandom_range(0, 3) == 0) ? 60 : $urandom_range(1, 12);
      owner_err = ($urandom_range(0, 3) == 0);
      for (int w = 0; w < 16; w++) owner_rdata[32*w+:32] = $urandom;
      if (do_write || n < 4) begin
        for (int w = 0; w < 16; w++) begin
          data_model[w] = $urandom;
          master.expect_write(TBL_DATA + 16'(4 * w), data_model[w]);
        end
      end
      master.expect_write(TBL_ID, 32'(id));
      master.expect_write(TBL_ADDR, 32'(addr));
      master.expect_write(TBL_CMD, 32'(do_write));
      if (has_owner && owner_rsp_delay == 60) begin
        master.expect_read(TBL_STATUS, TBL_BUSY);
        master.expect_write(TBL_DATA, 32'hDEAD_BEEF, RESP_SLVERR);
        master.expect_write(TBL_ADDR, 32'h0, RESP_SLVERR);
        master.expect_write(TBL_CMD, 32'h0, RESP_SLVERR);
      end
      wait_table(status);
      if (!has_owner) begin
        check(status == TBL_ERR, $sformatf("access %0d to absent id %0d status 0x%0h", n, id, status
              ));
        check(owner_requests == requests, "absent id sends no request");
      end else begin
        present++;
        check(status == (owner_err ? TBL_ERR : 32'h0), $sformatf(
              "access %0d to id %0d status 0x%0h", n, id, status));
        check(owner_requests == requests + 1, "one request per access");
        check(owner_seen_index == owner, $sformatf(
              "access %0d to id %0d went to owner %0d", n, id, owner_seen_index));
        check(owner_seen.we == do_write && owner_seen.table_id == id && owner_seen.addr == addr,
              $sformatf("access %0d request fields", n));
        for (int w = 0; w < 16; w++) begin
          check(owner_seen.wdata[32*w+:32] == data_model[w], $sformatf("access %0d wdata", n));
        end
        if (!do_write && !owner_err) begin
          for (int w = 0; w < 16; w++) data_model[w] = owner_rdata[32*w+:32];
        end
      end
      for (int w = 0; w < 16; w++) master.expect_read(TBL_DATA + 16'(4 * w), data_model[w]);
      master.expect_read(TBL_ID, 32'(id));
      master.expect_read(TBL_ADDR, 32'(addr));
    end
    $display("tbl: 80 accesses checked, %0d to present owners", present);
  endtask

  // Error collector
  task automatic test_ecc();
    int unsigned corr_model[NUM_RAM_IDS];
    int unsigned uncorr_model[NUM_RAM_IDS];
    logic [31:0] first_model;
    bit first_valid = 0;
    logic [31:0] data;
    int unsigned events;
    int unsigned ecc_high_rams[3] = '{64, 90, 127};
    wait_run();
    for (int i = 0; i < NUM_RAM_IDS; i++) begin
      corr_model[i]   = 0;
      uncorr_model[i] = 0;
    end
    master.expect_write(IRQ_STATUS, 32'hFFFF);
    master.expect_read(ECC_FIRST, 32'h0);

    $display("ecc: random events");
    for (int c = 0; c < 3000; c++) begin
      @(negedge clk);
      for (int i = 0; i < NUM_RAM_IDS; i++) begin
        ram_err[i] = '0;
        if ($urandom_range(0, 40) == 0) begin
          ram_err[i].valid  = 1'b1;
          ram_err[i].uncorr = ($urandom_range(0, 3) == 0);
          ram_err[i].addr   = 24'(RAM_ERR_ADDR_W'($urandom));
          if (ram_err[i].uncorr) uncorr_model[i]++;
          else corr_model[i]++;
          if (!first_valid) begin
            first_valid = 1;
            first_model = {1'b1, ram_err[i].uncorr, 7'(i), ram_err[i].addr[RAM_ERR_ADDR_W-1:0]};
          end
        end
      end
    end
    @(negedge clk);
    ram_err = '0;
    wait_cycles(4);
    for (int i = 0; i < NUM_RAM_IDS; i++) begin
      master.expect_read(ECC_COUNT + 16'(4 * i), {16'(uncorr_model[i]), 16'(corr_model[i])});
    end
    master.expect_read(ECC_FIRST, first_model);
    master.expect_read(IRQ_STATUS, (32'h1 << IRQ_ECC_CORR) | (32'h1 << IRQ_ECC_UNCORR));
    check(!irq, "irq low with every source disabled");
    master.expect_write(IRQ_ENABLE, 32'h1 << IRQ_ECC_UNCORR);
    check(irq, "irq follows an enabled uncorrectable error");
    master.expect_write(IRQ_STATUS, 32'h1 << IRQ_ECC_UNCORR);
    check(!irq, "irq drops after the clear");
    master.expect_read(IRQ_STATUS, 32'h1 << IRQ_ECC_CORR);

    $display("ecc: first error latch");
    master.expect_write(ECC_FIRST, 32'h7FFF_FFFF);
    master.expect_read(ECC_FIRST, first_model);
    master.expect_write(ECC_FIRST, 32'h8000_0000);
    master.expect_read(ECC_FIRST, 32'h0);
    @(negedge clk);
    ram_err[40] = '{valid: 1'b1, uncorr: 1'b0, addr: 24'h00BEEF};
    ram_err[17] = '{valid: 1'b1, uncorr: 1'b1, addr: 24'h123456};
    @(negedge clk);
    ram_err = '0;
    ram_err[3] = '{valid: 1'b1, uncorr: 1'b0, addr: 24'h000001};
    @(negedge clk);
    ram_err = '0;
    corr_model[40]++;
    uncorr_model[17]++;
    corr_model[3]++;
    wait_cycles(3);
    master.expect_read(ECC_FIRST, {1'b1, 1'b1, 7'd17, 23'h123456});

    $display("ecc: first error above identifier 63");
    master.expect_write(ECC_FIRST, 32'h8000_0000);
    @(negedge clk);
    ram_err[127] = '{valid: 1'b1, uncorr: 1'b1, addr: 24'h7FFFFF};
    ram_err[90]  = '{valid: 1'b1, uncorr: 1'b0, addr: 24'h654321};
    @(negedge clk);
    ram_err = '0;
    ram_err[64] = '{valid: 1'b1, uncorr: 1'b1, addr: 24'h000002};
    @(negedge clk);
    ram_err = '0;
    uncorr_model[127]++;
    corr_model[90]++;
    uncorr_model[64]++;
    wait_cycles(4);
    master.expect_read(ECC_FIRST, {1'b1, 1'b0, 7'd90, 23'h654321});
    foreach (ecc_high_rams[i]) begin
      master.expect_read(ECC_COUNT + 16'(4 * ecc_high_rams[i]), {
                         16'(uncorr_model[ecc_high_rams[i]]), 16'(corr_model[ecc_high_rams[i]])});
    end
    master.expect_write(ECC_FIRST, 32'h8000_0000);
    wait_cycles(4);
    master.expect_read(ECC_FIRST, 32'h0);
    @(negedge clk);
    ram_err[17] = '{valid: 1'b1, uncorr: 1'b1, addr: 24'h123456};
    @(negedge clk);
    ram_err = '0;
    uncorr_model[17]++;
    wait_cycles(4);
    master.expect_read(ECC_FIRST, {1'b1, 1'b1, 7'd17, 23'h123456});

    $display("ecc: clearing one RAM and all RAMs");
    master.expect_write(ECC_CLEAR, 32'h100 | 32'd17);
    uncorr_model[17] = 0;
    corr_model[17]   = 0;
    master.expect_write(ECC_CLEAR, 32'h100 | 32'd127);
    uncorr_model[127] = 0;
    corr_model[127]   = 0;
    for (int i = 0; i < NUM_RAM_IDS; i++) begin
      master.expect_read(ECC_COUNT + 16'(4 * i), {16'(uncorr_model[i]), 16'(corr_model[i])});
    end
    master.expect_write(ECC_CLEAR, 32'h200);
    for (int i = 0; i < NUM_RAM_IDS; i++) begin
      master.expect_read(ECC_COUNT + 16'(4 * i), 32'h0);
    end
    master.expect_write(ECC_CLEAR, 32'd17);
    master.expect_read(ECC_FIRST, {1'b1, 1'b1, 7'd17, 23'h123456});

    $display("ecc: clear under continuous events");
    events = 0;
    fork
      begin
        wait_cycles(10);
        master.expect_write(ECC_CLEAR, 32'h100 | 32'd9);
      end
      begin
        for (int c = 0; c < 60; c++) begin
          @(negedge clk);
          ram_err[9] = '{valid: 1'b1, uncorr: 1'b0, addr: 24'h0};
        end
        @(negedge clk);
        ram_err = '0;
      end
    join
    wait_cycles(70);
    master.read_value(ECC_COUNT + 16'(4 * 9), data);
    check(data[15:0] > 0 && data[15:0] < 60 && data[31:16] == 0, $sformatf(
          "count after clear under events is %0d", data[15:0]));

    $display("ecc: saturation");
    master.expect_write(ECC_CLEAR, 32'h200);
    @(negedge clk);
    for (int c = 0; c < 65540; c++) begin
      ram_err[5] = '{valid: 1'b1, uncorr: 1'b0, addr: 24'h0};
      ram_err[6] = '{valid: 1'b1, uncorr: 1'b1, addr: 24'h0};
      ram_err[7] = '{valid: (c < 65534), uncorr: 1'b0, addr: 24'h0};
      @(negedge clk);
    end
    ram_err = '0;
    wait_cycles(4);
    master.expect_read(ECC_COUNT + 16'(4 * 5), 32'h0000_FFFF);
    master.expect_read(ECC_COUNT + 16'(4 * 6), 32'hFFFF_0000);
    master.expect_read(ECC_COUNT + 16'(4 * 7), 32'h0000_FFFE);
  endtask

  // Register bus to other units
  task automatic test_bus();
    logic [31:0] data;
    logic [ 1:0] resp;
    logic [15:0] addr;
    wait_run();
    for (int n = 0; n < 60; n++) begin
      automatic bit do_write = $urandom_range(0, 1);
      automatic logic [31:0] wdata = $urandom;
      automatic int unsigned count_earlier = unit_requests;
      addr = {UNIT_BLOCK, 12'($urandom) & 12'hFFC};
      unit_delay = (n < 2) ? (n == 0 ? 1 : BUS_TIMEOUT) : $urandom_range(1, BUS_TIMEOUT);
      unit_err = ($urandom_range(0, 4) == 0);
      unit_silent = ($urandom_range(0, 5) == 0);
      unit_rdata = $urandom;
      if (do_write) begin
        master.write(addr, wdata, resp);
      end else begin
        master.read(addr, data, resp);
      end
      check(unit_requests == count_earlier + 1, "one request per access");
      check(
          unit_seen.addr == addr && unit_seen.we == do_write &&
                (!do_write || unit_seen.wdata == wdata),
          $sformatf("bus request %0d fields", n));
      check(resp == ((unit_err || unit_silent) ? RESP_SLVERR : RESP_OKAY), $sformatf(
            "bus access %0d delay %0d err %0d silent %0d resp %0d",
            n,
            unit_delay,
            unit_err,
            unit_silent,
            resp
            ));
      if (!do_write) begin
        check(data == ((unit_err || unit_silent) ? 32'h0 : unit_rdata), $sformatf(
              "bus read %0d data 0x%08h", n, data));
      end
    end
    unit_silent = 0;
    unit_err = 0;
    $display("bus: 60 accesses to another block checked");

    // Unit interrupt events
    master.expect_write(IRQ_STATUS, 32'hFFFF);
    @(negedge clk);
    unit_irq_evt = 16'h8421;
    @(negedge clk);
    unit_irq_evt = '0;
    master.expect_read(IRQ_STATUS, 32'h8421);
    master.expect_write(IRQ_ENABLE, 32'h0020);
    check(irq, "irq with bit 5 enabled");
    master.expect_write(IRQ_STATUS, 32'h0001);
    check(irq, "irq still pending");
    master.expect_write(IRQ_STATUS, 32'h0020);
    check(!irq, "irq cleared");
    master.expect_read(IRQ_STATUS, 32'h8400);

    // An event in the cycle of the clear request keeps its bit set
    fork
      begin
        @(negedge clk);
        while (!(csr_req.valid && csr_req.we && csr_req.addr == IRQ_STATUS)) @(negedge clk);
        unit_irq_evt = 16'h0400;
        @(negedge clk);
        unit_irq_evt = '0;
      end
      master.expect_write(IRQ_STATUS, 32'h8400);
    join
    master.expect_read(IRQ_STATUS, 32'h0400);
    $display("bus: unit interrupt events checked");
  endtask

  // Scrub ticks and injection
  task automatic test_scrub();
    int unsigned ticks;
    wait_run();
    master.expect_read(SCRUB_PERIOD, 32'(SCRUB_DEFAULT));
    wait_cycles(3 * SCRUB_DEFAULT);
    check(scrub_ticks >= 2, $sformatf("default period ticks, saw %0d", scrub_ticks));
    check(tick_gap == SCRUB_DEFAULT, $sformatf("default tick gap %0d", tick_gap));
    master.expect_write(SCRUB_PERIOD, 32'd7);
    wait_cycles(50);
    check(tick_gap == 7, $sformatf("tick gap %0d with period 7", tick_gap));
    master.expect_write(SCRUB_PERIOD, 32'd1);
    wait_cycles(10);
    check(tick_gap == 1, $sformatf("tick gap %0d with period 1", tick_gap));
    master.expect_write(SCRUB_PERIOD, 32'd0);
    wait_cycles(3);
    ticks = scrub_ticks;
    wait_cycles(2000);
    check(scrub_ticks == ticks, "no tick with period zero");
    $display("scrub: periods checked");

    master.expect_write(INJ_ADDR, 32'h00AB_CDEF);
    master.expect_write(INJ_BIT, 32'h0155_02AA);
    master.expect_write(INJ_CTRL, 32'h0000_012A);
    check(inj_pulses == 0, "no injection count_earlier GO");
    master.expect_write(INJ_CTRL, 32'h8000_0033);
    wait_cycles(3);
    check(inj_pulses == 1, $sformatf("one injection pulse, saw %0d", inj_pulses));
    check(
        last_inj.inj_ram == 8'h33 && !last_inj.inj_two && last_inj.inj_addr == 24'hABCDEF &&
              last_inj.inj_bit0 == 10'h2AA && last_inj.inj_bit1 == 10'h155,
        "injection fields");
    master.expect_read(INJ_CTRL, 32'h0000_0033);
    master.expect_write(INJ_CTRL, 32'h8000_0107);
    wait_cycles(3);
    check(inj_pulses == 2 && last_inj.inj_two && last_inj.inj_ram == 8'h07, "second injection");
    $display("scrub: injection checked");
  endtask

  // Sequencer model: commands and window accesses in the order the owners must see them
  typedef enum {
    ITEM_WRITE,
    ITEM_BARRIER,
    ITEM_WINDOW
  } seq_kind_e;

  typedef struct {
    seq_kind_e kind;
    logic [5:0] id;
    logic [19:0] addr;
    logic [TBL_DATA_W-1:0] data;
    bit we;
  } seq_item_t;

  seq_item_t seq_expected[$];
  logic [31:0] stage_data[16];
  int unsigned seq_barriers = 0;

  function automatic bit built(logic [5:0] id);
    return TBL_OWNERS[owner_of(id)];
  endfunction

  function automatic logic [5:0] random_present_id();
    logic [5:0] id;
    do id = 6'($urandom); while (!built(id));
    if ($urandom_range(0, 5) == 0) id = TBL_GFILTER_SWAP;
    return id;
  endfunction

  function automatic logic [TBL_DATA_W-1:0] staged();
    logic [TBL_DATA_W-1:0] word;
    for (int w = 0; w < 16; w++) word[32*w+:32] = stage_data[w];
    return word;
  endfunction

  // Fill the window registers for the next command
  task automatic stage(logic [5:0] id, logic [19:0] addr);
    int unsigned words = $urandom_range(0, 16);
    master.expect_write(TBL_ID, 32'(id));
    master.expect_write(TBL_ADDR, 32'(addr));
    for (int n = 0; n < words; n++) begin
      automatic int w = $urandom_range(0, 15);
      stage_data[w] = $urandom;
      master.expect_write(TBL_DATA + 16'(4 * w), stage_data[w]);
    end
  endtask

  // Push a command, waiting for room when the queue is full
  task automatic push(logic [31:0] op, logic [5:0] id, logic [19:0] addr);
    logic [1:0] resp;
    logic [31:0] status;
    int unsigned tries = 0;
    forever begin
      master.write(SEQ_PUSH, op, resp);
      if (resp == RESP_OKAY) break;
      master.read_value(SEQ_STATUS, status);
      check(status & SEQ_OVERFLOW, "a refused push sets OVERFLOW");
      master.expect_write(SEQ_STATUS, SEQ_OVERFLOW);
      check(++tries < 200, "queue makes room");
    end
    seq_expected.push_back('{op == SEQ_OP_BARRIER ? ITEM_BARRIER : ITEM_WRITE, id, addr, staged(),
                           1'b1});
    if (op == SEQ_OP_BARRIER) seq_barriers++;
  endtask

  task automatic wait_queue_empty();
    logic [31:0] status;
    int unsigned polls = 0;
    do begin
      master.read_value(SEQ_STATUS, status);
      check(++polls < 2000, "queue drains");
    end while ((status & SEQ_COUNT_MASK) != 0 || (status & SEQ_HALTED));
  endtask

  // Compare what the owners saw with the model, in order
  task automatic compare_log(string what);
    check(owner_log.size() == seq_expected.size(), $sformatf(
          "%s: owners saw %0d accesses and barriers, expected %0d",
          what,
          owner_log.size(),
          seq_expected.size()
          ));
    foreach (seq_expected[n]) begin
      automatic seq_item_t item = seq_expected[n];
      automatic owner_access_t seen = owner_log[n];
      if (item.kind == ITEM_BARRIER) begin
        check(seen.index == -1, $sformatf("%s: item %0d is a barrier", what, n));
      end else begin
        check(seen.index == owner_of(item.id), $sformatf(
              "%s: item %0d went to owner %0d, expected %0d", what, n, seen.index, owner_of(item.id)
              ));
        check(seen.req.table_id == item.id && seen.req.addr == item.addr && seen.req.we == item.we,
              $sformatf("%s: item %0d fields", what, n));
        if (item.we) begin
          check(seen.req.wdata == item.data, $sformatf("%s: item %0d data", what, n));
        end
      end
    end
    $display("%s: %0d accesses and barriers in order", what, seq_expected.size());
  endtask

  // Queued writes, barriers and swaps under owners of random latency, with window reads between
  task automatic test_seq();
    logic [31:0] data;
    int unsigned windows = 0;
    wait_run();
    owner_random = 1;
    barrier_max_delay = 60;
    for (int w = 0; w < 16; w++) stage_data[w] = '0;
    master.expect_write(IRQ_STATUS, 32'hFFFF);
    for (int n = 0; n < 150; n++) begin
      automatic logic [ 5:0] id = random_present_id();
      automatic logic [19:0] addr = 20'($urandom);
      if ($urandom_range(0, 9) == 0) begin
        logic [31:0] status;
        for (int w = 0; w < 16; w++) owner_rdata[32*w+:32] = $urandom;
        master.expect_write(TBL_ID, 32'(id));
        master.expect_write(TBL_ADDR, 32'(addr));
        master.expect_write(TBL_CMD, 32'h0);
        seq_expected.push_back('{ITEM_WINDOW, id, addr, '0, 1'b0});
        wait_table(status);
        check(status == 0, "window read behind queued commands succeeds");
        for (int w = 0; w < 16; w++) stage_data[w] = owner_rdata[32*w+:32];
        windows++;
      end else if ($urandom_range(0, 4) == 0) begin
        push(SEQ_OP_BARRIER, '0, '0);
      end else begin
        stage(id, addr);
        push(SEQ_OP_WRITE, id, addr);
      end
    end
    wait_queue_empty();
    compare_log("seq");
    master.expect_read(SEQ_BARRIERS, seq_barriers);
    for (int i = 0; i < NUM_TBL_OWN; i++) begin
      check(barrier_reqs[i] == (TBL_OWNERS[i] ? seq_barriers : 0), $sformatf(
            "owner %0d saw %0d barriers, expected %0d", i, barrier_reqs[i], seq_barriers));
      check(barrier_dones[i] == barrier_reqs[i], "every barrier answered");
    end
    master.read_value(IRQ_STATUS, data);
    check(data[IRQ_TBL_DONE], "TBL_DONE after barriers");
    master.expect_read(SEQ_STATUS, 32'h0);
    $display("seq: %0d barriers and %0d window reads checked", seq_barriers, windows);
  endtask

  // Owner errors and absent owners halt the queue until RESUME or FLUSH
  task automatic test_seq_err();
    logic [31:0] status;
    int unsigned halts = 0;
    int unsigned flushes = 0;
    int unsigned executed;
    wait_run();
    owner_random = 1;
    owner_err_pct = 12;
    barrier_max_delay = 20;
    for (int w = 0; w < 16; w++) stage_data[w] = '0;
    for (int n = 0; n < 160; n++) begin
      automatic logic [ 5:0] id = ($urandom_range(0, 9) == 0) ? 6'($urandom) : random_present_id();
      automatic logic [19:0] addr = 20'($urandom);
      if ($urandom_range(0, 5) == 0) begin
        push(SEQ_OP_BARRIER, '0, '0);
      end else begin
        stage(id, addr);
        push(SEQ_OP_WRITE, id, addr);
      end
      master.read_value(SEQ_STATUS, status);
      if (status & SEQ_HALTED) begin
        logic [31:0] err;
        halts++;

        // Find the command that failed, the first executed one past the log
        executed = 0;
        foreach (owner_log[k]) executed++;
        master.read_value(SEQ_ERR, err);
        check(err[31], "SEQ_ERR valid while halted");
        if (err[30]) begin
          // No owner: the command never reached the bus and is the next one in the model
          check(!built(seq_expected[executed].id) && seq_expected[executed].kind == ITEM_WRITE,
                "halt without an owner names an absent table");
          check(err[25:20] == seq_expected[executed].id && err[19:0] == seq_expected[executed].addr,
                "SEQ_ERR names the command without an owner");
          seq_expected.delete(executed);
        end else begin
          check(owner_log[executed-1].err, "halt follows an owner error");
          check(
              err[25:20] == owner_log[executed-1].req.table_id &&
                err[19:0] == owner_log[executed-1].req.addr,
              "SEQ_ERR names the failed write");
        end
        check((status & SEQ_COUNT_MASK) == 32'(seq_expected.size() - executed), $sformatf(
              "halted queue holds %0d, model %0d",
              status & SEQ_COUNT_MASK,
              seq_expected.size() - executed
              ));
        if ($urandom_range(0, 2) == 0) begin
          master.expect_write(SEQ_CTRL, SEQ_FLUSH);
          while (seq_expected.size() > executed) begin
            if (seq_expected[$].kind == ITEM_BARRIER) seq_barriers--;
            void'(seq_expected.pop_back());
          end
          flushes++;
        end else begin
          master.expect_write(SEQ_CTRL, SEQ_RESUME);
        end
        master.read_value(SEQ_ERR, err);
        check(!err[31], "SEQ_ERR cleared by RESUME or FLUSH");
      end
    end
    owner_err_pct = 0;
    do begin
      master.read_value(SEQ_STATUS, status);
      if (status & SEQ_HALTED) begin
        master.expect_write(SEQ_CTRL, SEQ_FLUSH);
        halts++;
      end
    end while (status != 0);
    executed = owner_log.size();
    while (seq_expected.size() > executed) void'(seq_expected.pop_back());
    compare_log("seq_err");
    check(halts > 5 && flushes > 0, $sformatf("%0d halts, %0d flushes", halts, flushes));
    $display("seq_err: %0d halts, %0d flushes", halts, flushes);
  endtask

  // A full queue refuses the push and sets OVERFLOW
  task automatic test_seq_full();
    logic [31:0] status;
    wait_run();
    owner_ready_delay = 400;
    for (int w = 0; w < 16; w++) stage_data[w] = $urandom;
    for (int w = 0; w < 16; w++) master.expect_write(TBL_DATA + 16'(4 * w), stage_data[w]);
    for (int n = 0; n < SEQ_DEPTH; n++) begin
      master.expect_write(TBL_ID, 32'(TBL_ROUTE_BANK0));
      master.expect_write(TBL_ADDR, 32'(n));
      master.expect_write(SEQ_PUSH, SEQ_OP_WRITE);
      seq_expected.push_back('{ITEM_WRITE, TBL_ROUTE_BANK0, 20'(n), staged(), 1'b1});
    end
    master.expect_read(SEQ_STATUS, SEQ_FULL | SEQ_DEPTH);
    master.expect_write(SEQ_PUSH, SEQ_OP_BARRIER, RESP_SLVERR);
    master.expect_write(SEQ_PUSH, 32'h3, RESP_SLVERR);
    master.expect_read(SEQ_STATUS, SEQ_OVERFLOW | SEQ_FULL | SEQ_DEPTH);
    master.expect_write(SEQ_STATUS, SEQ_OVERFLOW);
    master.expect_read(SEQ_STATUS, SEQ_FULL | SEQ_DEPTH);
    owner_ready_delay = 1;
    wait_queue_empty();
    master.expect_write(SEQ_PUSH, 32'h2, RESP_SLVERR);
    master.expect_read(SEQ_STATUS, 32'h0);
    compare_log("seq_full");
  endtask

  // Reset with commands queued and a barrier open, then an access in the first cycle after it
  task automatic test_seq_reset();
    logic [31:0] status;
    for (int pass = 0; pass < 3; pass++) begin
      wait_run();
      owner_random = 1;
      barrier_max_delay = 200;
      owner_log.delete();
      seq_expected.delete();
      for (int w = 0; w < 16; w++) stage_data[w] = '0;
      for (int n = 0; n < 5; n++) begin
        stage(random_present_id(), 20'($urandom));
        push(pass == 1 && n == 0 ? SEQ_OP_BARRIER : SEQ_OP_WRITE, random_present_id(), '0);
      end
      master.read_value(SEQ_STATUS, status);
      check((status & SEQ_COUNT_MASK) != 0, "commands queued before the reset");
      wait_cycles($urandom_range(0, 30));

      // Reset, and present a status read that is taken in the first cycle after it
      @(negedge clk);
      rst_n = 1'b0;
      other_done = 1'b0;
      master.idle();
      axil.araddr  = SEQ_STATUS;
      axil.arvalid = 1'b1;
      axil.rready  = 1'b1;
      wait_cycles(3);
      @(negedge clk);
      rst_n = 1'b1;
      #1;
      check(axil.arready, "status read taken in the first cycle after reset");
      @(negedge clk);
      axil.arvalid = 1'b0;
      while (!axil.rvalid) @(negedge clk);
      check(axil.rresp == RESP_OKAY && axil.rdata == 0, $sformatf(
            "queue empty after reset, status 0x%08h", axil.rdata));
      @(negedge clk);
      axil.rready = 1'b0;

      // Queue a command before initialization ends; it waits and then runs alone
      owner_log.delete();
      seq_expected.delete();
      for (int w = 0; w < 16; w++) stage_data[w] = '0;
      stage(TBL_ROUTE_RESULT, 20'(pass));
      push(SEQ_OP_WRITE, TBL_ROUTE_RESULT, 20'(pass));
      push(SEQ_OP_BARRIER, '0, '0);
      master.expect_read(SEQ_STATUS, 32'h2);
      check(!run && owner_log.size() == 0, "no command before initialization ends");
      @(negedge clk);
      other_done = 1'b1;
      wait_queue_empty();
      compare_log($sformatf("seq_reset pass %0d", pass));
      master.expect_read(SEQ_BARRIERS, 32'h1);
    end
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = "tbl";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    test_label = {"ctrl_", test_name};
    $display("tb_ctrl: test %s seed %0d", test_name, seed);
    master = new(axil);
    master.idle();
    reset_dut();
    case (test_name)
      "init":  test_init();
      "tbl": begin
        other_done = 1'b1;
        test_tbl();
      end
      "ecc": begin
        other_done = 1'b1;
        test_ecc();
      end
      "bus": begin
        other_done = 1'b1;
        test_bus();
      end
      "scrub": begin
        other_done = 1'b1;
        test_scrub();
      end
      "seq": begin
        other_done = 1'b1;
        test_seq();
      end
      "seq_err": begin
        other_done = 1'b1;
        test_seq_err();
      end
      "seq_full": begin
        other_done = 1'b1;
        test_seq_full();
      end
      "seq_reset": begin
        other_done = 1'b1;
        test_seq_reset();
      end
      default: check(0, {"unknown test ", test_name});
    endcase
    finish();
  end

  initial begin
    #50_000_000;
    check(0, "time limit");
  end

endmodule
