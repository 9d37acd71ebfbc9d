// Environment and tests of the top level

typedef class mzp_top_errors;
typedef class mzp_top_review;
typedef class mzp_top_congestion;
typedef class mzp_top_xchg;
typedef class mzp_top_full;
typedef class mzp_top_class;
typedef class mzp_top_updates;
typedef class mzp_top_sched;
typedef class mzp_top_ram_errors;
typedef class mzp_top_qstate_errors;
typedef class mzp_top_reasm;

typedef mzp_axis_source#(LINE_DATA_W, IF_W) line_source_t;
typedef mzp_axis_sink#(LINE_DATA_W, IF_W) line_sink_t;
typedef mzp_axis_source#(PROC_DATA_W, 1) proc_source_t;
typedef mzp_axis_sink#(PROC_DATA_W, 1) proc_sink_t;

localparam logic [1:0] RESP_OK = 2'b00;
localparam logic [1:0] RESP_ERR = 2'b10;
localparam int unsigned SYNC_EDGES = 2;
localparam int unsigned OWN_PORT = 0;
localparam int unsigned NUM_FLOWS = 48;
localparam int unsigned ROUTE_ROOT_W = 34;
localparam int unsigned BACKDOOR_W = 576;

typedef logic [BACKDOOR_W-1:0] backdoor_word_t;

