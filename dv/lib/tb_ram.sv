// RAM wrapper test against an array model

module tb_ram_check #(
    parameter string NAME = "ram",
    parameter bit TWO_PORT = 1'b0,
    parameter int unsigned DATA_W = 16,
    parameter int unsigned DEPTH = 64,
    parameter int unsigned RAM_ID = 3,
    parameter bit READ_REG = 1'b0
) (
    input  logic clk,
    input  logic rst_n,
    output logic done,
    output int   failures
);

  import mzp_pkg::*;

  localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned CODE_W = DATA_W + mzp_ecc_bits(DATA_W);
  // Read data, and the error report one cycle after it
  localparam int READ_LATENCY = 1 + int'(READ_REG);
  localparam int REPORT_CYCLES = READ_LATENCY + 1;
  // An injection is registered, reads the word, waits for its codeword and writes it back
  localparam int INJECT_CYCLES = 4 + READ_LATENCY;

  // Stimulus of one cycle
  logic sp_req;
  logic sp_we;
  logic [AW-1:0] sp_addr;
  logic wr_en;
  logic [AW-1:0] wr_addr;
  logic [DATA_W-1:0] wr_data;
  logic rd_en;
  logic [AW-1:0] rd_addr;
  mzp_ram_ctl_t ctl;

  logic rvalid;
  logic [DATA_W-1:0] rdata;
  logic rerr_corr;
  logic rerr_uncorr;
  mzp_ram_err_t err;
  logic init_done;

  generate
    if (TWO_PORT) begin : g_tp
      mzp_ram_tp #(
          .DATA_W  (DATA_W),
          .DEPTH   (DEPTH),
          .RAM_ID  (RAM_ID),
          .READ_REG(READ_REG)
      ) u_dut (
          .clk        (clk),
          .rst_n      (rst_n),
          .wr_en      (wr_en),
          .wr_addr    (wr_addr),
          .wr_data    (wr_data),
          .rd_en      (rd_en),
          .rd_addr    (rd_addr),
          .rvalid     (rvalid),
          .rdata      (rdata),
          .rerr_corr  (rerr_corr),
          .rerr_uncorr(rerr_uncorr),
          .ctl        (ctl),
          .err        (err),
          .init_done  (init_done)
      );
    end else begin : g_sp
      assign sp_req  = wr_en || rd_en;
      assign sp_we   = wr_en;
      assign sp_addr = wr_en ? wr_addr : rd_addr;
      mzp_ram_sp #(
          .DATA_W  (DATA_W),
          .DEPTH   (DEPTH),
          .RAM_ID  (RAM_ID),
          .READ_REG(READ_REG)
      ) u_dut (
          .clk        (clk),
          .rst_n      (rst_n),
          .req        (sp_req),
          .we         (sp_we),
          .addr       (sp_addr),
          .wdata      (wr_data),
          .rvalid     (rvalid),
          .rdata      (rdata),
          .rerr_corr  (rerr_corr),
          .rerr_uncorr(rerr_uncorr),
          .ctl        (ctl),
          .err        (err),
          .init_done  (init_done)
      );
    end
  endgenerate

  // Array model and read expectations
  logic [DATA_W-1:0] model[DEPTH];
  bit tainted[DEPTH];
  int unsigned scrub_reads;
  int unsigned err_corr_events;
  int unsigned err_uncorr_events;
  logic [23:0] last_err_addr;

  typedef struct {
    logic [AW-1:0] addr;
    logic [DATA_W-1:0] data;
    bit expect_corr;
    bit expect_uncorr;
    bit allow_corr;
  } expect_t;

  // Reads on their way through the wrapper, oldest first
  bit in_flight[$];
  expect_t in_flight_expect[$];
  bit want_corr;
  bit want_uncorr;
  bit may_corr;

  task automatic fail(input string what);
    failures++;
    if (failures <= 10) $display("  %s: %s", NAME, what);
  endtask

  // Count error events
  always @(negedge clk) begin
    if (rst_n && err.valid) begin
      if (err.uncorr) err_uncorr_events++;
      else err_corr_events++;
      last_err_addr = err.addr;
    end
  end

  // Drive one cycle, then check the read that is due after it
  task automatic step();
    expect_t e;
    bit do_read;
    do_read = rd_en;
    e = '{default: '0};
    if (do_read) begin
      e.addr = rd_addr;
      e.data = model[rd_addr];
      // A two-port read of the word written in the same cycle returns the new word
      if (TWO_PORT && wr_en && wr_addr == rd_addr) e.data = wr_data;
      e.expect_corr = want_corr;
      e.expect_uncorr = want_uncorr;
      e.allow_corr = may_corr || tainted[rd_addr];
    end
    if (wr_en) model[wr_addr] = wr_data;
    if (ctl.scrub_tick) scrub_reads++;
    in_flight.push_back(do_read);
    in_flight_expect.push_back(e);
    @(negedge clk);
    do_read = in_flight.pop_front();
    e = in_flight_expect.pop_front();
    if (rvalid != do_read) fail($sformatf("rvalid %0d, want %0d", rvalid, do_read));
    if (do_read && rvalid) begin
      if (!e.expect_uncorr && rdata != e.data) begin
        fail($sformatf("read of %0d gave %h, want %h", e.addr, rdata, e.data));
      end
      if (rerr_uncorr != e.expect_uncorr) begin
        fail($sformatf("read of %0d uncorr %0d, want %0d", e.addr, rerr_uncorr, e.expect_uncorr));
      end
      if (e.expect_corr && !rerr_corr) fail($sformatf("read of %0d not flagged corrected", e.addr));
      if (!e.expect_corr && !e.allow_corr && rerr_corr) begin
        fail($sformatf("read of %0d flagged corrected", e.addr));
      end
    end
    wr_en = 1'b0;
    rd_en = 1'b0;
    ctl = '0;
    want_corr = 1'b0;
    want_uncorr = 1'b0;
    may_corr = 1'b0;
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) step();
  endtask

  task automatic write(input int addr, input logic [DATA_W-1:0] data);
    wr_en   = 1'b1;
    wr_addr = AW'(addr);
    wr_data = data;
    step();
  endtask

  task automatic read(input int addr, input bit corr = 0, input bit uncorr = 0);
    rd_en = 1'b1;
    rd_addr = AW'(addr);
    want_corr = corr;
    want_uncorr = uncorr;
    step();
  endtask

  function automatic logic [DATA_W-1:0] random_word();
    logic [DATA_W+31:0] word;
    for (int b = 0; b < DATA_W; b += 32) word[b+:32] = $urandom;
    return word[DATA_W-1:0];
  endfunction

  task automatic inject(input int addr, input int bit0, input int bit1, input bit two);
    ctl.inj_valid = 1'b1;
    ctl.inj_ram   = 8'(RAM_ID);
    ctl.inj_addr  = 24'(addr);
    ctl.inj_bit0  = 10'(bit0);
    ctl.inj_bit1  = 10'(bit1);
    ctl.inj_two   = two;
  endtask

  // Random traffic with reads checked against the model
  task automatic traffic(input int cycles, input int inject_percent);
    int unsigned roll;
    int addr;
    int quiet;
    quiet = 0;
    for (int c = 0; c < cycles; c++) begin
      quiet++;
      roll = $urandom_range(99);
      if (TWO_PORT) begin
        wr_en = ($urandom_range(99) < 45);
        rd_en = ($urandom_range(99) < 45);
      end else begin
        wr_en = (roll < 35);
        rd_en = (roll >= 35 && roll < 70);
      end
      // Leave injected words alone so that each injection stays visible
      do wr_addr = AW'($urandom_range(DEPTH - 1)); while (tainted[wr_addr]);
      wr_data = random_word();
      rd_addr = ($urandom_range(3) == 0) ? wr_addr : AW'($urandom_range(DEPTH - 1));
      // A new command replaces an unfinished injection, so keep them apart
      if (quiet > 64 && $urandom_range(99) < inject_percent) begin
        addr  = $urandom_range(DEPTH - 1);
        quiet = 0;
        if (!tainted[addr]) begin
          tainted[addr] = 1'b1;
          inject(addr, $urandom_range(CODE_W - 1), 0, 1'b0);
        end
      end
      step();
    end
  endtask

  initial begin
    int unsigned events;
    int addr;
    done = 1'b0;
    failures = 0;
    wr_en = 1'b0;
    rd_en = 1'b0;
    wr_addr = '0;
    rd_addr = '0;
    wr_data = '0;
    ctl = '0;
    want_corr = 1'b0;
    want_uncorr = 1'b0;
    may_corr = 1'b0;
    scrub_reads = 0;
    err_corr_events = 0;
    err_uncorr_events = 0;
    for (int i = 1; i < READ_LATENCY; i++) begin
      in_flight.push_back(1'b0);
      in_flight_expect.push_back('{default: '0});
    end
    wait (rst_n);
    @(negedge clk);

    // Initialization
    $display("%s: %0d x %0d, read latency %0d, initialization", NAME, DEPTH, DATA_W, READ_LATENCY);
    if (init_done) fail("init_done high out of reset");
    ctl.init_start = 1'b1;
    step();
    if (init_done) fail("init_done high after init_start");
    while (!init_done) @(negedge clk);
    foreach (model[i]) model[i] = '0;
    for (int i = 0; i < DEPTH; i++) read(i);
    idle(REPORT_CYCLES);
    if (err_corr_events + err_uncorr_events != 0) fail("errors after initialization");

    // Traffic
    $display("%s: random traffic", NAME);
    traffic(4000, 0);
    idle(4);
    if (err_corr_events + err_uncorr_events != 0) fail("errors in clean traffic");

    // Every single-bit injection
    $display("%s: single-bit injection on each of %0d codeword bits", NAME, CODE_W);
    for (int b = 0; b < CODE_W; b++) begin
      addr = $urandom_range(DEPTH - 1);
      inject(addr, b, 0, 1'b0);
      idle(INJECT_CYCLES);
      events = err_corr_events;
      read(addr, 1, 0);
      idle(REPORT_CYCLES);
      if (err_corr_events != events + 1 || last_err_addr != 24'(addr)) begin
        fail($sformatf("single flip of bit %0d at %0d not counted", b, addr));
      end
      write(addr, random_word());
    end

    // Every double-bit injection
    $display("%s: double-bit injection on each of %0d bit pairs", NAME, CODE_W * (CODE_W - 1) / 2);
    for (int b0 = 0; b0 < CODE_W; b0++) begin
      for (int b1 = b0 + 1; b1 < CODE_W; b1++) begin
        addr = $urandom_range(DEPTH - 1);
        inject(addr, b0, b1, 1'b1);
        idle(INJECT_CYCLES);
        events = err_uncorr_events;
        read(addr, 0, 1);
        idle(REPORT_CYCLES);
        if (err_uncorr_events != events + 1 || last_err_addr != 24'(addr)) begin
          fail($sformatf("double flip of bits %0d,%0d at %0d not counted", b0, b1, addr));
        end
        write(addr, random_word());
      end
    end

    // Injection for another RAM is ignored
    addr = $urandom_range(DEPTH - 1);
    ctl.inj_valid = 1'b1;
    ctl.inj_ram = 8'(RAM_ID + 1);
    ctl.inj_addr = 24'(addr);
    step();
    idle(INJECT_CYCLES);
    read(addr);

    // A bit index past the codeword flips nothing, and a second index in range still flips
    $display("%s: injection with bit indexes past the codeword", NAME);
    events = err_corr_events + err_uncorr_events;
    addr   = $urandom_range(DEPTH - 1);
    inject(addr, CODE_W, 0, 1'b0);
    idle(INJECT_CYCLES);
    read(addr);
    addr = $urandom_range(DEPTH - 1);
    inject(addr, 1023, 1023, 1'b1);
    idle(INJECT_CYCLES);
    read(addr);
    idle(REPORT_CYCLES);
    if (err_corr_events + err_uncorr_events != events) fail("out-of-range bit index flipped a bit");
    addr = $urandom_range(DEPTH - 1);
    inject(addr, CODE_W + 64, 0, 1'b1);
    idle(INJECT_CYCLES);
    read(addr, 1, 0);
    idle(REPORT_CYCLES);
    if (err_corr_events + err_uncorr_events != events + 1) begin
      fail("in-range bit beside an out-of-range one not flipped");
    end
    write(addr, random_word());

    // Scrub finds and repairs a single-bit error
    $display("%s: scrub pass over %0d words", NAME, DEPTH);
    addr = (scrub_reads + DEPTH / 2) % DEPTH;
    inject(addr, CODE_W / 2, 0, 1'b0);
    idle(INJECT_CYCLES);
    events = err_corr_events;
    for (int i = 0; i < DEPTH; i++) begin
      ctl.scrub_tick = 1'b1;
      step();
      idle(3);
    end
    if (err_corr_events != events + 1 || last_err_addr != 24'(addr)) fail("scrub missed the error");
    read(addr);
    idle(REPORT_CYCLES);
    if (err_corr_events != events + 1) fail("scrub did not write back");

    // A functional write between scrub read and write-back wins, in every cycle of the read
    $display("%s: scrub write-back racing functional writes", NAME);
    for (int gap = 1; gap <= 1 + READ_LATENCY; gap++) begin
      addr = scrub_reads % DEPTH;
      inject(addr, 1, 0, 1'b0);
      idle(INJECT_CYCLES);
      ctl.scrub_tick = 1'b1;
      step();
      // The tick is registered, and the scrub read goes in the second idle cycle
      idle(2);
      idle(gap - 1);
      write(addr, random_word());
      idle(INJECT_CYCLES);
      read(addr);
      traffic(50, 0);
    end

    // A functional write between injection read and write-back restarts the injection
    $display("%s: injection racing functional writes", NAME);
    for (int gap = 1; gap <= 1 + READ_LATENCY; gap++) begin
      addr = $urandom_range(DEPTH - 1);
      inject(addr, 2, 0, 1'b0);
      step();
      // The command is registered, and the injection read goes in the second idle cycle
      idle(2);
      idle(gap - 1);
      write(addr, random_word());
      idle(INJECT_CYCLES);
      read(addr, 1, 0);
      write(addr, random_word());
    end

    // Scrub never delays functional accesses
    ctl.scrub_tick = 1'b1;
    traffic(200, 0);

    // Injection under traffic lands exactly once per word
    $display("%s: injection under traffic", NAME);
    foreach (tainted[i]) tainted[i] = 1'b0;
    traffic(3000, 5);
    idle(8);
    foreach (tainted[i]) begin
      if (tainted[i]) read(i, 1, 0);
    end

    // Initialization clears everything
    $display("%s: initialization after traffic", NAME);
    ctl.init_start = 1'b1;
    step();
    while (!init_done) @(negedge clk);
    foreach (model[i]) model[i] = '0;
    foreach (tainted[i]) tainted[i] = 1'b0;
    events = err_corr_events + err_uncorr_events;
    for (int i = 0; i < DEPTH; i++) read(i);
    idle(REPORT_CYCLES);
    if (err_corr_events + err_uncorr_events != events) fail("errors after second initialization");

    $display("%s: %0d corrected and %0d uncorrectable events, %0d failures", NAME, err_corr_events,
             err_uncorr_events, failures);
    done = 1'b1;
  end

endmodule

module tb_ram;

  logic clk;
  logic rst_n;
  logic [7:0] done;
  int failures[8];

  initial clk = 1'b0;
  always #5 clk = !clk;

  initial begin
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
  end

  // Flop and macro sizes of both wrappers, with and without the read register
  for (genvar rr = 0; rr < 2; rr++) begin : g_read_reg
    tb_ram_check #(
        .NAME    (rr ? "sp_flops_rr" : "sp_flops"),
        .TWO_PORT(1'b0),
        .DATA_W  (16),
        .DEPTH   (64),
        .RAM_ID  (3 + 8 * rr),
        .READ_REG(rr == 1)
    ) u_sp_flops (
        .clk     (clk),
        .rst_n   (rst_n),
        .done    (done[4*rr]),
        .failures(failures[4*rr])
    );

    tb_ram_check #(
        .NAME    (rr ? "sp_macros_rr" : "sp_macros"),
        .TWO_PORT(1'b0),
        .DATA_W  (72),
        .DEPTH   (1500),
        .RAM_ID  (4 + 8 * rr),
        .READ_REG(rr == 1)
    ) u_sp_macros (
        .clk     (clk),
        .rst_n   (rst_n),
        .done    (done[4*rr+1]),
        .failures(failures[4*rr+1])
    );

    tb_ram_check #(
        .NAME    (rr ? "tp_flops_rr" : "tp_flops"),
        .TWO_PORT(1'b1),
        .DATA_W  (24),
        .DEPTH   (100),
        .RAM_ID  (5 + 8 * rr),
        .READ_REG(rr == 1)
    ) u_tp_flops (
        .clk     (clk),
        .rst_n   (rst_n),
        .done    (done[4*rr+2]),
        .failures(failures[4*rr+2])
    );

    tb_ram_check #(
        .NAME    (rr ? "tp_macros_rr" : "tp_macros"),
        .TWO_PORT(1'b1),
        .DATA_W  (40),
        .DEPTH   (1500),
        .RAM_ID  (6 + 8 * rr),
        .READ_REG(rr == 1)
    ) u_tp_macros (
        .clk     (clk),
        .rst_n   (rst_n),
        .done    (done[4*rr+3]),
        .failures(failures[4*rr+3])
    );
  end

  initial begin
    int total;
    wait (&done);
    total = 0;
    foreach (failures[i]) total += failures[i];
    if (total == 0) begin
      $display("PASS ram");
    end else begin
      $display("FAIL ram: %0d mismatches", total);
      $fatal(1);
    end
    $finish;
  end

endmodule
