// Error tests of the top level

// Receiver of one fabric stream, as the Fabric cells section describes it
class mzp_stream_rx;
  int unsigned expect_seq;
  bit open;
  bytes_t bytes;
  int unsigned need;
  int unsigned fabric_drops;
  int unsigned overlength_drops;
  int unsigned timeouts;
  mzp_packet delivered[$];

  function new();
    expect_seq = 0;
    open = 1'b0;
    need = 0;
    fabric_drops = 0;
    overlength_drops = 0;
    timeouts = 0;
  endfunction

  function void drop_open();
    if (open) fabric_drops++;
    open = 1'b0;
  endfunction

  function void close_packet();
    mzp_packet pkt;
    pkt = new();
    for (int i = IH_BYTES; i < need; i++) pkt.data.push_back(bytes[i]);
    pkt.id = pkt.read_stamp();
    delivered.push_back(pkt);
    open = 1'b0;
  endfunction

  function void take(mzp_cell_hdr_t hdr, logic [CELL_DATA_W-1:0] data);
    logic [127:0] slot_bits;
    mzp_ih_t ih;

    // A gap or a bad cell ends the packet in progress
    if (int'(hdr.seq) != expect_seq) drop_open();
    expect_seq = (int'(hdr.seq) + 1) % 256;
    if (hdr.err) drop_open();

    // Walk the slots
    for (int slot = 0; slot < SLOTS_PER_CELL; slot++) begin
      slot_bits = data[128*slot+:128];
      if (hdr.sop && int'(hdr.sop_slot) == slot) begin
        drop_open();
        ih = slot_bits;
        if (hdr.err) begin
          fabric_drops++;
        end else if (ih.len > MAX_PKT_BYTES) begin
          overlength_drops++;
        end else begin
          open = 1'b1;
          need = IH_BYTES + ih.len;
          bytes.delete();
          for (int i = 0; i < IH_BYTES; i++) bytes.push_back(slot_bits[8*i+:8]);
        end
      end else if (open) begin
        for (int i = 0; i < SLOT_BYTES && bytes.size() < need; i++) begin
          bytes.push_back(slot_bits[8*i+:8]);
        end
        if (bytes.size() >= need) close_packet();
      end
    end
  endfunction

  // The context's time-out after the stream went quiet
  function void expire();
    if (open) timeouts++;
    open = 1'b0;
  endfunction
endclass

// One fabric stream packed by the test, so that cells can be lost, marked or cut
class mzp_crafted_stream;
  int unsigned src;
  int unsigned cls;
  mzp_packet pkts[$];
  mzp_ih_t ihs[$];
  cell_t cells[$];
  bit lost[$];

  function new(int unsigned src, int unsigned cls);
    this.src = src;
    this.cls = cls;
  endfunction

  function void add(mzp_ih_t ih, mzp_packet pkt);
    pkts.push_back(pkt);
    ihs.push_back(ih);
  endfunction

  function void close_cell(int unsigned own_port, logic [CELL_DATA_W-1:0] data, bit has_sop,
                           int unsigned sop_slot, int unsigned weight);
    mzp_cell_hdr_t hdr;
    cell_t item;
    hdr = '0;
    hdr.ctype = CELL_DATA;
    hdr.dst = PORT_W'(own_port);
    hdr.src = PORT_W'(src);
    hdr.cls = CLASS_W'(cls);
    hdr.sop = has_sop;
    hdr.sop_slot = 2'(sop_slot);
    item.hdr = hdr;
    item.data = data;
    item.weight = weight;
    cells.push_back(item);
    lost.push_back(1'b0);
  endfunction

  // Pack every packet back to back at 16-byte slots, one start per cell
  function void pack(int unsigned own_port);
    logic [CELL_DATA_W-1:0] data;
    logic [127:0] ih_bits;
    bytes_t bytes;
    bit has_sop;
    int unsigned slot;
    int unsigned sop_slot;
    int unsigned at;
    int unsigned weight;
    cells.delete();
    lost.delete();
    data = '0;
    has_sop = 1'b0;
    slot = 0;
    sop_slot = 0;
    weight = 0;
    foreach (pkts[p]) begin
      ih_bits = ihs[p];
      bytes.delete();
      for (int i = 0; i < IH_BYTES; i++) bytes.push_back(ih_bits[8*i+:8]);
      foreach (pkts[p].data[i]) bytes.push_back(pkts[p].data[i]);
      if (has_sop || slot == SLOTS_PER_CELL) begin
        close_cell(own_port, data, has_sop, sop_slot, weight);
        data = '0;
        has_sop = 1'b0;
        slot = 0;
        weight = 0;
      end
      has_sop  = 1'b1;
      sop_slot = slot;
      weight += pkts[p].size();
      at = 0;
      while (at < bytes.size()) begin
        if (slot == SLOTS_PER_CELL) begin
          close_cell(own_port, data, has_sop, sop_slot, weight);
          data = '0;
          has_sop = 1'b0;
          slot = 0;
          weight = 0;
        end
        for (int i = 0; i < SLOT_BYTES && at + i < bytes.size(); i++) begin
          data[8*(slot*SLOT_BYTES+i)+:8] = bytes[at+i];
        end
        at += SLOT_BYTES;
        slot++;
      end
    end
    if (slot > 0) close_cell(own_port, data, has_sop, sop_slot, weight);
  endfunction

  // Indexes of the cells that hold a start, or of all cells, inside a range
  function void cell_choices(bit starts_only, int unsigned first, int unsigned last,
                             ref int unsigned picks[$]);
    picks.delete();
    for (int i = first; i <= last && i < cells.size(); i++) begin
      if (!starts_only || cells[i].hdr[22]) picks.push_back(i);
    end
  endfunction
endclass

// Shared stimulus and checks of the error and review tests
class mzp_top_case;
  mzp_top_env env;
  mzp_top_model model;
  mzp_top_sb sb;
  mzp_packet originals[int unsigned];
  mzp_ih_t original_ih[int unsigned];
  mzp_stream_rx receivers[int unsigned];

  function new(mzp_top_env env);
    this.env = env;
    this.model = env.model;
    this.sb = env.sb;
  endfunction

  task wait_cycles(int unsigned count);
    repeat (count) @(posedge env.ctl.clk);
  endtask

  // Routes without default prefixes, the software set-up and the traffic rate
  task prepare(int unsigned route_count = 48, real gbps = 10.0);
    sb.pcap = new("line_tx.pcap");
    env.make_routes(route_count, 1'b0);
    env.configure();
    env.line_in.bytes_per_cycle = gbps * 1.0e9 / 8.0 / 80.0e6;
    env.fabric.bytes_per_cycle  = gbps * 1.0e9 / 8.0 / 80.0e6;
  endtask

  // A line packet of a random kind of one family (4 or 6, 0 for either) under a route of it
  function mzp_packet line_packet(int unsigned size, int unsigned in_if, int unsigned family = 0);
    string kinds[$];
    mzp_packet pkt;
    if (family == 4 || size < 100) kinds = '{"tcp4", "udp4", "icmp4"};
    else if (family == 6) kinds = '{"tcp6", "udp6", "icmp6"};
    else kinds = '{"tcp4", "udp4", "icmp4", "tcp6", "udp6", "icmp6"};
    pkt = env.make_packet(kinds[$urandom_range(kinds.size()-1, 0)], size, in_if);
    env.route_destination(pkt);
    return pkt;
  endfunction

  function void send_line(mzp_packet pkt);
    env.expect_packet(pkt, model.ingress_input(pkt, SRC_LINE));
    env.line_in.send(pkt);
  endfunction

  // A datagram for the egress direction, with a random destination so that its flow is its own
  function mzp_packet egress_packet(int unsigned size);
    mzp_packet pkt;
    pkt = line_packet(size, 0);
    env.set_destination(pkt, {$urandom, $urandom, $urandom, $urandom});
    return pkt;
  endfunction

  function mzp_ih_t fabric_ih(int unsigned src, int unsigned cls, int unsigned out_if,
                              int unsigned len);
    mzp_ih_t ih;
    ih = '0;
    ih.len = LEN_W'(len);
    ih.src = SRC_LINE;
    ih.cmd = CMD_EGRESS;
    ih.in_port = PORT_W'(src);
    ih.in_if = IF_W'($urandom_range(255, 0));
    ih.out_port = PORT_W'(model.port_id);
    ih.out_if = IF_W'(out_if);
    ih.cls = CLASS_W'(cls);
    ih.flow_hash = HASH_W'($urandom);
    ih.timestamp = TS_W'($urandom);
    return ih;
  endfunction

  function void send_fabric(int unsigned src, int unsigned cls, mzp_packet pkt,
                            int unsigned out_if);
    env.expect_packet(pkt, model.egress_input(out_if, model.fabric_origin(src, cls)));
    env.fabric.send(src, cls, fabric_ih(src, cls, out_if, pkt.size()), pkt);
  endfunction

  // Processor packet with its IH, optionally claiming more bytes than it has or aborted
  function void send_proc(mzp_ih_t ih, mzp_packet pkt, int unsigned extra = 0, bit aborted = 1'b0);
    mzp_packet framed;
    logic [127:0] bits;
    ih.len = LEN_W'(pkt.size() + extra);
    ih.src = SRC_PROC;
    bits = ih;
    framed = new();
    framed.id = pkt.id;
    framed.in_if = 0;
    for (int i = 0; i < IH_BYTES; i++) framed.data.push_back(bits[8*i+:8]);
    foreach (pkt.data[i]) framed.data.push_back(pkt.data[i]);
    if (aborted) begin
      pkt.abort = 1'b1;
      framed.abort = 1'b1;
      framed.abort_beat = $urandom_range((framed.size() - 1) / (PROC_DATA_W / 8), 0);
    end
    sb.add(model.predict_proc(pkt, ih));
    env.proc_in.send(framed);
  endfunction

  // IH of a good processor packet to a best-effort queue or a VOQ
  function mzp_ih_t proc_direct_ih();
    mzp_ih_t ih;
    ih = '0;
    ih.cmd = CMD_DIRECT;
    ih.in_if = IF_W'(any_if());
    ih.out_if = IF_W'(any_if());
    if ($urandom_range(1, 0)) begin
      ih.qkind  = QK_VOQ;
      ih.qindex = QIDX_W'($urandom_range(env.cfg.num_fab_ports * 8 - 1, 8));
    end else begin
      ih.qkind  = QK_BE;
      ih.qindex = QIDX_W'($urandom_range(env.cfg.num_if * 4 - 1, 0));
    end
    return ih;
  endfunction

  // Background traffic: line ingress on the given interfaces, egress in the given classes
  function void background(int unsigned count, int unsigned interfaces[$], int unsigned classes,
                           int unsigned max_size = 1500);
    int unsigned sizes[$] = '{64, 65, 129, 300, 576, 1500};
    int unsigned size;
    for (int i = 0; i < count; i++) begin
      size = sizes[$urandom_range(sizes.size()-1, 0)];
      if (size > max_size) size = max_size;
      send_line(line_packet(size, interfaces[$urandom_range(interfaces.size()-1, 0)]));
      size = sizes[$urandom_range(sizes.size()-1, 0)];
      if (size > max_size) size = max_size;
      send_fabric(other_port(), $urandom_range(classes - 1, 0), egress_packet(size), any_if());
    end
  endfunction

  function void all_interfaces(ref int unsigned interfaces[$]);
    interfaces.delete();
    for (int i = 0; i < env.cfg.num_if; i++) interfaces.push_back(i);
  endfunction

  // Crafted fabric packets, remembered by their stamp
  function mzp_ih_t crafted_packet(mzp_crafted_stream stream, int unsigned size,
                                   int unsigned extra = 0);
    mzp_packet pkt;
    mzp_ih_t   ih;
    pkt = egress_packet(size);
    ih  = fabric_ih(stream.src, stream.cls, any_if(), pkt.size() + extra);
    stream.add(ih, pkt);
    originals[pkt.id]   = pkt;
    original_ih[pkt.id] = ih;
    return ih;
  endfunction

  // Number every cell that was not cut, send those not lost, and predict what the block keeps
  function void push_stream(mzp_crafted_stream stream, int unsigned sent_cells);
    int unsigned   key;
    int unsigned   fabric_before;
    int unsigned   overlength_before;
    mzp_stream_rx  rx;
    mzp_cell_hdr_t hdr;
    key = stream.src * 8 + stream.cls;
    if (!receivers.exists(key)) receivers[key] = new();
    rx = receivers[key];
    if (!env.fabric.tx_seq.exists(key)) env.fabric.tx_seq[key] = 0;
    fabric_before = rx.fabric_drops;
    overlength_before = rx.overlength_drops;
    for (int i = 0; i < sent_cells && i < stream.cells.size(); i++) begin
      hdr = stream.cells[i].hdr;
      hdr.seq = SEQ_W'(env.fabric.tx_seq[key]);
      env.fabric.tx_seq[key] = (env.fabric.tx_seq[key] + 1) % 256;
      if (stream.lost[i]) continue;
      stream.cells[i].hdr = hdr;
      env.fabric.cells.push_back(stream.cells[i]);
      env.fabric.cell_keys.push_back(key);
      rx.take(hdr, stream.cells[i].data);
    end
    for (int i = 0; i < rx.fabric_drops - fabric_before; i++) model.count_drop("fabric");
    for (int i = 0; i < rx.overlength_drops - overlength_before; i++) begin
      model.count_drop("over-length");
    end
    take_delivered(rx);
  endfunction

  function void take_delivered(mzp_stream_rx rx);
    while (rx.delivered.size() > 0) begin
      mzp_packet pkt;
      mzp_ih_t   ih;
      pkt = rx.delivered.pop_front();
      if (!originals.exists(pkt.id) || originals[pkt.id].data != pkt.data) begin
        env.fail($sformatf(
                 "crafted stream yields a packet of %0d bytes that was not sent", pkt.size()));
      end else begin
        ih = original_ih[pkt.id];
        sb.add(model.predict_egress(
               originals[pkt.id], ih.out_if, 1'b0, model.fabric_origin(ih.in_port, ih.cls)));
      end
    end
  endfunction

  // Wait until every prediction but the given number has left and the inputs are idle
  task quiet(int unsigned limit = 30000, int unsigned remaining = 0);
    longint unsigned start;
    start = env.cycle;
    if (env.watchdog < env.cycle + limit + 10000) env.watchdog = env.cycle + limit + 10000;
    while (!(sb.outstanding() <= remaining && env.line_in.idle() && env.proc_in.idle() &&
             env.fabric.idle() && env.fabric.quiet())) begin
      @(posedge env.ctl.clk);
      if ((env.cycle - start) % 20000 == 0) begin
        env.note($sformatf("%0d packets still to leave", sb.outstanding() - remaining));
      end
      if (env.cycle > start + limit) begin
        env.fail($sformatf(
                 "traffic still in flight after %0d cycles, %0d packets outstanding",
                 limit,
                 sb.outstanding() - remaining
                 ));
        return;
      end
    end
    wait_cycles(100);
  endtask

  task expect_reg(string unit, string name, int unsigned want);
    logic [31:0] value;
    env.read(env.regs.find(unit, name), value);
    env.expect_eq(value, want, {unit, ".", name});
    if (value == want) env.note($sformatf("%s.%s = %0d as predicted", unit, name, want));
  endtask

  // Packet count of a unit counter of the statistics engine, as a register would give it
  task read_stat_count(int unsigned event_number, output logic [31:0] value);
    longint unsigned packets;
    longint unsigned bytes;
    env.read_stat(mzp_stats_pkg::STAT_EVT_BASE + event_number, packets, bytes);
    value = packets[31:0];
  endtask

  // Packet count of a unit counter of the statistics engine
  task expect_stat(string name, int unsigned event_number, int unsigned want);
    longint unsigned packets;
    longint unsigned bytes;
    env.read_stat(mzp_stats_pkg::STAT_EVT_BASE + event_number, packets, bytes);
    env.checks++;
    if (packets != longint'(want)) begin
      env.fail($sformatf("statistics %s counted %0d, expected %0d", name, packets, want));
    end else begin
      env.note($sformatf("statistics %s = %0d as predicted", name, want));
    end
  endtask

  task expect_irq(int unsigned irq_bit, string what);
    logic [31:0] value;
    env.read(env.regs.find("ctrl", "IRQ_STATUS"), value);
    env.checks++;
    if (!value[irq_bit]) env.fail($sformatf("IRQ_STATUS.%s is not set", what));
  endtask

  // Drop counters of reassembly, and the outcome counters of resolution and route lookup
  task check_counters();
    string reasons[$] = '{
        "abort",
        "over-length",
        "truncated",
        "length",
        "header",
        "timeout",
        "nobuf",
        "write",
        "fabric",
        "ecc"
    };
    int unsigned committed;
    foreach (reasons[i]) begin
      expect_stat({reasons[i], " drops"}, mzp_stats_pkg::EVT_REASM_ABORT + i,
                  model.dropped(reasons[i]));
    end
    committed = model.enqueued("voq") + model.enqueued("be") + model.enqueued("direct") +
        model.enqueued("proc-route") + model.enqueued("proc-noroute") +
        model.enqueued("proc-exception") + model.dropped("route") + model.dropped("noroute") +
        model.dropped("exception") + model.dropped("credit") + model.counted("queue") +
        model.counted("proc") + model.counted("mcast") + model.counted("drop");
    expect_reg("reasm", "COMMITTED", committed);
    expect_stat("fabric receive overflows", mzp_stats_pkg::EVT_REASM_FAB_OVERFLOW, 0);
    expect_reg("resolve", "VOQ_COUNT", model.enqueued("voq"));
    expect_reg("resolve", "BE_COUNT", model.enqueued("be"));
    expect_reg("resolve", "DIRECT_COUNT", model.enqueued("direct"));
    expect_reg("resolve", "PROC_ROUTE_COUNT", model.enqueued("proc-route"));
    expect_reg("resolve", "PROC_NOROUTE_COUNT", model.enqueued("proc-noroute"));
    expect_reg("resolve", "PROC_EXCEPTION_COUNT", model.enqueued("proc-exception"));
    expect_stat("route action drops", mzp_stats_pkg::EVT_RESOLVE_ROUTE, model.dropped("route"));
    expect_stat("no-route drops", mzp_stats_pkg::EVT_RESOLVE_NOROUTE, model.dropped("noroute"));
    expect_stat("exception drops", mzp_stats_pkg::EVT_RESOLVE_EXCEPTION,
                model.dropped("exception"));
    expect_stat("command drops", mzp_stats_pkg::EVT_RESOLVE_CMD, model.dropped("credit"));
    expect_reg("resolve", "CREDIT_COUNT", model.enqueued("credit-event"));
    expect_reg("route", "LOOKUP_COUNT", model.lookups);
    expect_reg("route", "HIT_COUNT", model.hits);
    expect_reg("route", "MISS_COUNT", model.misses);
    expect_reg("route", "EXCEPTION_COUNT", model.exceptions);
    expect_reg("route", "CORRECTED_COUNT", model.corrected_reads);
  endtask

  function int unsigned seen_on(dest_e dest);
    return sb.seen.exists(dest) ? sb.seen[dest] : 0;
  endfunction

  function int unsigned other_port();
    return $urandom_range(env.cfg.num_fab_ports - 1, 1);
  endfunction

  function int unsigned any_if();
    return $urandom_range(env.cfg.num_if - 1, 0);
  endfunction

  // Final scoreboard check and a summary of where packets went
  task settle(string what);
    int unsigned fabric;
    int unsigned line;
    int unsigned proc;
    quiet();
    sb.final_check();
    env.checks += sb.seen.num();
    fabric = seen_on(DEST_FABRIC);
    line   = seen_on(DEST_LINE);
    proc   = seen_on(DEST_PROC);
    env.note($sformatf(
             "%s: %0d on the fabric, %0d on the line, %0d to the processor, %0d marked bad",
             what,
             fabric,
             line,
             proc,
             sb.bad_packets
             ));
    env.check_chunks(what);
  endtask
endclass

class mzp_top_errors extends mzp_top_case;
  localparam int unsigned TIMEOUT_CYCLES = 2000;
  localparam int unsigned NUM_RULES = 10;

  function new(mzp_top_env env);
    super.new(env);
  endfunction

  task run(string name);
    if (!env.unicast_path_built() || !env.has("linesched")) begin
      env.fail("the unicast and processor paths are not built in the top");
      return;
    end
    case (name)
      "checks": line_checks();
      "timeout": timeouts();
      "fabric": fabric_errors();
      "dram": dram_errors();
      "route_ecc": route_ecc();
      "runts": runts();
      default: env.fail($sformatf("unknown error test %s", name));
    endcase
  endtask

  // Break one rule of the packet checks, leaving the stamp in place
  function void break_rule(mzp_packet pkt, int unsigned rule);
    bit v4;
    int unsigned beats;
    v4 = pkt.version() == 4;
    beats = (pkt.size() + LINE_KEEP_W - 1) / LINE_KEEP_W;
    case (rule)
      0: begin
        pkt.abort = 1'b1;
        pkt.abort_beat = $urandom_range(beats - 1, 0);
      end
      1: begin
        pkt.abort = 1'b1;
        pkt.abort_beat = beats - 1;
      end
      2: begin
        pkt.resize(MAX_PKT_BYTES + 1 + $urandom_range(200, 0), $urandom);
        pkt.fix_lengths();
        pkt.stamp(pkt.id);
      end
      3, 4: begin
        if (v4) begin
          pkt.put16(2, pkt.size() + ((rule == 3) ? 8 : 300));
          pkt.put16(10, pkt.ipv4_checksum());
        end else begin
          pkt.put16(4, pkt.size() - 40 + ((rule == 3) ? 8 : 300));
        end
      end
      5: begin
        if (v4) begin
          pkt.put16(2, pkt.size() - 8);
          pkt.put16(10, pkt.ipv4_checksum());
        end else begin
          pkt.put16(4, pkt.size() - 40 - 8);
        end
      end
      6: pkt.data[0] = (pkt.data[0] & 8'h0F) | ($urandom_range(1, 0) ? 8'h70 : 8'h50);
      7: begin
        if (v4) begin
          pkt.data[0] = 8'h44;
          pkt.put16(10, pkt.ipv4_checksum());
        end else begin
          pkt.data[0] = pkt.data[0] & 8'h0F;
        end
      end
      8: begin
        if (v4) pkt.data[10] ^= 8'h01;
        else pkt.data[0] = (pkt.data[0] & 8'h0F) | 8'h50;
      end
      default: begin
        // An IHL of 15 in a datagram of 56 bytes reaches past its end
        if (v4) begin
          pkt.resize(56, $urandom);
          pkt.data[0] = 8'h4F;
          pkt.put16(2, 56);
          pkt.put16(10, 0);
          pkt.stamp(pkt.id);
        end else begin
          pkt.put16(4, pkt.size() - 40 + 16);
        end
      end
    endcase
    pkt.kind = {pkt.kind, $sformatf(" breaking rule %0d", rule)};
  endfunction

  // Line and processor packets that break each rule, among good traffic
  task line_checks();
    int unsigned sizes[$] = '{64, 65, 129, 300, 576, 1500};
    int unsigned interfaces[$];
    mzp_packet pkt;
    mzp_ih_t ih;
    prepare();
    all_interfaces(interfaces);
    env.note("line packets breaking every rule among good traffic");
    for (int i = 0; i < 240; i++) begin
      pkt = line_packet(sizes[$urandom_range(sizes.size()-1, 0)], any_if());
      if (i % 3 == 0) break_rule(pkt, (i / 3) % NUM_RULES);
      send_line(pkt);
    end
    background(120, interfaces, 8);

    // Processor packets: good ones, an abort, a short one and an over-length one
    env.note("processor packets with an abort, a truncation and an over-length datagram");
    for (int i = 0; i < 24; i++) begin
      ih  = proc_direct_ih();
      pkt = egress_packet(sizes[$urandom_range(sizes.size()-1, 0)]);
      case (i % 8)
        2: send_proc(ih, pkt, 0, 1'b1);
        4: begin
          if (pkt.version() == 4) begin
            pkt.put16(2, pkt.size() + 8);
            pkt.put16(10, pkt.ipv4_checksum());
          end else begin
            pkt.put16(4, pkt.size() - 40 + 8);
          end
          send_proc(ih, pkt, 8);
        end
        6: begin
          pkt.resize(MAX_PKT_BYTES + 84, $urandom);
          pkt.fix_lengths();
          pkt.stamp(pkt.id);
          send_proc(ih, pkt);
        end
        default: send_proc(ih, pkt);
      endcase
    end
    settle("checks");
    check_counters();
    expect_irq(IRQ_REASM_DROP, "REASM_DROP");
    env.check_pcap();
  endtask

  // Runts of every length below an IPv4 header, and packets to addresses that may have no route
  task runts();
    int unsigned sizes[$] = '{64, 65, 129, 300, 576, 1500};
    int unsigned interfaces[$];
    mzp_packet pkt;
    prepare();
    all_interfaces(interfaces);
    env.note("IPv4 runts of 1 to 19 bytes among good traffic");
    for (int unsigned size = 1; size < 20; size++) begin
      pkt = line_packet(64, any_if(), 4);
      pkt.resize(size, $urandom);
      send_line(pkt);
    end
    env.note("packets to random addresses under routes without a default");
    for (int i = 0; i < 16; i++) begin
      pkt = line_packet(sizes[$urandom_range(sizes.size()-1, 0)], any_if());
      env.set_destination(pkt, {$urandom, $urandom, $urandom, $urandom});
      send_line(pkt);
    end
    background(120, interfaces, 8);
    settle("runts");
    check_counters();
    env.check_pcap();
  endtask

  // Packets cut without their end on every path, and the contexts afterwards
  task timeouts();
    int unsigned normal[$];
    int unsigned reserved[$];
    mzp_crafted_stream streams[$];
    mzp_crafted_stream stream;
    mzp_packet pkt;
    mzp_ih_t ih;
    int unsigned crafted_cells[$];
    prepare();
    env.write_reg("reasm", "TIMEOUT", TIMEOUT_CYCLES);
    for (int i = 0; i < env.cfg.num_if; i++) begin
      if (i >= env.cfg.num_if - 3) reserved.push_back(i);
      else normal.push_back(i);
    end
    env.note($sformatf(
             "time-out set to %0d cycles, interfaces %0d to %0d kept for cut packets",
             TIMEOUT_CYCLES,
             reserved[0],
             reserved[2]
             ));
    background(60, normal, 7);

    // Line: cut inside a packet, cut after its first beat, and an abort that is then cut
    pkt = line_packet(1500, reserved[0]);
    pkt.cut = 1'b1;
    pkt.cut_beat = $urandom_range(30, 2);
    env.line_in.send(pkt);
    model.count_drop("timeout");
    pkt = line_packet(600, reserved[1]);
    pkt.cut = 1'b1;
    pkt.cut_beat = 0;
    env.line_in.send(pkt);
    model.count_drop("timeout");
    pkt = line_packet(1500, reserved[2]);
    pkt.abort = 1'b1;
    pkt.abort_beat = 2;
    pkt.cut = 1'b1;
    pkt.cut_beat = 6;
    env.line_in.send(pkt);
    model.count_drop("abort");

    // Fabric: class 7 streams, one cut after a start cell and one after two good packets
    for (int src = 1; src < env.cfg.num_fab_ports && src <= 2; src++) begin
      stream = new(src, 7);
      if (src == 2) begin
        void'(crafted_packet(stream, 300));
        void'(crafted_packet(stream, 129));
      end
      void'(crafted_packet(stream, 1000));
      stream.pack(model.port_id);
      streams.push_back(stream);
      crafted_cells.push_back((src == 1) ? 1 : stream.cells.size() - $urandom_range(3, 1));
    end
    foreach (streams[i]) push_stream(streams[i], crafted_cells[i]);

    // Processor: good packets, then one cut as the last of this phase
    for (int i = 0; i < 6; i++) send_proc(proc_direct_ih(), egress_packet(300));
    begin
      mzp_packet framed;
      logic [127:0] bits;
      pkt = egress_packet(576);
      ih = proc_direct_ih();
      ih.len = LEN_W'(pkt.size());
      ih.src = SRC_PROC;
      bits = ih;
      framed = new();
      framed.id = pkt.id;
      for (int i = 0; i < IH_BYTES; i++) framed.data.push_back(bits[8*i+:8]);
      foreach (pkt.data[i]) framed.data.push_back(pkt.data[i]);
      framed.cut = 1'b1;
      framed.cut_beat = 20;
      env.proc_in.send(framed);
      model.count_drop("timeout");
    end

    // Let every cut context expire
    quiet();
    wait_cycles(3 * TIMEOUT_CYCLES);
    foreach (receivers[key]) begin
      receivers[key].expire();
      for (int i = 0; i < receivers[key].timeouts; i++) model.count_drop("timeout");
      receivers[key].timeouts = 0;
    end
    expect_stat("time-out drops", mzp_stats_pkg::EVT_REASM_TIMEOUT, model.dropped("timeout"));

    // Every context takes new packets after its time-out
    env.note("new packets on the contexts that timed out");
    foreach (reserved[i]) begin
      for (int j = 0; j < 4; j++) send_line(line_packet(300 + 200 * j, reserved[i]));
    end
    foreach (streams[i]) begin
      stream = new(streams[i].src, streams[i].cls);
      for (int j = 0; j < 4; j++) void'(crafted_packet(stream, $urandom_range(700, 64)));
      stream.pack(model.port_id);
      push_stream(stream, stream.cells.size());
    end
    for (int i = 0; i < 6; i++) send_proc(proc_direct_ih(), egress_packet(200));
    background(30, normal, 7);
    settle("timeouts");
    check_counters();
    expect_irq(IRQ_REASM_DROP, "REASM_DROP");
    env.check_pcap();
  endtask

  // Lost cells, cells marked bad, early starts and over-length packets on crafted streams
  task fabric_errors();
    int unsigned interfaces[$];
    int unsigned picks[$];
    int unsigned fault;
    mzp_crafted_stream stream;
    mzp_crafted_stream pending[$];
    string fault_names[6] = '{
        "a lost cell",
        "a lost start cell",
        "a bad cell",
        "a bad start cell",
        "an early start",
        "an over-length packet"
    };
    prepare();
    all_interfaces(interfaces);
    background(150, interfaces, 4);
    fault = $urandom_range(5, 0);

    // Two rounds on every crafted stream, each with one fault
    for (int round = 0; round < 2; round++) begin
      for (int src = 1; src < env.cfg.num_fab_ports; src++) begin
        for (int cls = 4; cls < 8; cls++) begin
          int unsigned count;
          int unsigned victim;
          stream = new(src, cls);
          count  = $urandom_range(9, 6);
          victim = $urandom_range(count - 3, 1);
          for (int p = 0; p < count; p++) begin
            if (p == victim && fault == 4) begin
              void'(crafted_packet(stream, $urandom_range(500, 64), 200));
            end else if (p == victim && fault == 5) begin
              void'(crafted_packet(stream, MAX_PKT_BYTES + $urandom_range(200, 1)));
            end else begin
              void'(crafted_packet(stream, $urandom_range(700, 64)));
            end
          end
          stream.pack(model.port_id);
          stream.cell_choices(fault == 1 || fault == 3, 1, stream.cells.size() - 3, picks);
          if (fault < 4 && picks.size() > 0) begin
            int unsigned pick;
            pick = picks[$urandom_range(picks.size()-1, 0)];
            if (fault < 2) stream.lost[pick] = 1'b1;
            else stream.cells[pick].hdr[25] = 1'b1;
          end
          env.note($sformatf(
                   "stream %0d.%0d: %0d packets in %0d cells with %s",
                   src,
                   cls,
                   count,
                   stream.cells.size(),
                   fault_names[fault]
                   ));
          pending.push_back(stream);
          fault = (fault + 1) % 6;
        end
      end
    end

    // Feed the crafted streams between the background cells
    while (pending.size() > 0) begin
      while (env.fabric.cells.size() > 2) @(posedge env.ctl.clk);
      stream = pending.pop_front();
      push_stream(stream, stream.cells.size());
      wait_cycles($urandom_range(200, 20));
    end
    foreach (receivers[key]) begin
      env.checks++;
      if (receivers[key].open) env.fail($sformatf("crafted stream %0d ends inside a packet", key));
    end
    settle("fabric errors");
    check_counters();
    expect_irq(IRQ_REASM_DROP, "REASM_DROP");
    env.check_pcap();
  endtask

  // DRAM error responses, each while one packet alone is in flight
  task dram_errors();
    int unsigned interfaces[$];
    string kinds[$] = '{
        "write line",
        "write line long",
        "write fabric",
        "write fabric long",
        "write processor",
        "read line",
        "read line long",
        "read fabric",
        "read fabric long",
        "read processor",
        "read processor voq"
    };
    logic [31:0] ring_base;
    int unsigned write_victims;
    int unsigned line_bad;
    int unsigned fabric_bad;
    int unsigned proc_bad;
    prepare();
    all_interfaces(interfaces);
    ring_base = 32'h0100_0000;
    write_victims = 0;
    line_bad = 0;
    fabric_bad = 0;
    proc_bad = 0;
    kinds.shuffle();
    background(20, interfaces, 8);
    foreach (kinds[k]) begin
      mzp_expect exp;
      mzp_packet pkt;
      mzp_ih_t ih;
      bit is_write;
      bit is_long;
      int unsigned size;
      int unsigned channel;
      quiet();
      is_write = kinds[k].substr(0, 4) == "write";
      is_long = kinds[k].len() > 5 &&
          kinds[k].substr(kinds[k].len() - 4, kinds[k].len() - 1) == "long";
      size = is_long ? $urandom_range(1500, 600) : $urandom_range(200, 64);

      // A packet of one chunk fails on both channels, a longer one on one channel only
      channel = $urandom_range(1, 0);
      for (int c = 0; c < 2; c++) begin
        if (!is_long || c == channel) begin
          env.mem[c].add_error_range(0, ring_base - 1, !is_write, is_write);
        end
      end
      env.note($sformatf("%s error on %s of %0d bytes", is_write ? "write" : "read", kinds[k], size
               ));
      // A write victim is only counted, so the model predicts nothing else for it
      pkt = line_packet(size, any_if());
      exp = null;
      if (kinds[k] == "write line" || kinds[k] == "write line long" ||
          kinds[k] == "read line" || kinds[k] == "read line long") begin
        if (!is_write) exp = model.predict_ingress(pkt, SRC_LINE);
        env.line_in.send(pkt);
      end else if (kinds[k] == "read processor voq") begin
        ih = proc_direct_ih();
        ih.qkind = QK_VOQ;
        ih.qindex = QIDX_W'($urandom_range(env.cfg.num_fab_ports * 8 - 1, 8));
        exp = model.predict_proc(pkt, ih);
        env.send_proc(ih, pkt);
      end else if (kinds[k] == "read processor" || kinds[k] == "write processor") begin
        ih = '0;
        ih.cmd = CMD_DIRECT;
        ih.qkind = QK_PROC;
        ih.qindex = QIDX_W'($urandom_range(env.cfg.num_proc_queues - 1, 0));
        if (!is_write) exp = model.predict_proc(pkt, ih);
        env.send_proc(ih, pkt);
      end else begin
        pkt = egress_packet(size);
        ih  = fabric_ih(other_port(), $urandom_range(7, 0), any_if(), pkt.size());
        if (!is_write) begin
          exp = model.predict_egress(pkt, ih.out_if, 1'b0, model.fabric_origin(ih.in_port, ih.cls));
        end
        env.fabric.send(ih.in_port, ih.cls, ih, pkt);
      end

      // A failed write drops the packet, a failed read marks it bad as it leaves
      if (is_write) begin
        write_victims++;
        model.count_drop("write");
        wait_drops(mzp_stats_pkg::EVT_REASM_WRERR, model.dropped("write"));
      end else begin
        exp.bad = 1'b1;
        sb.add(exp);
        case (exp.dest)
          DEST_LINE: line_bad++;
          DEST_FABRIC: fabric_bad++;
          default: proc_bad++;
        endcase
        quiet();
      end
      foreach (env.mem[c]) env.mem[c].error_ranges.delete();
      background(12, interfaces, 8);
    end
    settle("DRAM errors");
    check_counters();
    expect_stat("line packets sent bad", mzp_stats_pkg::EVT_OSEG_LINE_ERR, line_bad);
    expect_stat("fabric packets sent bad", mzp_stats_pkg::EVT_OSEG_FAB_ERR, fabric_bad);
    expect_stat("processor packets sent bad", mzp_stats_pkg::EVT_OSEG_PROC_ERR, proc_bad);
    expect_stat("DRAM write errors, channel 0", mzp_stats_pkg::EVT_MEM_WR_ERR,
                env.mem[0].wr_errors);
    expect_stat("DRAM write errors, channel 1", mzp_stats_pkg::EVT_MEM_WR_ERR + 1,
                env.mem[1].wr_errors);
    expect_stat("DRAM read errors, channel 0", mzp_stats_pkg::EVT_MEM_RD_ERR,
                env.mem[0].rd_errors);
    expect_stat("DRAM read errors, channel 1", mzp_stats_pkg::EVT_MEM_RD_ERR + 1,
                env.mem[1].rd_errors);
    expect_stat("ring write errors", mzp_stats_pkg::EVT_BUF_RING_WR_ERR, 0);
    expect_stat("ring read errors", mzp_stats_pkg::EVT_BUF_RING_RD_ERR, 0);
    expect_reg("bufmgr", "LEAKED", 0);
    expect_irq(IRQ_MEM_ERR, "MEM_ERR");
    expect_irq(IRQ_OSEG_ERR, "OSEG_ERR");
    expect_irq(IRQ_REASM_DROP, "REASM_DROP");
    env.check_pcap();
  endtask

  // Poll a reassembly drop counter of the statistics engine until it reaches its expected count
  task wait_drops(int unsigned event_number, int unsigned want);
    longint unsigned packets;
    longint unsigned bytes;
    int unsigned polls;
    polls = 0;
    do begin
      env.read_stat(mzp_stats_pkg::STAT_EVT_BASE + event_number, packets, bytes);
      wait_cycles(20);
    end while (packets < longint'(want) &&
    ++polls
    < 500);
    env.checks++;
    if (packets != longint'(want)) begin
      env.fail($sformatf("statistics event %0d counted %0d, expected %0d", event_number, packets,
                         want));
    end
  endtask

  // Uncorrectable and correctable route words injected through the control block
  task route_ecc();
    int unsigned interfaces[$];
    route_t v4_routes[$];
    route_t v6_routes[$];
    logic [127:0] targets[$];
    bit target_v6[$];
    logic [34:0] unused;
    logic [31:0] key;
    prepare(60);
    env.write_reg("ctrl", "SCRUB_PERIOD", 0);
    all_interfaces(interfaces);
    foreach (model.routes[i]) begin
      if (model.routes[i].v6 && model.routes[i].len >= 20) v6_routes.push_back(model.routes[i]);
      if (!model.routes[i].v6 && model.routes[i].len > 12 && (v4_routes.size() == 0 ||
          model.routes[i].addr[127:116] != v4_routes[0].addr[127:116])) begin
        v4_routes.push_back(model.routes[i]);
      end
    end
    if (v4_routes.size() < 2 || v6_routes.size() < 2) begin
      env.fail("the route table has too few deep prefixes for the injections");
      return;
    end

    // Two-bit flips in an IPv4 root word, an IPv6 level-1 node and an IPv4 result word
    void'(env.builder.walk(v4_routes[0].addr, 1'b0, unused));
    inject(env.builder.reads[0], 1'b1);
    void'(env.builder.walk(v6_routes[0].addr, 1'b1, unused));
    inject(env.builder.reads[env.builder.reads.size()>2?2 : 1], 1'b1);
    void'(env.builder.walk(v4_routes[1].addr, 1'b0, unused));
    inject(env.builder.reads[env.builder.reads.size()-1], 1'b1);

    // A one-bit flip in an IPv6 root word
    void'(env.builder.walk(v6_routes[1].addr, 1'b1, unused));
    inject(env.builder.reads[0], 1'b0);
    wait_cycles(50);
    foreach (v4_routes[i]) if (i < 2) targets.push_back(v4_routes[i].addr);
    foreach (v6_routes[i]) if (i < 2) targets.push_back(v6_routes[i].addr);

    // Lookups that read the words, among others, with each exception action
    for (int phase = 0; phase < 2; phase++) begin
      model.exception_to_proc = phase;
      env.write_reg("resolve", "EXCEPTION_ACTION", phase);
      env.note($sformatf("traffic with exceptions %s", phase ? "sent to the processor" : "dropped"
               ));
      for (int i = 0; i < 160; i++) begin
        mzp_packet   pkt;
        int unsigned pick;
        pick = $urandom_range(targets.size() - 1, 0);
        pkt  = line_packet($urandom_range(1500, 100), any_if(), (pick < 2) ? 4 : 6);
        if (i % 2 == 0) begin
          logic [127:0] dst;
          route_t route;
          route = (pick < 2) ? v4_routes[pick] : v6_routes[pick-2];
          dst   = {$urandom, $urandom, $urandom, $urandom};
          dst   = (dst & ~env.builder.prefix_mask(route.len)) | route.addr;
          env.set_destination(pkt, dst);
        end
        if (i % 8 == 1) begin
          mzp_ih_t ih;
          ih = '0;
          ih.cmd = CMD_INGRESS;
          ih.in_if = IF_W'(any_if());
          ih.out_if = IF_W'(any_if());
          ih.out_port = PORT_W'($urandom_range(env.cfg.num_fab_ports - 1, 0));
          send_proc(ih, pkt);
        end else begin
          send_line(pkt);
        end
      end
      background(20, interfaces, 8);
      quiet();
    end
    settle("route errors");
    check_counters();
    check_ecc_counts();
    expect_irq(IRQ_ECC_UNCORR, "ECC_UNCORR");
    expect_irq(IRQ_ECC_CORR, "ECC_CORR");
    expect_irq(IRQ_ROUTE_ERR, "ROUTE_ERR");
    env.check_pcap();
  endtask

  // Flip one or two codeword bits of a route word and note it in the model
  task inject(logic [31:0] key, bit two);
    int unsigned ram;
    ram = RAMID_ROUTE_BASE + key[31:24];
    env.write_reg("ctrl", "INJ_ADDR", key[23:0]);
    env.write_reg("ctrl", "INJ_BIT", (32'd5 << 16) | 32'd2);
    env.write_reg("ctrl", "INJ_CTRL", (32'h1 << 31) | (32'(two) << 8) | ram);
    if (two) model.uncorrectable[key] = 1'b1;
    else model.correctable[key] = 1'b1;
    env.note($sformatf(
             "%s error injected in RAM %0d word %0d",
             two ? "uncorrectable" : "correctable",
             ram,
             key[23:0]
             ));
    wait_cycles(20);
  endtask

  // Per-RAM counts of the collector, from the reads that the model's walks made
  task check_ecc_counts();
    int unsigned corr[int unsigned];
    int unsigned uncorr[int unsigned];
    logic [31:0] value;
    foreach (model.error_reads[key]) begin
      int unsigned ram;
      ram = RAMID_ROUTE_BASE + key[31:24];
      if (model.uncorrectable.exists(key)) begin
        uncorr[ram] = (uncorr.exists(ram) ? uncorr[ram] : 0) + model.error_reads[key];
      end else begin
        corr[ram] = (corr.exists(ram) ? corr[ram] : 0) + model.error_reads[key];
      end
    end
    for (int ram = RAMID_ROUTE_BASE; ram < RAMID_ROUTE_BASE + 9; ram++) begin
      int unsigned want;
      want = ((uncorr.exists(ram) ? uncorr[ram] : 0) << 16) | (corr.exists(ram) ? corr[ram] : 0);
      env.read(env.regs.find("ctrl", $sformatf("ECC_COUNT%0d", ram)), value);
      env.expect_eq(value, want, $sformatf("ctrl.ECC_COUNT%0d", ram));
      if (want != 0 && value == want) begin
        env.note($sformatf("ctrl.ECC_COUNT%0d = 0x%08x as predicted", ram, want));
      end
    end
  endtask
endclass