class mzp_top_env;
  mzp_cfg_t cfg;
  virtual mzp_top_ctl_if ctl;
  virtual mzp_top_backdoor_if backdoor;
  mzp_reg_model regs;
  mzp_axil_master axil;
  line_source_t line_in;
  line_sink_t line_out;
  proc_source_t proc_in;
  proc_sink_t proc_out;
  mzp_proc_sink proc_adapter;
  mzp_fabric_model fabric;
  mzp_axi_mem mem[2];
  mzp_top_model model;
  mzp_route_builder builder;
  mzp_top_sb sb;
  mzp_stats_model stats;
  string built[$];
  string test;
  int unsigned seed;
  int unsigned failures;
  int unsigned checks;
  int unsigned next_id;
  longint unsigned cycle;
  longint unsigned watchdog;
  bytes_t templates[string];
  mzp_packet flow_base[string];
  mzp_ih_t flow_ih[string];
  int unsigned flow_count;
  bit spread_flows;
  int unsigned routes_to[2][int unsigned][$];
  int unsigned leaks_expected;
  bit route_backdoor;

  function new(mzp_cfg_t cfg, virtual mzp_top_ctl_if ctl, virtual mzp_axil_if axil_vif,
               line_source_t::vif_t line_rx, line_sink_t::vif_t line_tx,
               proc_source_t::vif_t proc_rx, proc_sink_t::vif_t proc_tx, virtual mzp_fab_if fab_vif,
               virtual mzp_axi_if mem0_vif, virtual mzp_axi_if mem1_vif);
    mzp_line_sink line_adapter;
    this.cfg = cfg;
    this.ctl = ctl;
    failures = 0;
    checks = 0;
    next_id = 1;
    cycle = 0;
    watchdog = 200000;
    flow_count = NUM_FLOWS;
    spread_flows = 1'b0;
    leaks_expected = 0;
    route_backdoor = 1'b0;
    model = new(cfg);
    stats = model.stats;
    stats.add_ports(cfg);
    sb = new();
    line_adapter = new(sb);
    proc_adapter = new(sb);
    regs = new();
    axil = new(axil_vif);
    line_in = new(line_rx, "line_rx");
    line_out = new(line_tx, "line_tx", line_adapter);
    proc_in = new(proc_rx, "proc_rx");
    proc_out = new(proc_tx, "proc_tx", proc_adapter);
    fabric = new(fab_vif, sb, cfg.num_fab_ports);
    mem[0] = new(mem0_vif, "mem0");
    mem[1] = new(mem1_vif, "mem1");
    builder = new(cfg.route_node_words);
    model.builder = builder;
    if (!$value$plusargs("test=%s", test)) test = "regs";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    find_units();
  endfunction

  // Progress and checks
  string first_failure;

  function void fail(string text);
    if (failures == 0) first_failure = text;
    failures++;
    if (failures <= 20) $display("[%0d] ERROR %s", cycle, text);
  endfunction

  function void expect_eq(logic [31:0] seen, logic [31:0] want, string what);
    checks++;
    if (seen !== want) fail($sformatf("%s: read 0x%08x, expected 0x%08x", what, seen, want));
  endfunction

  function void note(string text);
    $display("[%0d] %s", cycle, text);
  endfunction

  // Units that the top integrates, from its file list
  function void find_units();
    int fd;
    string line;
    string unit;
    fd = $fopen("rtl/mzp_top.f", "r");
    if (fd == 0) begin
      fail("cannot read rtl/mzp_top.f");
      return;
    end
    while ($fgets(
        line, fd
    ) != 0) begin
      if (line.len() > 14 && line.substr(0, 10) == "-f rtl/mzp_") begin
        unit = "";
        for (int j = 11; j < line.len() && line[j] != "."; j++) unit = {unit, string'(line[j])};
        if (unit != "lib" && unit != "sim_macros") built.push_back(unit);
      end
    end
    $fclose(fd);
  endfunction

  function bit has(string unit);
    foreach (built[i]) if (built[i] == unit) return 1'b1;
    return 1'b0;
  endfunction

  function bit unicast_path_built();
    string path[$] = '{"reasm", "bufmgr", "memport", "route", "resolve", "qm", "oseg"};
    foreach (path[i]) if (!has(path[i])) return 1'b0;
    return 1'b1;
  endfunction

  // Start the agents and the cycle counter
  task start();
    string unit_list;
    unit_list = "";
    foreach (built[i]) unit_list = {unit_list, " ", built[i]};
    note($sformatf("test %s, seed %0d, units in the top:%s", test, seed, unit_list));
    axil.drive_idle();
    line_in.run();
    line_out.run();
    proc_in.run();
    proc_out.run();
    fabric.run();
    mem[0].run();
    mem[1].run();
    stats.watch(line_in.vif, line_out.vif, proc_in.vif, proc_out.vif, fabric.vif);
    fork
      forever begin
        @(posedge ctl.clk);
        cycle++;
        if (cycle > watchdog) begin
          fail($sformatf("watchdog: test still running after %0d cycles", watchdog));
          stats.skip = 1'b1;
          finish();
        end
      end
    join_none
  endtask

  task reset(int unsigned cycles = 8);
    ctl.rst_n <= 1'b0;
    repeat (cycles) @(posedge ctl.clk);
    #2;
    ctl.rst_n <= 1'b1;
  endtask

  task read(int unsigned addr, output logic [31:0] data, input logic [1:0] want = RESP_OK);
    logic [1:0] resp;
    axil.read(16'(addr), data, resp);
    checks++;
    if (resp !== want) begin
      fail($sformatf("read of 0x%04x answered %0d, expected %0d", addr, resp, want));
    end
  endtask

  task write(int unsigned addr, logic [31:0] data, input logic [1:0] want = RESP_OK,
             input logic [3:0] strb = 4'hF);
    logic [1:0] resp;
    axil.write(16'(addr), data, resp, strb);
    checks++;
    if (resp !== want) begin
      fail($sformatf("write of 0x%04x answered %0d, expected %0d", addr, resp, want));
    end
  endtask

  task write_reg(string unit, string reg_name, logic [31:0] data);
    write(regs.find(unit, reg_name), data);
  endtask

  // Read one counter pair of the statistics engine through its snapshot registers
  task read_stat(int unsigned index, output longint unsigned packets,
                 output longint unsigned bytes);
    logic [31:0] status;
    logic [31:0] word[4];
    int unsigned polls;
    polls = 0;
    write(regs.find("stats", "STAT_READ"), index);
    do begin
      read(regs.find("stats", "STAT_STATUS"), status);
      polls++;
    end while (status[0] && polls < 20);
    checks++;
    if (status != 0) fail($sformatf("statistics read of 0x%03h ended with status 0x%0x", index,
                                    status));
    read(regs.find("stats", "STAT_PACKETS_LO"), word[0]);
    read(regs.find("stats", "STAT_PACKETS_HI"), word[1]);
    read(regs.find("stats", "STAT_BYTES_LO"), word[2]);
    read(regs.find("stats", "STAT_BYTES_HI"), word[3]);
    packets = {word[1], word[0]};
    bytes   = {word[3], word[2]};
  endtask

  task wait_init(int unsigned limit = 150000);
    logic [31:0] status;
    int unsigned polls;
    polls = 0;
    do begin
      read(regs.find("ctrl", "STATUS"), status);
      if (++polls * 8 > limit) begin
        fail("initialization did not end");
        return;
      end
      repeat (4) @(posedge ctl.clk);
    end while (!status[0]);
    note($sformatf("initialization done after %0d polls", polls));
  endtask

  // Value that a register reads after initialization, from its description
  function logic [31:0] settled_value(int unsigned addr);
    return regs.settled_value(addr);
  endfunction

  function bit all_rw(int unsigned addr);
    foreach (regs.fields[addr][i]) if (regs.fields[addr][i].access != "RW") return 1'b0;
    return 1'b1;
  endfunction

  // Load the descriptions of every unit that has one
  function void load_regs();
    string unit_list[$] = '{
        "ctrl",
        "reasm",
        "bufmgr",
        "memport",
        "route",
        "exact",
        "gfilter",
        "resolve",
        "qm",
        "linesched",
        "fabsched",
        "oseg",
        "stats"
    };
    foreach (unit_list[i]) void'(regs.load(unit_list[i]));
    if (regs.unit_list.size() == 0 || regs.unit_list[0] != "ctrl")
      fail("no control register description");
    regs.apply_build(cfg, has("reasm"));
  endfunction

  // Every described register of the built unit_list, and one of every other block
  task check_reset_values();
    logic [31:0] data;
    int unsigned count;
    int unsigned probed[int unsigned];
    count = 0;

    // Give the caches and the first-chunk pools time to fill after initialization
    repeat (2 * cfg.free_cache_depth) @(posedge ctl.clk);
    foreach (regs.fields[addr]) begin
      string unit;
      unit = regs.fields[addr][0].unit;
      if (has(unit) || unit == "ctrl") begin
        read(addr, data);
        expect_eq(data, settled_value(addr), $sformatf("%s.%s", unit, regs.names[addr]));
        count++;
      end else if (!probed.exists(regs.block_of(unit))) begin
        probed[regs.block_of(unit)] = 1;
        read(addr, data, RESP_ERR);
        expect_eq(data, 0, $sformatf("%s.%s of a block not built", unit, regs.names[addr]));
      end
    end
    note($sformatf("read %0d registers of the built units", count));
  endtask

  // Random values, ones and zeros through every read-write register, then the reset values back
  task check_read_write();
    logic [31:0] data;
    logic [31:0] rw;
    logic [31:0] patterns[3];
    int unsigned count;
    count = 0;
    foreach (regs.fields[addr]) begin
      string unit;
      unit = regs.fields[addr][0].unit;
      if ((has(unit) || unit == "ctrl") && all_rw(addr)) begin
        rw = regs.access_mask(addr, "RW");
        patterns = '{$urandom(), 32'hFFFF_FFFF, 32'h0};
        foreach (patterns[p]) begin
          write(addr, patterns[p]);
          read(addr, data);
          expect_eq(data, patterns[p] & rw, $sformatf(
                    "%s.%s after writing 0x%08x", unit, regs.names[addr], patterns[p]));
        end
        write(addr, regs.reset_value(addr));
        count++;
      end
    end
    note($sformatf("wrote %0d read-write registers", count));
  endtask

  // Window access to a table whose owner is not built
  task check_window();
    logic [31:0] data;
    int unsigned polls;
    int unsigned status_addr;
    int unsigned irq_addr;
    status_addr = regs.find("ctrl", "TBL_STATUS");
    irq_addr = regs.find("ctrl", "IRQ_STATUS");
    write(irq_addr, 32'h1 << IRQ_TBL_DONE);
    write(regs.find("ctrl", "TBL_ID"), TBL_EXACT_BASE);
    write(regs.find("ctrl", "TBL_ADDR"), 0);
    write(regs.find("ctrl", "TBL_CMD"), 0);
    polls = 0;
    do begin
      read(status_addr, data);
    end while (data[0] &&
    ++polls
    < 100);
    if (has("exact")) begin
      expect_eq(data, 0, "TBL_STATUS after a read of an exact match word");
    end else begin
      expect_eq(data, 2, "TBL_STATUS after a read from an owner not built");
    end
    read(irq_addr, data);
    expect_eq(data & (32'h1 << IRQ_TBL_DONE), 32'h1 << IRQ_TBL_DONE, "IRQ_STATUS.TBL_DONE");
    write(irq_addr, 32'h1 << IRQ_TBL_DONE);
  endtask

  // Register access details of the control block
  task check_access_rules();
    logic [31:0] data;
    int unsigned scratch;
    scratch = regs.find("ctrl", "SCRATCH");
    write(scratch, 32'h1234_5678);
    write(scratch, 32'hFFFF_FFFF, RESP_ERR, 4'b0011);
    read(scratch, data);
    expect_eq(data, 32'h1234_5678, "SCRATCH after a write with partial strobes");
    read(scratch + 2, data);
    expect_eq(data, 32'h1234_5678, "SCRATCH through an unaligned address");
    write(scratch, 0);
    read(16'h0FFC, data, RESP_ERR);
    expect_eq(data, 0, "an address that no control register decodes");
    write(16'h0FFC, 32'h1, RESP_ERR);
    write(regs.find("ctrl", "ID"), 32'h0);
    read(regs.find("ctrl", "ID"), data);
    expect_eq(data, regs.reset_value(regs.find("ctrl", "ID")), "ID after a write");
  endtask

  // Interrupt output follows status and enable
  task check_irq();
    logic [31:0] data;
    int unsigned enable;
    enable = regs.find("ctrl", "IRQ_ENABLE");
    repeat (2) @(posedge ctl.clk);
    checks++;
    if (ctl.irq !== 1'b0) fail("irq high with every interrupt disabled");
    write(enable, 32'h1 << IRQ_INIT_DONE);
    repeat (2) @(posedge ctl.clk);
    checks++;
    if (ctl.irq !== 1'b1) fail("irq low with INIT_DONE set and enabled");
    write(regs.find("ctrl", "IRQ_STATUS"), 32'h1 << IRQ_INIT_DONE);
    read(regs.find("ctrl", "IRQ_STATUS"), data);
    expect_eq(data & 32'h1, 0, "IRQ_STATUS.INIT_DONE after its clear");
    repeat (2) @(posedge ctl.clk);
    checks++;
    if (ctl.irq !== 1'b0) fail("irq high after the status was cleared");
    write(enable, 0);
  endtask

  // Present an access during reset and count the edges until the block takes it
  task first_access(string what, bit use_write = 1'b0);
    logic [31:0] data;
    logic [1:0] resp;
    int unsigned edges;
    int unsigned aw_edge;
    int unsigned w_edge;
    bit ok;
    ctl.rst_n <= 1'b0;
    axil.drive_idle();
    repeat (4) @(posedge ctl.clk);
    #2;
    if (use_write) begin
      axil.vif.awaddr  <= regs.find("ctrl", "SCRATCH");
      axil.vif.awvalid <= 1'b1;
      axil.vif.wdata   <= 32'hC3C3_0002;
      axil.vif.wstrb   <= 4'hF;
      axil.vif.wvalid  <= 1'b1;
      axil.vif.bready  <= 1'b1;
    end else begin
      axil.vif.araddr  <= regs.find("ctrl", "ID");
      axil.vif.arvalid <= 1'b1;
      axil.vif.rready  <= 1'b1;
    end
    repeat (3) begin
      @(negedge ctl.clk);
      checks++;
      if (axil.vif.arready !== 1'b0 || axil.vif.awready !== 1'b0 || axil.vif.wready !== 1'b0) begin
        fail($sformatf("%s: the control port is ready during reset", what));
      end
    end
    @(posedge ctl.clk);
    #2;
    ctl.rst_n <= 1'b1;
    if (use_write) begin
      aw_edge = 0;
      w_edge  = 0;
      edges   = 0;
      while ((aw_edge == 0 || w_edge == 0) && edges < 100) begin
        @(negedge ctl.clk);
        edges++;
        if (aw_edge == 0 && axil.vif.awvalid && axil.vif.awready) aw_edge = edges;
        if (w_edge == 0 && axil.vif.wvalid && axil.vif.wready) w_edge = edges;
        @(posedge ctl.clk);
        #1;
        if (aw_edge != 0) axil.vif.awvalid <= 1'b0;
        if (w_edge != 0) axil.vif.wvalid <= 1'b0;
      end
      note(
          $sformatf(
          "%s: write address taken at edge %0d, data at edge %0d after reset", what, aw_edge, w_edge
          ));
      checks++;
      if (aw_edge != SYNC_EDGES + 1 || w_edge != SYNC_EDGES + 1) begin
        fail($sformatf(
             "%s: write taken at edges %0d and %0d after reset, expected %0d",
             what,
             aw_edge,
             w_edge,
             SYNC_EDGES + 1
             ));
      end
      edges = 0;
      ok = 1'b0;
      while (!ok && edges < 100) begin
        @(negedge ctl.clk);
        if (axil.vif.bvalid && axil.vif.bready) begin
          ok   = 1'b1;
          resp = axil.vif.bresp;
        end
        @(posedge ctl.clk);
        edges++;
      end
      #1;
      axil.vif.bready <= 1'b0;
      checks++;
      if (!ok || resp != RESP_OK) fail($sformatf("%s: first write answered %0d", what, resp));
      read(regs.find("ctrl", "SCRATCH"), data);
      expect_eq(data, 32'hC3C3_0002, {what, ": SCRATCH written in the first cycle after reset"});
    end else begin
      axil.read_start(regs.find("ctrl", "ID"), edges);
      note($sformatf("%s: read taken at edge %0d after reset was released", what, edges));
      checks++;
      if (edges != SYNC_EDGES + 1) begin
        fail(
            $sformatf(
            "%s: read taken at edge %0d after reset, expected edge %0d", what, edges, SYNC_EDGES + 1
            ));
      end
      axil.read_finish(data, resp, ok);
      checks++;
      if (!ok || resp != RESP_OK) fail($sformatf("%s: first read answered %0d", what, resp));
      expect_eq(data, regs.reset_value(regs.find("ctrl", "ID")), {
                what, ": ID in the first cycle after reset"});

      // A write right behind it
      write(regs.find("ctrl", "SCRATCH"), 32'hA5A5_0001);
      read(regs.find("ctrl", "SCRATCH"), data);
      expect_eq(data, 32'hA5A5_0001, {what, ": SCRATCH written right after reset"});
    end
    write(regs.find("ctrl", "SCRATCH"), 0);
  endtask

  // Ports closed and link down until initialization ends
  task check_init_gate();
    longint unsigned rise;
    logic [31:0] status;
    longint unsigned read_start;
    bit link_before;
    int unsigned polls;
    rise  = 0;
    polls = 0;
    fork
      begin : watch
        forever begin
          @(negedge ctl.clk);
          if (ctl.link_up === 1'b1 && rise == 0) rise = cycle;
          if (rise == 0 && ctl.rst_n) begin
            if (ctl.rx_ready_any !== 1'b0) fail("an input port is ready before link-up");
            if (ctl.dram_busy !== 1'b0) fail("a DRAM master is active before link-up");
            if (fabric.rx_credits != 0) fail("a receive credit came before link-up");
          end
        end
      end
    join_none
    do begin
      read_start = cycle;
      read(regs.find("ctrl", "STATUS"), status);
      checks++;
      if (status[0] && (rise == 0 || rise > cycle)) fail("INIT_DONE read before link-up rose");
      if (!status[0] && rise != 0 && rise < read_start) fail("link-up rose before INIT_DONE");
      if (status[0] != status[1])
        fail($sformatf("STATUS 0x%0x: INIT_DONE and LINK_UP differ", status));
      polls++;
    end while (!status[0] && polls < 20000);
    disable watch;
    note($sformatf("link-up rose at cycle %0d, after %0d status reads", rise, polls));
    read(regs.find("ctrl", "IRQ_STATUS"), status);
    expect_eq(status & 32'h1, 32'h1, "IRQ_STATUS.INIT_DONE after initialization");

    // Receive credits follow link-up
    repeat (cfg.fab_rx_fifo_cells + 8) @(posedge ctl.clk);
    if (has("reasm")) begin
      checks++;
      if (fabric.rx_credits != cfg.fab_rx_fifo_cells) begin
        fail($sformatf(
             "%0d receive credits after link-up, expected %0d",
             fabric.rx_credits,
             cfg.fab_rx_fifo_cells
             ));
      end
    end
  endtask

  // Register and packet traffic, a reset in the middle of it, and the first access after. The
  // packets still waiting are offered again after the reset unless the input stops with it.
  task reset_in_activity(bit use_write, bit input_stops);
    logic [31:0] data;
    int unsigned rises;
    rises = fabric.link_rises;
    write(regs.find("ctrl", "SCRATCH"), 32'h5555_AAAA);
    write(regs.find("ctrl", "SCRUB_PERIOD"), 32'h10);
    offer_background(40);
    fork
      begin
        fork
          begin
            repeat (50) begin
              logic [1:0] resp;
              axil.read(regs.find("ctrl", "SCRATCH"), data, resp);
            end
          end
          begin
            repeat ($urandom_range(120, 20)) @(posedge ctl.clk);
          end
        join_any
        disable fork;
      end
    join
    note($sformatf(
         "reset asserted in the middle of register accesses, %0d packets still to offer%s",
         line_in.pending.size(),
         input_stops ? ", which the input drops" : ""
         ));
    if (input_stops) line_in.pending.delete();
    first_access("reset in activity", use_write);
    sb.abandon();
    check_init_gate();
    read(regs.find("ctrl", "SCRUB_PERIOD"), data);
    expect_eq(data, regs.reset_value(regs.find("ctrl", "SCRUB_PERIOD")),
              "SCRUB_PERIOD after the reset");
    repeat (4) @(posedge ctl.clk);
    checks++;
    if (fabric.link_rises != rises + 1) fail("the fabric model did not see link-up again");
  endtask

  // Packets offered to the closed ports, for the reset tests
  function void offer_background(int unsigned count);
    for (int i = 0; i < count; i++) begin
      mzp_packet pkt;
      pkt = make_packet("udp4", 64 + i, i % cfg.num_if);
      line_in.send(pkt);
    end
  endfunction

  // Packet generation from the templates
  function void load_templates();
    string names[$] = '{"tcp4", "udp4", "icmp4", "tcp6", "udp6", "icmp6"};
    foreach (names[i]) begin
      bytes_t data;
      if (!read_hex_file({"dv/tests/cases/", names[i], ".hex"}, data) || data.size() < 20) begin
        fail($sformatf("template %s missing", names[i]));
      end else begin
        templates[names[i]] = data;
      end
    end
  endfunction

  function mzp_packet make_packet(string kind, int unsigned size, int unsigned in_if);
    mzp_packet pkt;
    ip_info_t ip;
    int unsigned addr_at;
    pkt = new();
    pkt.kind = kind;
    pkt.in_if = in_if;
    if (!templates.exists(kind)) begin
      pkt.data = '{8'h45, 8'h00, 8'h00, 8'h14};
      pkt.resize(size, 0);
      pkt.stamp(next_id++);
      return pkt;
    end
    pkt.data = templates[kind];
    ip = pkt.info();

    // Mutate addresses, DSCP and ports, then size and stamp
    addr_at = (ip.version == 4) ? 12 : 8;
    pkt.data[addr_at+1] = byte'($urandom);
    pkt.data[addr_at+2] = byte'(in_if);
    if (ip.version == 4) pkt.data[1] = byte'($urandom_range(63, 0) << 2);
    else pkt.data[1] = (pkt.data[1] & 8'h3F) | byte'($urandom_range(3, 0) << 6);
    if (ip.ports_valid) pkt.put16(ip.hdr_len, $urandom_range(65535, 1024));
    pkt.resize(size, $urandom);
    pkt.fix_lengths();
    pkt.stamp(next_id++);
    return pkt;
  endfunction

  function void set_destination(mzp_packet pkt, logic [127:0] dst);
    ip_info_t ip;
    ip = pkt.info();
    if (ip.version == 4) for (int i = 0; i < 4; i++) pkt.data[16+i] = dst[127-8*i-:8];
    else for (int i = 0; i < 16; i++) pkt.data[24+i] = dst[127-8*i-:8];
    pkt.fix_lengths();
  endfunction

  // Routes toward the other ports, with both families and several lengths
  function void make_routes(int unsigned count, bit with_default = 1'b1);
    route_t route;
    mzp_route_result_t result;
    model.routes.delete();
    model.routes_changed();
    routes_to[0].delete();
    routes_to[1].delete();
    for (int i = 0; i < count; i++) begin
      bit v6;
      v6 = (i % 3 == 2);
      route.v6 = v6;
      route.len = v6 ? $urandom_range(128, 8) : $urandom_range(32, 8);
      route.addr = {$urandom, $urandom, $urandom, $urandom};
      route.addr[127:120] = v6 ? 8'h20 : 8'd10;
      route.addr &= builder.prefix_mask(route.len);
      result = '0;
      result.out_port = PORT_W'(1 + i % (cfg.num_fab_ports - 1));
      result.out_if = IF_W'($urandom_range(cfg.num_if - 1, 0));
      result.cls_valid = ($urandom_range(3, 0) == 0);
      result.cls = CLASS_W'($urandom_range(7, 0));
      result.action = RT_FORWARD;
      route.result = 35'(result);
      model.routes.push_back(route);
    end

    // Default routes of both families
    if (!with_default) return;
    route.len = 0;
    route.addr = '0;
    result = '0;
    result.out_port = PORT_W'(cfg.num_fab_ports - 1);
    result.action = RT_FORWARD;
    route.result = 35'(result);
    route.v6 = 1'b0;
    model.routes.push_front(route);
    route.v6 = 1'b1;
    model.routes.push_front(route);
  endfunction

  // Write one table word through the window
  task table_write(int unsigned id, int unsigned addr, logic [63:0] data);
    logic [31:0] status;
    int unsigned polls;
    write(regs.find("ctrl", "TBL_ID"), id);
    write(regs.find("ctrl", "TBL_ADDR"), addr);
    write(regs.find("ctrl", "TBL_DATA0"), data[31:0]);
    write(regs.find("ctrl", "TBL_DATA1"), data[63:32]);
    write(regs.find("ctrl", "TBL_CMD"), 1);
    polls = 0;
    do read(regs.find("ctrl", "TBL_STATUS"), status); while (status[0] && ++polls < 200);
    checks++;
    if (status != 0) fail($sformatf("table %0d word %0d: window status 0x%0x", id, addr, status));
  endtask

  // Build the route images and write them, roots last
  task load_routes();
    int unsigned words;
    builder.build(model.routes);
    words = 0;
    for (int b = 0; b < 6; b++) begin
      foreach (builder.bank[b][addr]) begin
        table_write(TBL_ROUTE_BANK0 + b, addr, builder.bank[b][addr]);
        words++;
      end
    end
    foreach (builder.result_mem[addr]) begin
      table_write(TBL_ROUTE_RESULT, addr, 64'(builder.result_mem[addr]));
      words++;
    end
    for (int fam = 0; fam < 2; fam++) begin
      foreach (builder.root[fam][e]) begin
        table_write(fam ? TBL_ROUTE_ROOT6 : TBL_ROUTE_ROOT4, e, 64'(builder.root[fam][e]));
        words++;
      end
    end
    note($sformatf("wrote %0d route table words for %0d prefixes", words, model.routes.size()));
  endtask

  // Read one table word through the window
  task table_read(int unsigned id, int unsigned addr, output logic [63:0] data,
                  output logic [31:0] status);
    int unsigned polls;
    write(regs.find("ctrl", "TBL_ID"), id);
    write(regs.find("ctrl", "TBL_ADDR"), addr);
    write(regs.find("ctrl", "TBL_CMD"), 0);
    polls = 0;
    do read(regs.find("ctrl", "TBL_STATUS"), status); while (status[0] && ++polls < 200);
    read(regs.find("ctrl", "TBL_DATA0"), data[31:0]);
    read(regs.find("ctrl", "TBL_DATA1"), data[63:32]);
  endtask

  // Write the route images into the arrays of the route RAMs' macro models, every RAM at once
  task load_routes_backdoor(int unsigned samples = 64);
    string rams[9];
    int unsigned depths[9];
    int unsigned widths[9];
    int unsigned ids[9];
    int unsigned addrs[9][$];
    backdoor_word_t words[9][$];
    int unsigned total;
    int unsigned mismatches;
    string why;
    string missed[$];
    builder.build(model.routes);
    foreach (builder.root[0][e]) begin
      addrs[0].push_back(e);
      words[0].push_back(backdoor_word_t'(builder.root[0][e]));
    end
    foreach (builder.root[1][e]) begin
      addrs[1].push_back(e);
      words[1].push_back(backdoor_word_t'(builder.root[1][e]));
    end
    for (int b = 0; b < 6; b++) begin
      foreach (builder.bank[b][a]) begin
        addrs[2+b].push_back(a);
        words[2+b].push_back(backdoor_word_t'(builder.bank[b][a]));
      end
    end
    foreach (builder.result_mem[a]) begin
      addrs[8].push_back(a);
      words[8].push_back(backdoor_word_t'(builder.result_mem[a]));
    end
    total = 0;
    foreach (addrs[r]) begin
      total += addrs[r].size();
      checks++;
      if (r >= 2 && addrs[r].size() > 0 && addrs[r][$] >= cfg.route_node_words) begin
        fail($sformatf("route image of RAM %0d reaches word %0d of %0d", r, addrs[r][$],
                       cfg.route_node_words));
      end
    end
    note($sformatf("route images: %0d words for %0d prefixes, largest bank %0d words", total,
                   model.routes.size(), max_bank_words()));

    // Encode every word and place it in the macro tiles of its RAM
    rams = '{"u_route.u_root4", "u_route.u_root6", "u_route.u_ring.g_bank[0].u_bank",
             "u_route.u_ring.g_bank[1].u_bank", "u_route.u_ring.g_bank[2].u_bank",
             "u_route.u_ring.g_bank[3].u_bank", "u_route.u_ring.g_bank[4].u_bank",
             "u_route.u_ring.g_bank[5].u_bank", "u_route.u_result.u_result"};
    foreach (rams[r]) begin
      depths[r] = (r < 2) ? (1 << cfg.route_root_bits) : cfg.route_node_words;
      widths[r] = (r < 2) ? ROUTE_ROOT_W : ((r < 8) ? 64 : $bits(mzp_route_result_t));
      if (addrs[r].size() == 0) continue;
      why = backdoor.stage(rams[r], depths[r], widths[r], addrs[r], words[r]);
      checks++;
      if (why != "") fail({"route backdoor: ", why});
    end

    // Every tile image must reach its model
    backdoor.load(missed);
    checks++;
    if (missed.size() > 0) begin
      fail($sformatf("route backdoor: %0d tile images found no macro model, first %s",
                     missed.size(), missed[0]));
    end
    note($sformatf("wrote the route images into the macro models' arrays, %0d words", total));

    // Read a sample back through the window, which decodes and corrects
    ids = '{TBL_ROUTE_ROOT4, TBL_ROUTE_ROOT6, TBL_ROUTE_BANK0, TBL_ROUTE_BANK0 + 1,
            TBL_ROUTE_BANK0 + 2, TBL_ROUTE_BANK0 + 3, TBL_ROUTE_BANK0 + 4, TBL_ROUTE_BANK0 + 5,
            TBL_ROUTE_RESULT};
    mismatches = 0;
    for (int i = 0; i < samples; i++) begin
      int unsigned r;
      int unsigned k;
      logic [63:0] data;
      logic [31:0] status;
      r = i % 9;
      if (addrs[r].size() == 0) continue;
      k = $urandom_range(addrs[r].size() - 1, 0);
      table_read(ids[r], addrs[r][k], data, status);
      checks++;
      if (status != 0 || backdoor_word_t'(data) != words[r][k]) begin
        if (mismatches++ < 5) begin
          int unsigned found_at;
          found_at = '1;
          foreach (words[q]) foreach (words[q][j]) if (words[q][j] == backdoor_word_t'(data)) begin
            found_at = addrs[q][j];
            note($sformatf("  that word was written to RAM %0d word %0d", q, found_at));
          end
          fail($sformatf("table %0d word %0d reads 0x%016x status %0d, written 0x%016x%s", ids[r],
                         addrs[r][k], data, status, 64'(words[r][k]),
                         found_at == '1 ? "" : $sformatf(", the word written to %0d", found_at)));
        end
      end
    end
    note($sformatf("read back %0d sampled words, %0d mismatches", samples, mismatches));
  endtask

  function int unsigned max_bank_words();
    int unsigned most;
    most = builder.result_next;
    foreach (builder.bank_next[b]) if (builder.bank_next[b] > most) most = builder.bank_next[b];
    return most;
  endfunction

  // Full route tables: distinct IPv4 and IPv6 prefixes over every port and interface, with
  // host_share percent of the IPv6 prefixes at /128 and the rest from /16 to /64
  function void make_full_routes(int unsigned count4, int unsigned count6, int unsigned host_share);
    route_t route;
    mzp_route_result_t result;
    bit taken[logic [135:0]];
    int unsigned made;
    model.routes.delete();
    model.routes_changed();
    routes_to[0].delete();
    routes_to[1].delete();
    made = 0;
    while (made < count4 + count6) begin
      bit v6;
      int unsigned pick;
      v6 = made >= count4;
      route.v6 = v6;
      pick = $urandom_range(99, 0);
      if (!v6) begin
        if (pick < 5) route.len = $urandom_range(12, 8);
        else if (pick < 45) route.len = 24;
        else if (pick < 70) route.len = 32;
        else route.len = $urandom_range(31, 13);
      end else begin
        if (pick < host_share) route.len = 128;
        else if (pick < host_share + (100 - host_share) / 2) route.len = 48 + 16 * $urandom_range(1, 0);
        else route.len = $urandom_range(64, 16);
      end
      route.addr = {$urandom, $urandom, $urandom, $urandom};
      if (v6) route.addr[127:125] = 3'b001;
      route.addr &= builder.prefix_mask(route.len);
      if (taken.exists({route.v6, route.len[6:0], route.addr})) continue;
      taken[{route.v6, route.len[6:0], route.addr}] = 1'b1;
      result = '0;
      result.out_port = PORT_W'(made % cfg.num_fab_ports);
      result.out_if = IF_W'((made / cfg.num_fab_ports) % cfg.num_if);
      result.cls_valid = ($urandom_range(3, 0) == 0);
      result.cls = CLASS_W'($urandom_range(7, 0));
      result.action = RT_FORWARD;
      route.result = 35'(result);
      model.routes.push_back(route);
      made++;
    end

    // Default routes of both families
    route.len = 0;
    route.addr = '0;
    result = '0;
    result.out_port = PORT_W'(cfg.num_fab_ports - 1);
    result.action = RT_FORWARD;
    route.result = 35'(result);
    route.v6 = 1'b0;
    model.routes.push_front(route);
    route.v6 = 1'b1;
    model.routes.push_front(route);
  endfunction

  // Chunk conservation through the buffer manager's registers, and the descriptors of the queue
  // manager, once the block has come to rest
  task check_chunks(string what, bit check_leaks = 1'b1, int unsigned held = 0,
                    int unsigned held_desc = 0);
    logic [31:0] free0, free1, cached0, cached1, ring0, ring1, chained, leaked;
    logic [31:0] free_desc, queued_desc, leaked_desc;
    int unsigned polls;
    if (!has("bufmgr")) return;
    polls = 0;
    do begin
      repeat (50) @(posedge ctl.clk);
      read(regs.find("bufmgr", "CHAINED"), chained);
      read(regs.find("bufmgr", "LEAKED"), leaked);
    end while (chained > REASM_POOL_CHUNKS + held && ++polls < 200);
    read(regs.find("bufmgr", "FREE0"), free0);
    read(regs.find("bufmgr", "FREE1"), free1);
    read(regs.find("bufmgr", "CACHED0"), cached0);
    read(regs.find("bufmgr", "CACHED1"), cached1);
    read(regs.find("bufmgr", "RING0"), ring0);
    read(regs.find("bufmgr", "RING1"), ring1);
    read(regs.find("bufmgr", "CHAINED"), chained);
    read(regs.find("bufmgr", "LEAKED"), leaked);
    note($sformatf({"%s: chunks free %0d + %0d (cached %0d + %0d, ring %0d + %0d), chained %0d, ",
                    "leaked %0d"}, what, free0, free1, cached0, cached1, ring0, ring1, chained,
                   leaked));
    checks += 6;
    if (free0 + free1 + chained + leaked != cfg.num_chunks) begin
      fail($sformatf("%s: free, chained and leaked chunks add up to %0d, not %0d", what,
                     free0 + free1 + chained + leaked, cfg.num_chunks));
    end
    if (cached0 + ring0 > free0 || cached1 + ring1 > free1) begin
      fail($sformatf("%s: cached and ring chunks exceed the free count of a channel", what));
    end
    if (chained > REASM_POOL_CHUNKS + held || chained < held) begin
      fail($sformatf("%s: %0d chunks still chained at rest, the pools hold at most %0d and %0d are lost in queues",
                     what, chained, REASM_POOL_CHUNKS, held));
    end
    if (check_leaks && leaked != leaks_expected) begin
      fail($sformatf("%s: %0d chunks leaked, expected %0d", what, leaked, leaks_expected));
    end
    if (has("qm")) begin
      read(regs.find("qm", "FREE_DESC"), free_desc);
      read(regs.find("qm", "QUEUED_DESC"), queued_desc);
      read(regs.find("qm", "LEAKED_DESC"), leaked_desc);
      checks += 2;
      if (queued_desc != 0) fail($sformatf("%s: %0d descriptors still queued at rest", what,
                                           queued_desc));
      checks++;
      if (leaked_desc != held_desc) begin
        fail($sformatf("%s: %0d descriptors leaked, expected %0d", what, leaked_desc, held_desc));
      end
      if (free_desc + queued_desc + leaked_desc != cfg.num_desc) begin
        fail($sformatf("%s: free, queued and leaked descriptors add up to %0d, not %0d", what,
                       free_desc + queued_desc + leaked_desc, cfg.num_desc));
      end
    end
  endtask

  // Throughput and latency of a run
  function void report_rates(string what);
    real rate;
    rate = rate_of(line_in.sent_bytes, line_in.first_cycle, line_in.last_cycle);
    note($sformatf("%s: line input %.2f Gb/s over %0d packets", what, rate, line_in.sent_packets));
    rate = rate_of(fabric.sent_bytes, fabric.first_send, fabric.last_send);
    note($sformatf("%s: fabric input %.2f Gb/s over %0d cells", what, rate, fabric.cells_sent));
    foreach (sb.out_bytes[dest]) begin
      rate = rate_of(sb.out_bytes[dest], sb.out_first[dest], sb.out_last[dest]);
      note($sformatf("%s: %s output %.2f Gb/s of datagrams", what, sb.dest_name(dest), rate));
    end
    if (sb.latency_count > 0) begin
      note($sformatf("%s: latency line in to fabric out %0d min, %0d mean, %0d max cycles", what,
                     sb.latency_min, sb.latency_sum / sb.latency_count, sb.latency_max));
    end
  endfunction

  // Software set-up of the unicast path
  task configure();
    wait_init();
    if (has("memport")) begin
      write_reg("memport", "CHUNK_BASE0", 32'h0000_0000);
      write_reg("memport", "CHUNK_BASE1", 32'h0000_0000);
      write_reg("memport", "RING_BASE0", 32'h0100_0000);
      write_reg("memport", "RING_BASE1", 32'h0100_0000);
    end
    if (has("oseg")) write_reg("oseg", "PORT_ID", OWN_PORT);
    model.port_id   = OWN_PORT;
    fabric.own_port = model.port_id;
    if (has("resolve")) begin
      for (int r = 0; r < 8; r++) begin
        logic [31:0] value;
        value = '0;
        for (int j = 0; j < 8; j++) begin
          model.class_map[r*8+j] = $urandom_range(7, 0);
          value[4*j+:3] = 3'(model.class_map[r*8+j]);
        end
        write_reg("resolve", $sformatf("CLASS_MAP%0d", r), value);
      end
      write_reg("resolve", "NOROUTE_ACTION", model.noroute_to_proc);
    end
    if (has("route")) begin
      if (route_backdoor) load_routes_backdoor();
      else load_routes();
    end
  endtask

  // First packet of a flow, which later packets of the flow copy
  function mzp_packet flow_packet(string name, bit v6_allowed, int unsigned in_if);
    string kinds[$];
    mzp_packet pkt;
    if (!flow_base.exists(name)) begin
      if (v6_allowed) kinds = '{"tcp4", "udp4", "icmp4", "tcp6", "udp6", "icmp6"};
      else kinds = '{"tcp4", "udp4", "icmp4"};
      flow_base[name] = make_packet(kinds[$urandom_range(kinds.size()-1, 0)], 128, in_if);
    end
    pkt = flow_base[name].copy();
    pkt.kind = $sformatf("%s flow %s", flow_base[name].kind, name);
    return pkt;
  endfunction

  function void size_packet(mzp_packet pkt, int unsigned size);
    if (pkt.version() == 6 && size < 100) size = 100;
    pkt.resize(size, $urandom);
    pkt.fix_lengths();
    pkt.stamp(next_id++);
  endfunction

  // Offer ingress traffic on the line at a rate in Gb/s, over a fixed set of flows
  function void ingress_traffic(int unsigned count, int unsigned sizes[$], real gbps,
                                int unsigned error_pct);
    line_in.bytes_per_cycle = gbps * 1.0e9 / 8.0 / 80.0e6;
    for (int i = 0; i < count; i++) begin
      mzp_packet pkt;
      string name;
      int unsigned size;
      int unsigned flow;
      size = sizes[i%sizes.size()];
      flow = spread_flows ? i % flow_count : $urandom_range(flow_count - 1, 0);
      name = ingress_flow(flow, size >= 100);
      pkt = flow_packet(name, size >= 100, 0);
      size_packet(pkt, size);
      if ($urandom_range(99, 0) < error_pct) add_error(pkt);
      expect_packet(pkt, model.ingress_input(pkt, SRC_LINE));
      line_in.send(pkt);
    end
  endfunction

  // Predict every copy of a packet. A packet of one copy at most is checked against the whole
  // header that output segmentation rebuilds.
  function void expect_packet(mzp_packet pkt, class_input_t in);
    mzp_class_expect answer;
    answer = model.predict(pkt, in);
    if (answer.copies.size() > 1) sb.add_copies(answer);
    else sb.add(model.departure(answer, in));
  endfunction

  // Name of an ingress flow, made and routed on first use
  function string ingress_flow(int unsigned flow, bit big);
    string name;
    mzp_packet pkt;
    name = $sformatf("in%0d.%0d", flow, !big);
    if (!flow_base.exists(name)) begin
      if (spread_flows) begin
        pkt = flow_packet(name, big, flow % cfg.num_if);
        route_destination_to(flow_base[name], flow % cfg.num_fab_ports);
      end else begin
        pkt = flow_packet(name, big, $urandom_range(cfg.num_if - 1, 0));
        route_destination(flow_base[name]);
      end
    end
    return name;
  endfunction

  // Name of an egress flow, with the header that its cells carry, made on first use
  function string egress_flow(int unsigned flow, bit big);
    string name;
    mzp_packet pkt;
    mzp_ih_t ih;
    name = $sformatf("out%0d.%0d", flow, !big);
    pkt  = flow_packet(name, big, 0);
    if (!flow_ih.exists(name)) begin
      ih = '0;
      ih.src = SRC_LINE;
      ih.cmd = CMD_EGRESS;
      ih.in_port = PORT_W'($urandom_range(cfg.num_fab_ports - 1, 1));
      ih.in_if = IF_W'($urandom_range(255, 0));
      ih.out_port = PORT_W'(model.port_id);
      ih.out_if = IF_W'(spread_flows ? flow % cfg.num_if : $urandom_range(cfg.num_if - 1, 0));
      ih.cls = CLASS_W'($urandom_range(7, 0));
      ih.flow_hash = HASH_W'($urandom);
      flow_ih[name] = ih;
    end
    return name;
  endfunction

  // Send a packet under a random route of its own family
  function void route_destination(mzp_packet pkt);
    int unsigned picks[$];
    int unsigned pick;
    logic [127:0] dst;
    foreach (model.routes[i]) if (model.routes[i].v6 == (pkt.version() == 6)) picks.push_back(i);
    if (picks.size() == 0) return;
    pick = picks[$urandom_range(picks.size()-1, 0)];
    dst  = {$urandom, $urandom, $urandom, $urandom};
    dst  = (dst & ~builder.prefix_mask(model.routes[pick].len)) | model.routes[pick].addr;
    set_destination(pkt, dst);
  endfunction

  // Send a packet under a random route of its own family toward one port, or any port if none
  function void route_destination_to(mzp_packet pkt, int unsigned port);
    int unsigned fam;
    int unsigned pick;
    logic [127:0] dst;
    fam = pkt.version() == 6;
    if (routes_to[fam].size() == 0) begin
      foreach (model.routes[i]) begin
        mzp_route_result_t result;
        result = mzp_route_result_t'(model.routes[i].result);
        if (model.routes[i].len != 0) routes_to[model.routes[i].v6][result.out_port].push_back(i);
      end
    end
    if (!routes_to[fam].exists(port) || routes_to[fam][port].size() == 0) begin
      route_destination(pkt);
      return;
    end
    pick = routes_to[fam][port][$urandom_range(routes_to[fam][port].size()-1, 0)];
    dst  = {$urandom, $urandom, $urandom, $urandom};
    dst  = (dst & ~builder.prefix_mask(model.routes[pick].len)) | model.routes[pick].addr;
    set_destination(pkt, dst);
  endfunction

  // Break one rule of the reassembly checks
  function void add_error(mzp_packet pkt);
    bit v4;
    int unsigned rule;
    v4   = pkt.version() == 4;
    rule = $urandom_range(6, 0);
    case (rule)
      0: begin
        pkt.abort = 1'b1;
        pkt.abort_beat = $urandom_range((pkt.size() - 1) / (LINE_DATA_W / 8), 0);
      end
      1: begin
        if (v4) pkt.data[10] ^= 8'h01;
        else pkt.data[0] = (pkt.data[0] & 8'h0F) | 8'h50;
      end
      2: pkt.data[0] = (pkt.data[0] & 8'h0F) | 8'h70;
      3: begin
        if (v4) begin
          pkt.put16(2, pkt.size() + 8);
          pkt.put16(10, pkt.ipv4_checksum());
        end else begin
          pkt.put16(4, pkt.size() - 40 + 8);
        end
      end
      4: begin
        if (v4) begin
          pkt.put16(2, pkt.size() - 8);
          pkt.put16(10, pkt.ipv4_checksum());
        end else begin
          pkt.put16(4, pkt.size() - 40 - 8);
        end
      end
      5: begin
        pkt.resize(MAX_PKT_BYTES + 1 + $urandom_range(64, 0), $urandom);
        pkt.fix_lengths();
        pkt.stamp(pkt.id);
      end
      default: begin
        if (v4) pkt.data[0] = 8'h44;
        else pkt.data[0] = (pkt.data[0] & 8'h0F) | 8'h00;
      end
    endcase
    pkt.kind = {pkt.kind, " with an error"};
  endfunction

  // Offer egress traffic from the fabric toward the line interfaces
  function void egress_traffic(int unsigned count, int unsigned sizes[$]);
    for (int i = 0; i < count; i++) begin
      mzp_packet pkt;
      mzp_ih_t ih;
      string name;
      int unsigned size;
      int unsigned flow;
      size = sizes[i%sizes.size()];
      flow = $urandom_range(flow_count - 1, 0);
      name = egress_flow(flow, size >= 100);
      pkt  = flow_packet(name, size >= 100, 0);
      size_packet(pkt, size);
      ih = flow_ih[name];
      ih.timestamp = TS_W'($urandom);
      expect_packet(pkt, model.egress_input(ih.out_if, model.fabric_origin(ih.in_port, ih.cls)));
      fabric.send(ih.in_port, ih.cls, ih, pkt);
    end
  endfunction

  // Processor packets: an IH, then the datagram, in 64-bit beats
  function void send_proc(mzp_ih_t ih, mzp_packet pkt);
    mzp_packet framed;
    logic [127:0] bits;
    ih.len = LEN_W'(pkt.size());
    ih.src = SRC_PROC;
    bits = ih;
    framed = new();
    framed.id = pkt.id;
    framed.in_if = 0;
    for (int i = 0; i < IH_BYTES; i++) framed.data.push_back(bits[8*i+:8]);
    foreach (pkt.data[i]) framed.data.push_back(pkt.data[i]);
    proc_in.send(framed);
  endfunction

  function void proc_traffic(int unsigned count, int unsigned sizes[$]);
    for (int i = 0; i < count; i++) begin
      mzp_packet pkt;
      mzp_ih_t ih;
      int unsigned size;
      size = sizes[i%sizes.size()];
      pkt = make_packet(size < 100 ? "udp4" : "udp6", size, 0);
      ih = '0;
      ih.in_if = IF_W'($urandom_range(cfg.num_if - 1, 0));
      ih.out_if = IF_W'($urandom_range(cfg.num_if - 1, 0));
      case ($urandom_range(
          4, 0
      ))
        0: ih.cmd = CMD_INGRESS;
        1: ih.cmd = CMD_EGRESS;
        2: begin
          ih.cmd = CMD_DIRECT;
          ih.qkind = QK_VOQ;
          ih.qindex = QIDX_W'($urandom_range(cfg.num_fab_ports * 8 - 1, 8));
        end
        3: begin
          ih.cmd = CMD_DIRECT;
          ih.qkind = QK_BE;
          ih.qindex = QIDX_W'($urandom_range(cfg.num_if * 4 - 1, 0));
        end
        default: begin
          ih.cmd = CMD_DIRECT;
          ih.qkind = QK_PROC;
          ih.qindex = QIDX_W'($urandom_range(cfg.num_proc_queues - 1, 0));
        end
      endcase
      sb.add(model.predict_proc(pkt, ih));
      send_proc(ih, pkt);
    end
  endfunction

  // Return one window credit for every packet the processor has taken
  task proc_credits();
    fork
      forever begin
        @(posedge ctl.clk);
        while (proc_adapter.credits_due.size() > 0) begin
          mzp_packet pkt;
          mzp_ih_t   ih;
          pkt = make_packet("udp4", 64, 0);
          ih = '0;
          ih.cmd = CMD_CREDIT;
          ih.credit_queue = PQ_W'(proc_adapter.credits_due.pop_front());
          ih.credit_count = 1;
          sb.add(model.predict_proc(pkt, ih));
          send_proc(ih, pkt);
        end
      end
    join_none
  endtask

  // Wait until every prediction has left, or nothing has moved for a while
  task drain(int unsigned quiet_cycles = 4000);
    longint unsigned last;
    longint unsigned start;
    start = cycle;
    forever begin
      @(posedge ctl.clk);
      if (sb.outstanding() == 0 && line_in.idle() && fabric.idle() && proc_in.idle()) break;
      last = (sb.last_progress > start) ? sb.last_progress : start;
      if (line_in.last_cycle > last) last = line_in.last_cycle;
      if (proc_in.last_cycle > last) last = proc_in.last_cycle;
      if (fabric.last_activity > last) last = fabric.last_activity;
      if (cycle > last + quiet_cycles) begin
        note($sformatf(
             "nothing moved for %0d cycles, %0d packets outstanding", quiet_cycles, sb.outstanding()
             ));
        break;
      end
    end
    repeat (200) @(posedge ctl.clk);
  endtask

  function void write_summary();
    int fd;
    fd = $fopen("line_tx.expect", "w");
    if (fd == 0) return;
    $fwrite(fd, "packets %0d\n", sb.pcap.count);
    foreach (sb.protocols[name]) $fwrite(fd, "%s %0d\n", name, sb.protocols[name]);
    $fclose(fd);
  endfunction

  // Dissect the line capture with the independent script
  function void check_pcap();
    int status;
    sb.pcap.close();
    write_summary();
    status = $system("python3 dv/top/pcap_check.py line_tx.pcap line_tx.expect");
    checks++;
    if (status != 0) fail($sformatf("the capture check failed (status %0d)", status));
  endfunction

  // Self-check of the model's own algorithms
  task model_selftest();
    bytes_t text;
    logic [31:0] crc;
    logic [34:0] walked;
    logic [34:0] linear;
    bit hit_walk;
    bit hit_linear;
    int unsigned mismatches;
    mzp_fabric_model sender;
    mzp_fabric_model receiver;
    mzp_top_sb loop_sb;

    // CRC-32 check value of the polynomial without reflection
    text = '{"1", "2", "3", "4", "5", "6", "7", "8", "9"};
    crc  = crc32(text);
    expect_eq(crc, 32'h0376_E6E7, "CRC-32 of \"123456789\"");

    // Worked example of the route lookup page: 10.1.2.0/23
    begin
      route_t example[$];
      route_t route;
      logic [63:0] node;
      route.v6 = 1'b0;
      route.len = 23;
      route.addr = {32'h0A01_0200, 96'h0};
      route.result = 35'h155;
      example.push_back(route);
      builder.build(example);
      checks++;
      if (!builder.root[0].exists(160) || !builder.root[0][160][16]) begin
        fail("example: IPv4 root entry 160 has no child");
      end else begin
        node = builder.bank[0][builder.root[0][160][15:0]];
        checks++;
        if (node[30:15] != 16'h0002)
          fail($sformatf("example: level-0 external 0x%04x", node[30:15]));
        node = builder.bank[1][node[46:31]];
        checks++;
        if (node[30:15] != 16'h0001)
          fail($sformatf("example: level-1 external 0x%04x", node[30:15]));
        node = builder.bank[2][node[46:31]];
        checks++;
        if (node[14:0] != 15'h0100) fail($sformatf("example: level-2 internal 0x%04x", node[14:0]));
        checks++;
        if (builder.result_mem[node[62:47]] != 35'h155) fail("example: result word misplaced");
      end
    end

    // Tree images against the linear match, for random and edge addresses
    make_routes(300);
    builder.build(model.routes);
    mismatches = 0;
    for (int i = 0; i < 6000; i++) begin
      route_t route;
      logic [127:0] addr;
      route = model.routes[$urandom_range(model.routes.size()-1, 0)];
      addr  = {$urandom, $urandom, $urandom, $urandom};
      if (i % 2 == 0) addr = (addr & ~builder.prefix_mask(route.len)) | route.addr;
      if (!route.v6) addr[95:0] = '0;
      hit_walk   = builder.walk(addr, route.v6, walked);
      hit_linear = model.lookup(addr, route.v6, linear);
      checks++;
      if (hit_walk != hit_linear || walked != linear) begin
        if (mismatches++ < 5) begin
          fail($sformatf(
               "route %s %032x: tree %0d/%09x, linear %0d/%09x",
               route.v6 ? "v6" : "v4",
               addr,
               hit_walk,
               walked,
               hit_linear,
               linear
               ));
        end
      end
    end
    note($sformatf(
         "route images: %0d words for %0d prefixes, %0d mismatches",
         builder.words_used(),
         model.routes.size(),
         mismatches
         ));

    // Cells packed by one fabric model and checked by another
    loop_sb = new();
    sender = new(null, loop_sb, 4);
    receiver = new(null, loop_sb, 4);
    sender.own_port = 2;
    receiver.own_port = 3;
    receiver.tx_credits[2] = 100000;
    for (int i = 0; i < 200; i++) begin
      mzp_packet pkt;
      mzp_ih_t   ih;
      mzp_expect exp;
      pkt = make_packet(i % 2 ? "udp6" : "tcp4", $urandom_range(300, 100), 0);
      ih = '0;
      ih.out_port = 2;
      ih.cls = CLASS_W'(i % 3);
      exp = new();
      exp.pkt = pkt;
      exp.dest = DEST_FABRIC;
      exp.port = 2;
      exp.ih = ih;
      exp.ih.len = LEN_W'(pkt.size());
      exp.check_ih = 1'b0;
      exp.flow = $sformatf("loop%0d", i % 3);
      loop_sb.add(exp);
      sender.send(3, ih.cls, ih, pkt);
    end
    foreach (sender.pending[key]) begin
      while (sender.pending[key].size() > 0) sender.pack_burst(key);
    end
    foreach (sender.cells[i]) receiver.receive(sender.cells[i].hdr, sender.cells[i].data);
    loop_sb.final_check();
    checks++;
    if (loop_sb.errors != 0 || receiver.errors != 0) fail("fabric cells did not survive the loop");
    note($sformatf("fabric loop: %0d cells for 200 packets", sender.cells.size()));
  endtask

  // Capture path on its own: packets through the scoreboard into the pcap check
  task pcap_selftest();
    string kinds[$] = '{"tcp4", "udp4", "icmp4", "tcp6", "udp6", "icmp6"};
    int unsigned sizes[$] = '{64, 65, 100, 129, 1500, 9216};
    sb.pcap = new("line_tx.pcap");
    foreach (kinds[k]) begin
      foreach (sizes[z]) begin
        mzp_packet pkt;
        if (kinds[k][kinds[k].len()-1] == "6" && sizes[z] < 100) continue;
        pkt = make_packet(kinds[k], sizes[z], 0);
        sb.add(model.predict_egress(pkt, z, 1'b0));
        sb.observe(DEST_LINE, z, pkt.copy(), 1'b0, '0, 1'b0, cycle);
      end
    end
    sb.final_check();
    checks++;
    note($sformatf("wrote %0d packets to the capture", sb.pcap.count));
    check_pcap();
  endtask

  // Accepted rate in Gb/s between two cycles
  function real rate_of(longint unsigned bytes, longint unsigned first, longint unsigned last);
    if (last <= first) return 0.0;
    return real'(bytes) * 8.0 * 80.0e6 / real'(last - first) / 1.0e9;
  endfunction

  // The unicast tests
  task unicast(string mode);
    int unsigned sizes4[$] = '{64, 65, 129, 1500, 9216};
    int unsigned sizes6[$] = '{100, 129, 1500, 9216};
    int unsigned sizes[$];
    int unsigned count;
    int unsigned mean;
    real gbps;
    real rate;
    bit short_run;

    // Runs named after a build are short, with a few hundred packets each way
    short_run = (mode == "if16" || mode == "ports4" || mode == "ports32");
    gbps = 10.0;
    sizes = sizes4;
    if (mode == "64") sizes = '{64};
    else if (mode == "65") sizes = '{65};
    else if (mode == "129") sizes = '{129};
    else if (mode == "1500") sizes = '{1500};
    else if (mode == "9216") sizes = '{9216};
    else if (mode == "v6") sizes = sizes6;
    else if (short_run) sizes = '{64, 65, 129, 300, 576, 1500};

    // Size each run to about 10,000 cycles of line rate per direction, or 4,000 for the runs of one
    // size, whose rates the default build's tests measure with full tables over longer runs
    mean = 0;
    foreach (sizes[i]) mean += sizes[i];
    mean /= sizes.size();
    count = ((sizes.size() == 1) ? 4000 : 10000) * 15 / mean;
    if (count < 20) count = 20;
    watchdog = cycle + 400000;
    sb.pcap  = new("line_tx.pcap");

    // Only the mixed run writes the default routes, whose root words take most of the load time
    make_routes(64, mode == "mixed");
    configure();
    fabric.bytes_per_cycle = gbps * 1.0e9 / 8.0 / 80.0e6;

    // Give the line and fabric streams the whole reorder buffer, so that slow reads can hold
    // every read ID of a channel
    if (mode == "slow_dram") begin
      write_reg("memport", "SHARE_LINE", 128);
      write_reg("memport", "SHARE_FABRIC", 128);
      write_reg("memport", "SHARE_PROC", 0);
    end
    if (mode == "backpressure") begin
      line_out.ready_pct = 40;
      for (int d = 0; d < cfg.num_fab_ports; d++) fabric.credit_pct[d] = 30;
      fabric.credit_delay = 40;
      mem[0].ar_ready_pct = 40;
      mem[1].w_ready_pct  = 40;
    end
    if (mode == "slow_dram") begin
      foreach (mem[c]) begin
        mem[c].rd_latency_min = 800;
        mem[c].rd_latency_max = 1000;
      end
    end
    if (mode == "errors") begin
      sb.allow_bad = 1'b1;
      sb.allow_loss = 1'b1;
      mem[0].rd_error_pct = 2;
      mem[1].wr_error_pct = 2;
    end
    note($sformatf("offering %0d packets each way at %.1f Gb/s", count, gbps));
    ingress_traffic(count, sizes, gbps, (mode == "errors") ? 20 : 0);
    egress_traffic(count, sizes);
    if (mode == "proc") begin
      proc_credits();
      proc_traffic(count / 4 + 1, sizes6);
    end
    if (mode == "reset") begin
      repeat ($urandom_range(3000, 1000)) @(posedge ctl.clk);
      note("reset in mid-traffic");
      line_in.pending.delete();
      first_access("reset in mid-traffic", seed % 2);
      sb.abandon();
      configure();
      ingress_traffic(count, sizes, gbps, 0);
      egress_traffic(count, sizes);
    end
    drain();
    if (mode == "errors") sb.allowed_losses = mem[0].wr_errors + mem[1].wr_errors;
    sb.final_check();
    checks += sb.seen.num();
    note($sformatf(
         "left the block: %0d on the fabric, %0d on the line, %0d to the processor",
         sb.seen.exists(
             DEST_FABRIC
         ) ? sb.seen[DEST_FABRIC] : 0,
         sb.seen.exists(
             DEST_LINE
         ) ? sb.seen[DEST_LINE] : 0,
         sb.seen.exists(
             DEST_PROC
         ) ? sb.seen[DEST_PROC] : 0
         ));
    if (mode == "errors") begin
      note($sformatf("%0d packets marked bad, %0d lost to errors", sb.bad_packets, sb.lost));
    end else if (mode != "backpressure" && mode != "reset" && mode != "slow_dram") begin
      rate = rate_of(line_in.sent_bytes, line_in.first_cycle, line_in.last_cycle);
      note($sformatf("line input took %0d packets at %.2f Gb/s", line_in.sent_packets, rate));
      checks++;
      if (rate < gbps * 0.98)
        fail($sformatf("line input ran at %.2f Gb/s, offered %.1f", rate, gbps));
      rate = rate_of(fabric.sent_bytes, fabric.first_send, fabric.last_send);
      note($sformatf("fabric input took %0d cells at %.2f Gb/s of packets", fabric.cells_sent, rate
           ));
      checks++;
      if (rate < gbps * 0.98)
        fail($sformatf("fabric input ran at %.2f Gb/s, offered %.1f", rate, gbps));
      note($sformatf(
           "line output sent %0d beats, fabric output %0d cells", line_out.beats, fabric.cells_seen
           ));
    end
    report_rates({"unicast ", mode});
    check_chunks({"unicast ", mode}, mode != "errors");
    check_pcap();
  endtask

  task finish();
    check_stats();
    if (failures == 0 && sb.errors != 0) first_failure = sb.first_error;
    failures += sb.errors + line_out.errors + proc_out.errors;
    if (failures != 0 && first_failure == "") first_failure = "a monitor reported an error";
    if (failures == 0 && checks == 0) fail("no check was made");
    if (failures == 0) begin
      $display("[%0d] %0d checks made", cycle, checks);
      $display("PASS top_%s", test);
      $finish;
    end else begin
      $display("FAIL top_%s: %s (%0d failures in %0d checks)", test, first_failure, failures,
               checks);
      $fatal(1, "top_%s failed", test);
    end
  endtask

  // Counters of the statistics engine against its model, at the end of every test with traffic
  task check_stats();
    logic [31:0] status;
    int unsigned polls;
    if (stats.skip || stats.events == 0 || !has("stats")) return;
    stats.skip = 1'b1;
    if (watchdog < cycle + 200000) watchdog = cycle + 200000;
    polls = 0;
    do begin
      read(regs.find("ctrl", "STATUS"), status);
      repeat (4) @(posedge ctl.clk);
    end while (!status[0] && ++polls < 20000);
    stats.check(this);
  endtask

  task run_test();
    load_regs();
    load_templates();
    start();
    if (test == "model") begin
      model_selftest();
      finish();
    end
    if (test == "pcap") begin
      pcap_selftest();
      finish();
    end
    reset();
    case (test)
      "regs": begin
        wait_init();
        check_reset_values();
        check_access_rules();
        check_read_write();
        check_window();
        check_irq();
      end
      "init": begin
        check_init_gate();
      end
      "first_access": begin
        wait_init();
        first_access("read after reset");
        wait_init();
        first_access("write after reset", 1'b1);
        wait_init();
        check_reset_values();
      end
      "reset_activity": begin
        wait_init();
        for (int i = 0; i < 4; i++) reset_in_activity(i % 2, i == 3);
        check_reset_values();
      end
      "random_start": begin
        check_init_gate();
        check_reset_values();
      end
      default: begin
        if (test.len() > 7 && test.substr(0, 6) == "errors_") begin
          mzp_top_errors error_tests;
          error_tests = new(this);
          error_tests.run(test.substr(7, test.len() - 1));
        end else if (test.len() > 5 && test.substr(0, 4) == "full_") begin
          mzp_top_full full_tests;
          full_tests = new(this);
          full_tests.run(test.substr(5, test.len() - 1));
        end else if (test.len() > 7 && test.substr(0, 6) == "review_") begin
          mzp_top_review review_tests;
          review_tests = new(this);
          review_tests.run(test.substr(7, test.len() - 1));
        end else if (test.len() > 11 && test.substr(0, 10) == "congestion_") begin
          mzp_top_congestion congestion_tests;
          congestion_tests = new(this);
          congestion_tests.run(test.substr(11, test.len() - 1));
        end else if (test == "qstate_errors") begin
          mzp_top_qstate_errors qstate_test;
          qstate_test = new(this);
          qstate_test.run_all();
        end else if (test.len() > 11 && test.substr(0, 10) == "ram_errors_") begin
          mzp_top_ram_errors ram_tests;
          ram_tests = new(this);
          ram_tests.run(test.substr(11, test.len() - 1));
        end else if (test.len() > 6 && test.substr(0, 5) == "class_") begin
          mzp_top_class class_tests;
          class_tests = new(this);
          class_tests.run(test.substr(6, test.len() - 1));
        end else if (test.len() > 5 && test.substr(0, 4) == "xchg_") begin
          mzp_top_xchg xchg_tests;
          xchg_tests = new(this);
          xchg_tests.run(test.substr(5, test.len() - 1));
        end else if (test.len() > 4 && test.substr(0, 3) == "upd_") begin
          mzp_top_updates update_tests;
          update_tests = new(this);
          update_tests.run(test.substr(4, test.len() - 1));
        end else if (test.len() > 6 && test.substr(0, 5) == "sched_") begin
          mzp_top_sched sched_tests;
          sched_tests = new(this);
          sched_tests.run(test.substr(6, test.len() - 1));
        end else if (test.len() > 6 && test.substr(0, 5) == "reasm_") begin
          mzp_top_reasm reasm_tests;
          reasm_tests = new(this);
          reasm_tests.run(test.substr(6, test.len() - 1));
        end else if (test.len() > 8 && test.substr(0, 7) == "unicast_") begin
          if (!unicast_path_built() && !$test$plusargs("force")) begin
            fail("the unicast path is not built in the top");
          end else unicast(test.substr(8, test.len() - 1));
        end else begin
          fail($sformatf("unknown test %s", test));
        end
      end
    endcase
    finish();
  endtask
endclass
