// Statistics engine bench

module tb_stats;

  import mzp_pkg::*;
  import mzp_stats_pkg::*;

  localparam int unsigned NUM_SRC = NUM_TAPS;
  localparam int unsigned SRC_DEPTH = 8;
  localparam int unsigned RSP_LIMIT = 16;

  // Register offsets of the statistics block
  localparam logic [11:0] STAT_READ = 12'h000;
  localparam logic [11:0] STAT_STATUS = 12'h004;
  localparam logic [11:0] STAT_PACKETS_LO = 12'h008;
  localparam logic [11:0] STAT_PACKETS_HI = 12'h00C;
  localparam logic [11:0] STAT_BYTES_LO = 12'h010;
  localparam logic [11:0] STAT_BYTES_HI = 12'h014;
  localparam logic [11:0] STAT_LOST = 12'h020;
  localparam logic [11:0] STAT_BAD_INDEX = 12'h024;
  localparam logic [31:0] READ_CLEAR = 32'h1_0000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic run = 1'b0;
  mzp_ram_ctl_t ram_ctl = '0;
  mzp_ram_err_t [STAT_BANKS-1:0] ram_err;
  logic init_done;
  mzp_csr_req_t csr_req = '0;
  mzp_csr_rsp_t csr_rsp;
  logic [NUM_IRQ-1:0] irq_evt;
  logic [NUM_SRC-1:0] upd_valid = '0;
  mzp_stat_upd_t [NUM_SRC-1:0] upd = '0;
  mzp_stat_evt_t [NUM_EVT-1:0] evt = '0;

  always #5 clk = ~clk;

  mzp_stats #(
      .NUM_SRC  (NUM_SRC),
      .SRC_DEPTH(SRC_DEPTH)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .run      (run),
      .ram_ctl  (ram_ctl),
      .ram_err  (ram_err),
      .init_done(init_done),
      .csr_req  (csr_req),
      .csr_rsp  (csr_rsp),
      .irq_evt  (irq_evt),
      .upd_valid(upd_valid),
      .upd      (upd),
      .evt      (evt)
  );

  string test_name;
  longint unsigned cycle = 0;
  int unsigned checks = 0;

  // Reference counters, by index
  longint unsigned model_packets[int unsigned];
  longint unsigned model_bytes[int unsigned];
  longint unsigned sent = 0;
  longint unsigned sent_bad = 0;
  longint unsigned events = 0;
  int unsigned ram_errors = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      for (int b = 0; b < STAT_BANKS; b++) if (ram_err[b].valid) ram_errors++;
      if (irq_evt != '0) fail("statistics raise no interrupt events");
    end
  end

  function automatic void fail(string what);
    $display("FAIL ctrl_stats_%s: %s", test_name, what);
    $fatal(1, "FAIL ctrl_stats_%s", test_name);
  endfunction

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) fail(what);
  endfunction

  // Register bus
  task automatic csr_access(bit we, logic [11:0] offset, logic [31:0] wdata,
                            output logic [31:0] rdata, output bit err);
    int unsigned waited = 0;
    @(negedge clk);
    csr_req = '{valid: 1'b1, we: we, addr: {CSR_BLK_STATS, offset}, wdata: wdata};
    @(negedge clk);
    csr_req = '0;
    while (!csr_rsp.ack) begin
      @(negedge clk);
      check(++waited < RSP_LIMIT, "register access answered");
    end
    rdata = csr_rsp.rdata;
    err   = csr_rsp.err;
  endtask

  task automatic csr_write(logic [11:0] offset, logic [31:0] wdata, bit expect_err = 0);
    logic [31:0] rdata;
    bit err;
    csr_access(1'b1, offset, wdata, rdata, err);
    check(err == expect_err, $sformatf("write 0x%03h answered with err %0d", offset, err));
  endtask

  task automatic csr_read(logic [11:0] offset, output logic [31:0] rdata);
    bit err;
    csr_access(1'b0, offset, '0, rdata, err);
    check(!err, $sformatf("read 0x%03h refused", offset));
  endtask

  // Read one counter pair through the snapshot registers
  task automatic counter_read(int unsigned index, bit clear, output longint unsigned packets,
                              output longint unsigned bytes, output bit err);
    logic [31:0] status;
    logic [31:0] word[4];
    int unsigned polls = 0;
    csr_write(STAT_READ, 32'(index) | (clear ? READ_CLEAR : 32'h0));
    do begin
      csr_read(STAT_STATUS, status);
      check(++polls < 20, "counter read completes");
    end while (status[0]);
    err = status[1];
    csr_read(STAT_PACKETS_LO, word[0]);
    csr_read(STAT_PACKETS_HI, word[1]);
    csr_read(STAT_BYTES_LO, word[2]);
    csr_read(STAT_BYTES_HI, word[3]);
    packets = {word[1], word[0]};
    bytes   = {word[3], word[2]};
  endtask

  task automatic reset_and_init();
    @(negedge clk);
    rst_n = 1'b0;
    run = 1'b0;
    upd_valid = '0;
    evt = '0;
    csr_req = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    ram_ctl.init_start = 1'b1;
    @(negedge clk);
    ram_ctl.init_start = 1'b0;
    while (!init_done) @(negedge clk);
    run = 1'b1;
    model_packets.delete();
    model_bytes.delete();
    sent = 0;
    sent_bad = 0;
  endtask

  // Offer one cycle of updates and add them to the model
  task automatic offer(logic [NUM_SRC-1:0] valid, mzp_stat_upd_t cycle_upd[NUM_SRC]);
    @(negedge clk);
    upd_valid = valid;
    for (int s = 0; s < NUM_SRC; s++) begin
      upd[s] = cycle_upd[s];
      if (valid[s]) begin
        if (cycle_upd[s].index >= STAT_INDEX_END) begin
          sent_bad++;
        end else begin
          if (!model_packets.exists(cycle_upd[s].index)) begin
            model_packets[cycle_upd[s].index] = 0;
            model_bytes[cycle_upd[s].index]   = 0;
          end
          model_packets[cycle_upd[s].index] += cycle_upd[s].count;
          model_bytes[cycle_upd[s].index] += cycle_upd[s].bytes;
          sent++;
        end
      end
    end
  endtask

  task automatic idle(int unsigned cycles);
    mzp_stat_upd_t none[NUM_SRC];
    for (int s = 0; s < NUM_SRC; s++) none[s] = '0;
    repeat (cycles) offer('0, none);
  endtask

  // Read every counter the model holds and compare
  task automatic compare_all(string what);
    longint unsigned packets;
    longint unsigned bytes;
    bit err;
    int unsigned count = 0;
    idle(40);
    foreach (model_packets[index]) begin
      counter_read(index, 1'b0, packets, bytes, err);
      check(!err, $sformatf("%s: counter 0x%03h read without error", what, index));
      check(packets == model_packets[index] && bytes == model_bytes[index], $sformatf(
            "%s: counter 0x%03h holds %0d packets %0d bytes, model %0d and %0d",
            what,
            index,
            packets,
            bytes,
            model_packets[index],
            model_bytes[index]
            ));
      count++;
    end
    $display("%s: %0d counters match the model after %0d updates", what, count, sent);
  endtask

  function automatic mzp_stat_upd_t random_upd(int unsigned bank, int unsigned spread);
    mzp_stat_upd_t u;
    u.index = STAT_INDEX_W'(bank * STAT_BANK_WORDS + $urandom_range(0, spread - 1));
    u.count = ($urandom_range(0, 3) != 0);
    u.bytes = STAT_BYTES_W'($urandom);
    return u;
  endfunction

  // Port-like load at the ports' largest rates: line receive beats and fabric cells in every
  // cycle on banks of their own, and line transmit packets (one in three cycles at most) beside
  // processor packets (five beats at least) on the shared bank; then same-address bursts from
  // every source at once
  task automatic test_burst();
    logic [31:0] value;
    int unsigned gap[NUM_SRC];
    for (int s = 0; s < NUM_SRC; s++) gap[s] = 0;
    $display("burst: port-like load for 20000 cycles");
    for (int c = 0; c < 20000; c++) begin
      mzp_stat_upd_t u[NUM_SRC];
      logic [NUM_SRC-1:0] valid = '0;
      u[TAP_LINE_RX] = random_upd(0, 4);
      u[TAP_LINE_TX] = random_upd(1, 4);
      u[TAP_PROC_RX] = random_upd(1, 4);
      u[TAP_PROC_TX] = random_upd(1, 4);
      u[TAP_FAB_RX]  = random_upd(2, 4);
      u[TAP_FAB_TX]  = random_upd(3, 4);
      for (int s = 0; s < NUM_SRC; s++) begin
        automatic
        int unsigned
        least_gap = (s == TAP_LINE_TX) ? 2 : (s == TAP_PROC_RX || s == TAP_PROC_TX) ? 4 : 0;
        if (gap[s] != 0) begin
          gap[s]--;
        end else if ($urandom_range(0, 9) != 0) begin
          valid[s] = 1'b1;
          gap[s]   = least_gap + (($urandom_range(0, 3) == 0) ? $urandom_range(0, 6) : 0);
        end
      end
      offer(valid, u);
    end
    idle(1);
    $display("burst: %0d updates in 20000 cycles, %0.2f per cycle", sent, real'(sent) / 20000.0);
    csr_read(STAT_LOST, value);
    check(value == 0, $sformatf("%0d updates lost under the port load", value));
    compare_all("burst port load");

    $display("burst: every source on one counter at once");
    for (int n = 0; n < 300; n++) begin
      mzp_stat_upd_t u[NUM_SRC];
      mzp_stat_upd_t same = random_upd($urandom_range(0, STAT_BANKS - 1), 2);
      int unsigned length = $urandom_range(1, 4);
      for (int c = 0; c < length; c++) begin
        for (int s = 0; s < NUM_SRC; s++) begin
          u[s] = same;
          u[s].bytes = STAT_BYTES_W'($urandom);
          u[s].count = ($urandom_range(0, 5) != 0);
        end
        offer('1, u);
      end
      idle($urandom_range(24, 40));
    end
    compare_all("burst same address");
    csr_read(STAT_LOST, value);
    check(value == 0, $sformatf("%0d updates lost at port rates", value));
  endtask

  // Snapshots under traffic are whole: bytes track packets through the carry at bit 32
  task automatic test_atomic();
    longint unsigned packets;
    longint unsigned bytes;
    longint unsigned last_packets = 0;
    longint unsigned cleared_packets = 0;
    longint unsigned cleared_bytes = 0;
    bit err;
    bit stop = 0;
    int unsigned reads = 0;
    int unsigned crossed = 0;
    logic [31:0] lost;
    localparam int unsigned WATCHED = 12'h205;
    localparam int unsigned CLEARED = 12'h407;
    $display("atomic: one counter past 2^32 bytes while it is read");
    fork
      begin
        // Three updates in four cycles, the line receive rate of 65-byte packets at 10 Gb/s
        for (int c = 0; c < 90000; c++) begin
          mzp_stat_upd_t u[NUM_SRC];
          logic [NUM_SRC-1:0] valid = '0;
          for (int s = 0; s < NUM_SRC; s++) u[s] = '0;
          u[TAP_LINE_TX] = '{index: WATCHED, count: 1'b1, bytes: '1};
          u[TAP_FAB_RX] = '{index: CLEARED, count: 1'b1, bytes: 16'd3};
          valid[TAP_LINE_TX] = (c % 4 != 3);
          valid[TAP_FAB_RX] = (c % 4 != 1);
          offer(valid, u);
        end
        idle(1);
        stop = 1;
      end
      while (!stop) begin
        counter_read(WATCHED, 1'b0, packets, bytes, err);
        check(!err, "snapshot without error");
        check(bytes == packets * 65535, $sformatf(
              "snapshot of %0d packets holds %0d bytes, torn", packets, bytes));
        check(packets >= last_packets, "counter never goes back");
        if (bytes >> 32 != 0 && (last_packets * 65535) >> 32 == 0) crossed++;
        last_packets = packets;
        counter_read(CLEARED, 1'b1, packets, bytes, err);
        check(bytes == 3 * packets, "read and clear returns a whole pair");
        cleared_packets += packets;
        cleared_bytes += bytes;
        reads++;
      end
    join
    idle(40);
    counter_read(CLEARED, 1'b1, packets, bytes, err);
    cleared_packets += packets;
    cleared_bytes += bytes;
    check(cleared_packets == model_packets[CLEARED] && cleared_bytes == model_bytes[CLEARED],
          $sformatf(
          "cleared reads add up to %0d packets, sent %0d", cleared_packets, model_packets[CLEARED]
          ));
    check(crossed == 1, "a snapshot was taken after the byte count passed 2^32");
    csr_read(STAT_LOST, lost);
    check(lost == 0, $sformatf("%0d updates lost beside the reads", lost));
    model_packets.delete(CLEARED);
    model_bytes.delete(CLEARED);
    compare_all("atomic");
    $display("atomic: %0d snapshot pairs, none torn, read-and-clear lost no update", reads);
  endtask

  // Overload one bank from every source: updates are kept or counted as lost, never both
  task automatic test_overload();
    logic [31:0] lost;
    logic [31:0] bad;
    longint unsigned packets;
    longint unsigned bytes;
    longint unsigned counted = 0;
    bit err;
    $display("overload: six updates per cycle into one bank, some outside the map");
    for (int c = 0; c < 3000; c++) begin
      mzp_stat_upd_t u[NUM_SRC];
      for (int s = 0; s < NUM_SRC; s++) begin
        u[s] = random_upd(0, 8);
        u[s].count = 1'b1;
        if ($urandom_range(0, 99) == 0)
          u[s].index = STAT_INDEX_END + STAT_INDEX_W'($urandom_range(0, 99));
      end
      offer('1, u);
    end
    idle(60);
    for (int i = 0; i < 8; i++) begin
      counter_read(i, 1'b0, packets, bytes, err);
      counted += packets;
    end
    csr_read(STAT_LOST, lost);
    csr_read(STAT_BAD_INDEX, bad);
    check(lost > 0, "overload loses updates");
    check(counted + lost == sent, $sformatf(
          "%0d counted and %0d lost of %0d sent", counted, lost, sent));
    check(bad == sent_bad, $sformatf("%0d updates outside the map counted, sent %0d", bad, sent_bad
          ));
    counter_read(STAT_INDEX_END, 1'b0, packets, bytes, err);
    check(err, "a read outside the map fails");
    csr_write(STAT_READ, 32'h3, 1'b0);
    csr_write(STAT_READ, 32'h4, 1'b1);
    $display("overload: %0d counted, %0d lost, %0d outside the map", counted, lost, bad);
  endtask

  // Flip codeword bits of a counter pair and read it
  task automatic inject(int unsigned bank, int unsigned word, int unsigned bit0, bit two);
    @(negedge clk);
    ram_ctl.inj_valid = 1'b1;
    ram_ctl.inj_ram   = 8'(RAMID_STATS_BASE + bank);
    ram_ctl.inj_addr  = 24'(word);
    ram_ctl.inj_bit0  = 10'(bit0);
    ram_ctl.inj_bit1  = 10'(bit0 + 1);
    ram_ctl.inj_two   = two;
    @(negedge clk);
    ram_ctl.inj_valid = 1'b0;
    repeat (8) @(negedge clk);
  endtask

  // A corrected counter reads and counts on, an uncorrectable one reads zero with ERR and restarts
  task automatic test_ecc();
    longint unsigned packets;
    longint unsigned bytes;
    bit err;
    int unsigned reports_before;
    for (int n = 0; n < 8; n++) begin
      automatic int unsigned bank = n % STAT_BANKS;
      automatic int unsigned word = $urandom_range(0, STAT_BANK_WORDS - 1);
      automatic int unsigned index = bank * STAT_BANK_WORDS + word;
      automatic bit two = (n >= 4);
      mzp_stat_upd_t u[NUM_SRC];
      for (int s = 0; s < NUM_SRC; s++) u[s] = '0;
      u[0] = '{index: STAT_INDEX_W'(index), count: 1'b1, bytes: 16'(100 + n)};
      offer(6'b000001, u);
      idle(20);
      reports_before = ram_errors;
      inject(bank, word, $urandom_range(0, 130), two);
      counter_read(index, 1'b0, packets, bytes, err);
      check(ram_errors == reports_before + 1, "the flipped word is reported once");
      if (two) begin
        check(err && packets == 0 && bytes == 0, $sformatf(
              "uncorrectable pair 0x%03h reads zero with ERR, got %0d %0d err %0d",
              index,
              packets,
              bytes,
              err
              ));
        model_packets[index] = 0;
        model_bytes[index]   = 0;
      end else begin
        check(!err && packets == model_packets[index] && bytes == model_bytes[index], $sformatf(
              "corrected pair 0x%03h reads %0d %0d", index, packets, bytes));
      end
      u[0].bytes = 16'(7 * n + 1);
      offer(6'b000001, u);
    end
    ram_errors = 0;
    compare_all("ecc");
    check(ram_errors == 0, "counters rewritten after the errors read clean");
  endtask

  // Reset under traffic, a read in the first cycle after it, and counters back at zero
  task automatic test_reset();
    logic [31:0] value;
    for (int pass = 0; pass < 3; pass++) begin
      for (int c = 0; c < 500; c++) begin
        mzp_stat_upd_t u[NUM_SRC];
        for (int s = 0; s < NUM_SRC; s++) u[s] = random_upd(s % STAT_BANKS, 16);
        offer(NUM_SRC'($urandom), u);
      end
      csr_write(STAT_READ, 32'h101);
      @(negedge clk);
      rst_n = 1'b0;
      run = 1'b0;
      upd_valid = '0;
      repeat (2) @(negedge clk);
      rst_n   = 1'b1;
      csr_req = '{valid: 1'b1, we: 1'b0, addr: {CSR_BLK_STATS, STAT_STATUS}, wdata: '0};
      @(negedge clk);
      csr_req = '0;
      check(csr_rsp.ack && !csr_rsp.err && csr_rsp.rdata == 0,
            "status read in the first cycle after reset answers idle");
      @(negedge clk);
      ram_ctl.init_start = 1'b1;
      @(negedge clk);
      ram_ctl.init_start = 1'b0;
      while (!init_done) @(negedge clk);
      run = 1'b1;
      model_packets.delete();
      model_bytes.delete();
      sent = 0;
      for (int i = 0; i < 16; i++) begin
        for (int b = 0; b < STAT_BANKS; b++) begin
          model_packets[b*STAT_BANK_WORDS+i] = 0;
          model_bytes[b*STAT_BANK_WORDS+i]   = 0;
        end
      end
      compare_all($sformatf("reset pass %0d", pass));
      csr_read(STAT_LOST, value);
      check(value == 0, "lost count cleared by reset");
    end
  endtask

  // Offer one cycle of unit events and add them to the model
  task automatic offer_events(mzp_stat_evt_t [NUM_EVT-1:0] cycle_evt);
    evt = cycle_evt;
    for (int e = 0; e < NUM_EVT; e++) begin
      automatic int unsigned index = STAT_EVT_BASE + e;
      if (cycle_evt[e] == '0) continue;
      if (!model_packets.exists(index)) begin
        model_packets[index] = 0;
        model_bytes[index]   = 0;
      end
      model_packets[index] += cycle_evt[e].packets;
      model_bytes[index] += cycle_evt[e].bytes;
      events++;
    end
  endtask

  // Six packets of the longest length on one counter, the most that a unit reports in a cycle
  function automatic mzp_stat_evt_t largest_evt();
    mzp_stat_evt_t one;
    one.packets = STAT_EVT_PKTS_W'(6);
    one.bytes   = STAT_EVT_BYTES_W'(6 * (MAX_PKT_BYTES + IH_BYTES));
    return one;
  endfunction

  function automatic mzp_stat_evt_t random_evt(int unsigned most_packets);
    mzp_stat_evt_t one;
    one.packets = STAT_EVT_PKTS_W'($urandom_range(1, most_packets));
    one.bytes = STAT_EVT_BYTES_W'(($urandom_range(0, 1) == 0) ? 0 :
                                  one.packets * $urandom_range(20, MAX_PKT_BYTES + IH_BYTES));
    return one;
  endfunction

  // Every unit counter's event in every cycle, beside the port taps at their largest rates on
  // the bank that the unit counters share and counter reads, then rare events and reads that
  // clear; nothing may be lost
  task automatic test_events();
    logic [31:0] lost;
    longint unsigned packets;
    longint unsigned bytes;
    bit err;
    int unsigned gap[NUM_SRC];
    int unsigned reads = 0;
    bit stop = 0;
    for (int s = 0; s < NUM_SRC; s++) gap[s] = 0;
    $display("events: %0d unit counters in every cycle for 20000 cycles beside the taps", NUM_EVT);
    $display("events: the last 5000 cycles with the largest packet and byte counts");
    fork
      begin
        for (int c = 0; c < 20000; c++) begin
          mzp_stat_upd_t u[NUM_SRC];
          mzp_stat_evt_t [NUM_EVT-1:0] cycle_evt;
          logic [NUM_SRC-1:0] valid = '0;
          for (int s = 0; s < NUM_SRC; s++) u[s] = random_upd(s == TAP_LINE_RX ? 0 : 1, 4);
          for (int s = 0; s < NUM_SRC; s++) begin
            automatic
            int unsigned
            least_gap = (s == TAP_LINE_TX) ? 2 : (s == TAP_PROC_RX || s == TAP_PROC_TX) ? 4 : 0;
            if (gap[s] != 0) begin
              gap[s]--;
            end else if (s == TAP_LINE_TX || s == TAP_PROC_RX || s == TAP_PROC_TX ||
                         s == TAP_LINE_RX) begin
              valid[s] = 1'b1;
              gap[s]   = least_gap;
            end
          end
          for (int e = 0; e < NUM_EVT; e++) begin
            cycle_evt[e] = (c < 15000) ? random_evt(6) : largest_evt();
          end
          offer(valid, u);
          offer_events(cycle_evt);
        end
        idle(1);
        evt = '0;
        $display("events: first phase done, %0d events offered", events);
        for (int c = 0; c < 20000; c++) begin
          mzp_stat_upd_t u[NUM_SRC];
          mzp_stat_evt_t [NUM_EVT-1:0] cycle_evt = '0;
          for (int s = 0; s < NUM_SRC; s++) u[s] = '0;
          for (int e = 0; e < NUM_EVT; e++) begin
            if ($urandom_range(0, 199) == 0) cycle_evt[e] = random_evt(2);
          end
          offer('0, u);
          offer_events(cycle_evt);
        end
        idle(1);
        evt  = '0;
        stop = 1;
      end
      while (!stop) begin
        automatic int unsigned index = STAT_EVT_BASE + $urandom_range(0, NUM_EVT - 1);
        automatic bit clear = ($urandom_range(0, 3) == 0);
        counter_read(index, clear, packets, bytes, err);
        check(!err, "unit counter read without error");
        if (clear && model_packets.exists(index)) begin
          check(packets <= model_packets[index] && bytes <= model_bytes[index],
                "a cleared counter holds no more than the model");
          model_packets[index] -= packets;
          model_bytes[index] -= bytes;
        end
        reads++;
      end
    join
    idle(400);
    csr_read(STAT_LOST, lost);
    check(lost == 0, $sformatf("%0d updates lost with every unit counter at once", lost));
    compare_all("events");
    $display("events: %0d events, %0d reads beside them, none lost", events, reads);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "burst";
    $display("tb_stats: test %s", test_name);
    reset_and_init();
    case (test_name)
      "burst": test_burst();
      "atomic": test_atomic();
      "overload": test_overload();
      "reset": test_reset();
      "ecc": test_ecc();
      "events": test_events();
      default: fail({"unknown test ", test_name});
    endcase
    check(ram_errors == 0 || test_name == "ecc", "no RAM error reported");
    $display("tb_stats: %0d checks", checks);
    $display("PASS ctrl_stats_%s", test_name);
    $finish;
  end

  initial begin
    #100ms;
    fail("time limit");
  end

  // Check that a bank flags a read error only once it has answered a read since reset
  logic [STAT_BANKS-1:0] bank_read_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) bank_read_seen <= '0;
    else bank_read_seen <= bank_read_seen | dut.bank_read_valid;
  end

  a_bank_err_after_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      (dut.bank_read_err & ~(bank_read_seen | dut.bank_read_valid)) == '0);

endmodule
