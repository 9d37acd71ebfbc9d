// Top-level tests of the line and fabric schedulers

class mzp_top_sched extends mzp_top_case;
  localparam int unsigned LINESCHED_BASE = 32'h9000;
  localparam int unsigned FABSCHED_BASE = 32'hA000;
  localparam int unsigned TBL_FLOW = TBL_SCHED_BASE;
  localparam int unsigned TBL_IF = TBL_SCHED_BASE + 1;
  localparam int unsigned TBL_SHAPER = TBL_SCHED_BASE + 2;
  localparam int unsigned DEFAULT_QUANTUM = 9216;
  localparam real CLOCK_HZ = 80.0e6;

  mzp_sched_line_sink line_log;
  mzp_packet framed_of[int unsigned];
  int unsigned flow_if[int unsigned];
  int unsigned flow_of_id[int unsigned];

  function new(mzp_top_env env);
    super.new(env);
    line_log = new(env.sb);
    env.line_out.sink = line_log;
  endfunction

  task run(string name);
    if (!env.unicast_path_built() || !env.has("linesched") || !env.has("fabsched")) begin
      env.fail("the unicast path and both schedulers are not built in the top");
      return;
    end
    case (name)
      "reserved": reserved();
      "shaper": shaper();
      "window": window();
      "alternating": alternating();
      "fabric_cells": fabric_cells();
      "reserved32": reserved32();
      default: env.fail($sformatf("unknown scheduler test %s", name));
    endcase
  endtask

  function real gbps_to_bytes(real gbps);
    return gbps * 1.0e9 / 8.0 / CLOCK_HZ;
  endfunction

  // Parameter words through the table window
  task write_flow(int unsigned flow, int unsigned inv_weight, int unsigned line_if);
    env.table_write(TBL_FLOW, flow, mzp_sched_words::flow_word(inv_weight, line_if));
    flow_if[flow] = line_if;
  endtask

  task write_interface(int unsigned line_if, int unsigned quantum, int unsigned overhead,
                       int unsigned shift);
    env.table_write(TBL_IF, line_if, mzp_sched_words::interface_word(quantum, overhead, shift));
  endtask

  task write_shaper(int unsigned line_if, bit on, logic [31:0] rate, int unsigned burst);
    env.table_write(TBL_SHAPER, line_if, mzp_sched_words::shaper(on, rate, burst));
  endtask

  // Burst limit of one round of tokens plus one maximum packet, with a little room
  function int unsigned burst_for(real bytes_per_cycle);
    return int'(bytes_per_cycle * real'(2 * env.cfg.num_if)) + MAX_PKT_BYTES + 64;
  endfunction

  // Interfaces other than the ones given, at random
  function void other_interfaces(int unsigned count, int unsigned taken[$],
                                 ref int unsigned picked[$]);
    bit busy[int unsigned];
    picked.delete();
    foreach (taken[i]) busy[taken[i]] = 1'b1;
    while (picked.size() < count) begin
      int unsigned line_if;
      line_if = any_if();
      if (busy.exists(line_if)) continue;
      busy[line_if] = 1'b1;
      picked.push_back(line_if);
    end
  endfunction

  // A datagram to a reserved-flow queue through the processor port. The reference model takes
  // its checks and counts, and the packet is predicted on the line at the flow's interface.
  // A flow queue implies no interface, so the descriptor keeps the IH's out_if, which output
  // segmentation sends as tid, and the IH must name the flow's interface.
  function mzp_packet send_flow(int unsigned flow, int unsigned size);
    mzp_packet pkt;
    mzp_packet framed;
    mzp_ih_t ih;
    mzp_expect exp;
    logic [127:0] bits;
    pkt = env.make_packet($urandom_range(1, 0) ? "udp4" : "tcp4", size, 0);
    ih = '0;
    ih.cmd = CMD_DIRECT;
    ih.qkind = QK_FLOW;
    ih.qindex = QIDX_W'(flow);
    ih.in_if = IF_W'(any_if());
    ih.out_if = IF_W'(flow_if[flow]);
    ih.len = LEN_W'(pkt.size());
    ih.src = SRC_PROC;
    exp = model.predict_proc(pkt, ih);
    if (exp.dest == DEST_DROP && exp.reason != "flow-queue") begin
      env.fail($sformatf("the model drops a packet of reserved flow %0d as %s", flow, exp.reason));
    end
    exp.dest = DEST_LINE;
    exp.port = flow_if[flow];
    exp.reason = "";
    exp.check_ih = 1'b0;
    exp.flow = $sformatf("reserved flow %0d", flow);
    sb.add(exp);
    bits = ih;
    framed = new();
    framed.id = pkt.id;
    framed.in_if = 0;
    for (int i = 0; i < IH_BYTES; i++) framed.data.push_back(bits[8*i+:8]);
    foreach (pkt.data[i]) framed.data.push_back(pkt.data[i]);
    env.proc_in.send(framed);
    framed_of[pkt.id]  = framed;
    flow_of_id[pkt.id] = flow;
    return pkt;
  endfunction

  // Best-effort packets from the fabric toward one interface
  function longint unsigned feed_interface(int unsigned line_if, longint unsigned bytes,
                                           int unsigned smallest, int unsigned largest);
    longint unsigned total;
    total = 0;
    while (total < bytes) begin
      int unsigned size;
      size = $urandom_range(largest, smallest);
      send_fabric(other_port(), $urandom_range(7, 0), egress_packet(size), line_if);
      total += size;
    end
    return total;
  endfunction

  function real ratio(real error, real allowance);
    return (error < 0.0 ? -error : error) / allowance;
  endfunction

  // Note the bytes that have left on some interfaces every so many cycles, until stopped
  bit reporting;

  task report_progress(int unsigned interfaces[$], int unsigned every);
    reporting = 1'b1;
    fork
      while (reporting) begin
        string text;
        wait_cycles(every);
        if (!reporting) break;
        text = "";
        foreach (interfaces[i]) begin
          int unsigned line_if;
          line_if = interfaces[i];
          if (line_log.count_on.exists(line_if)) begin
            text = {
              text,
              $sformatf(
                  " if %0d %0d packets %0d bytes;",
                  line_if,
                  line_log.count_on[line_if],
                  line_log.bytes_on[line_if]
              )
            };
          end else begin
            text = {text, $sformatf(" if %0d nothing yet;", line_if)};
          end
        end
        env.note($sformatf("progress:%s %0d packets outstanding", text, sb.outstanding()));
      end
    join_none
  endtask

  // Wait for the first departure on an interface
  task wait_first(int unsigned line_if, int unsigned limit, output longint unsigned first);
    longint unsigned start;
    start = env.cycle;
    while (!line_log.count_on.exists(
        line_if
    ) && env.cycle < start + limit) begin
      @(posedge env.ctl.clk);
    end
    first = line_log.count_on.exists(line_if) ? line_log.first_on[line_if] : 0;
    env.checks++;
    if (first == 0)
      env.fail($sformatf("nothing left on interface %0d in %0d cycles", line_if, limit));
  endtask

  // Wait until the line's own cycle count passes a mark
  task wait_until(longint unsigned mark);
    while (env.line_out.cycle < mark) @(posedge env.ctl.clk);
  endtask

  // Reserved flows spread geometrically 1,000:1 on one interface shaped to 2.5 Gb/s, with
  // other interfaces backlogged beside it, each flow's bytes over 200,000 cycles against its
  // reservation by the departure-log script
  task reserved();
    localparam int unsigned FLOWS = 64;
    localparam int unsigned OTHERS = 8;
    localparam int unsigned WARMUP = 50000;
    localparam int unsigned WINDOW = 200000;
    localparam int unsigned TAIL = 20000;
    localparam int unsigned HEAD_PACKETS = 3;
    localparam int unsigned LARGEST = 1500;
    localparam int unsigned SHIFT = 17;
    int unsigned target_if;
    int unsigned taken[$];
    int unsigned others[$];
    int unsigned flows[$];
    int unsigned watched[$];
    bit flow_taken[int unsigned];
    longint unsigned inv_weight[FLOWS];
    real share[FLOWS];
    real weight_total;
    logic [31:0] rate_field;
    logic [31:0] other_field;
    real rate;
    real budget;
    sched_fill_t fill[$];
    longint unsigned first;
    int fd;
    int status;
    longint unsigned offered;

    prepare(48, 10.0);
    env.watchdog = env.cycle + 3000000;
    target_if = any_if();
    taken.push_back(target_if);
    other_interfaces(OTHERS, taken, others);
    while (flows.size() < FLOWS) begin
      int unsigned flow;
      flow = $urandom_range(env.cfg.num_flows - 1, 0);
      if (flow_taken.exists(flow)) continue;
      flow_taken[flow] = 1'b1;
      flows.push_back(flow);
    end

    // Weights from 1,000 to 1,000,000, a calendar shift that holds 9,216 bytes of the slowest
    rate_field = mzp_sched_words::rate_field(gbps_to_bytes(2.5));
    rate = mzp_sched_words::rate_of(rate_field);
    weight_total = 0.0;
    for (int f = 0; f < FLOWS; f++) begin
      inv_weight[f] = longint'(1000.0 * (1000.0 ** (real'(f) / real'(FLOWS - 1))));
      weight_total += 1.0 / real'(inv_weight[f]);
    end
    for (int f = 0; f < FLOWS; f++) begin
      share[f] = (1.0 / real'(inv_weight[f])) / weight_total;
      write_flow(flows[f], int'(inv_weight[f]), target_if);
    end
    env.note($sformatf(
             {
               "interface %0d at %.5f bytes per cycle (2.5 Gb/s), %0d flows with ",
               "inv_weight %0d to %0d, shares %.5f to %.7f, shift %0d"
             },
             target_if,
             rate,
             FLOWS,
             inv_weight[0],
             inv_weight[FLOWS-1],
             share[0],
             share[FLOWS-1],
             SHIFT
             ));
    // The interface stays closed (quantum 0) until every flow holds its head
    write_interface(target_if, 0, 0, SHIFT);
    write_shaper(target_if, 1'b1, rate_field, burst_for(rate));
    other_field = mzp_sched_words::rate_field(gbps_to_bytes(0.25));
    foreach (others[i]) begin
      write_shaper(others[i], 1'b1, other_field, burst_for(mzp_sched_words::rate_of(other_field)));
    end

    // Best-effort backlogs on the other interfaces for the whole run
    offered = 0;
    foreach (others[i]) begin
      offered += feed_interface(
          others[i],
          longint'(1.25 * gbps_to_bytes(
              0.25
          ) * real'(WARMUP + WINDOW + TAIL + 20000)),
          64,
          LARGEST
      );
    end
    env.note($sformatf(
             "%0d other interfaces at 0.25 Gb/s, %0d bytes offered to them from the fabric",
             OTHERS,
             offered
             ));

    // Every flow gets a head of three packets before the interface opens, then packets in the
    // order of their GPS finish times, so that the processor port, twice as fast as the
    // interface, keeps each flow ahead
    budget = 1.15 * rate * real'(WARMUP + WINDOW + TAIL);
    for (int round = 0; round < HEAD_PACKETS; round++) begin
      for (int f = 0; f < FLOWS; f++) begin
        sched_fill_t item;
        item.at   = 0.0;
        item.flow = f;
        item.size = $urandom_range(LARGEST, 64);
        fill.push_back(item);
      end
    end
    for (int f = 0; f < FLOWS; f++) begin
      real bytes;
      bytes = 0.0;
      while (bytes < share[f] * budget) begin
        sched_fill_t item;
        item.size = $urandom_range(LARGEST, 64);
        bytes += real'(item.size);
        item.at   = 1.0 + bytes / share[f];
        item.flow = f;
        fill.push_back(item);
      end
    end
    fill.sort with (item.at);
    offered = 0;
    foreach (fill[i]) begin
      mzp_packet pkt;
      pkt = send_flow(flows[fill[i].flow], fill[i].size);
      offered += pkt.size();
    end
    env.note($sformatf(
             "offered %0d packets, %0d bytes, to the reserved flows through the processor port",
             fill.size(),
             offered
             ));

    watched.push_back(target_if);
    watched.push_back(others[0]);
    report_progress(watched, 20000);
    while (env.proc_in.sent_packets < HEAD_PACKETS * FLOWS) @(posedge env.ctl.clk);
    wait_cycles(1000);
    env.checks++;
    if (line_log.count_on.exists(target_if)) begin
      env.fail($sformatf("interface %0d sent with a quantum of 0", target_if));
    end
    env.note(
        $sformatf(
        "every flow holds its head of %0d packets, interface %0d opened", HEAD_PACKETS, target_if));
    write_interface(target_if, DEFAULT_QUANTUM, 0, SHIFT);
    wait_first(target_if, 100000, first);
    if (first == 0) begin
      reporting = 1'b0;
      return;
    end
    env.note($sformatf(
             "first departure on interface %0d at cycle %0d, window from %0d to %0d",
             target_if,
             first,
             first + WARMUP,
             first + WARMUP + WINDOW
             ));
    wait_until(first + WARMUP + WINDOW + 2000);
    reporting = 1'b0;

    // Let the backlogs go at line rate
    env.note("window over, shapers off to drain the queues");
    write_shaper(target_if, 1'b0, rate_field, burst_for(rate));
    foreach (others[i]) write_shaper(others[i], 1'b0, other_field, 1000);
    quiet(100000);
    settle("reserved flows");

    // Departure log for the script
    fd = $fopen("sched_reserved.log", "w");
    env.checks++;
    if (fd == 0) begin
      env.fail("cannot write sched_reserved.log");
      return;
    end
    $fwrite(fd, "rate %.12f\n", rate);
    $fwrite(fd, "window %0d %0d\n", first + WARMUP, first + WARMUP + WINDOW);
    $fwrite(fd, "largest %0d\n", LARGEST);
    $fwrite(fd, "bound %0d %0d\n", 1 << SHIFT, LARGEST);
    for (int f = 0; f < FLOWS; f++) $fwrite(fd, "flow %0d %0d\n", flows[f], inv_weight[f]);
    foreach (framed_of[id]) begin
      $fwrite(fd, "arrival %0d %0d %0d\n", flow_of_id[id], framed_of[id].size() - IH_BYTES,
              framed_of[id].done_cycle);
    end
    foreach (line_log.departures[i]) begin
      sched_departure_t departure;
      departure = line_log.departures[i];
      if (departure.out_if != target_if) continue;
      if (!flow_of_id.exists(departure.id)) begin
        env.fail($sformatf(
                 "packet %0d on interface %0d belongs to no reserved flow", departure.id, target_if
                 ));
        continue;
      end
      $fwrite(fd, "departure %0d %0d %0d\n", flow_of_id[departure.id], departure.bytes,
              departure.cycle);
    end
    $fclose(fd);
    status = $system("python3 dv/top/sched_rates.py sched_reserved.log");
    env.checks++;
    if (status != 0) env.fail($sformatf("the departure-log check failed (status %0d)", status));
  endtask

  // Reserved flows spread geometrically 1,000:1 on one interface of the reduced build, each
  // reached by its own exact-match entry from the fabric, every flow backlogged before the
  // interface opens at 2.5 Gb/s. Each flow's bytes over 50,000 cycles are checked against its
  // reservation and exact SCFQ by the departure-log script.
  task reserved32();
    localparam int unsigned FLOWS = 32;
    localparam int unsigned WINDOW = 50000;
    localparam int unsigned SIZE = 1500;
    localparam int unsigned BURST = 1500;
    localparam int unsigned SHIFT = 14;
    localparam int unsigned OPEN_DELAY = 3000;
    mzp_top_class classes;
    class_traffic_flow_t traffic[FLOWS];
    int unsigned target_if;
    int unsigned flows[$];
    int unsigned watched[$];
    bit flow_taken[int unsigned];
    bit bucket_taken[int unsigned];
    longint unsigned inv_weight[FLOWS];
    real share[FLOWS];
    real weight_total;
    logic [31:0] rate_field;
    real rate;
    real budget;
    sched_fill_t fill[$];
    int unsigned arrival_flow[$];
    longint unsigned arrived;
    longint unsigned first;
    int fd;
    int status;

    prepare(48, 10.0);
    env.watchdog = env.cycle + 1500000;
    classes = new(env);
    target_if = any_if();
    while (flows.size() < FLOWS) begin
      int unsigned flow;
      flow = $urandom_range(env.cfg.num_flows - 1, 0);
      if (flow_taken.exists(flow)) continue;
      flow_taken[flow] = 1'b1;
      flows.push_back(flow);
    end

    // Weights 2^20 times the smallest reservation over the flow's own, a bucket width shift that
    // holds a 1,500-byte packet of the slowest
    rate_field = mzp_sched_words::rate_field(gbps_to_bytes(2.5));
    rate = mzp_sched_words::rate_of(rate_field);
    weight_total = 0.0;
    for (int f = 0; f < FLOWS; f++) begin
      inv_weight[f] = longint'(1048576.0 / (1000.0 ** (real'(f) / real'(FLOWS - 1))));
      weight_total += 1.0 / real'(inv_weight[f]);
    end
    for (int f = 0; f < FLOWS; f++) begin
      share[f] = (1.0 / real'(inv_weight[f])) / weight_total;
      write_flow(flows[f], int'(inv_weight[f]), target_if);
    end
    env.note($sformatf({"interface %0d at %.5f bytes per cycle (2.5 Gb/s), burst %0d, %0d flows ",
                        "with inv_weight %0d to %0d, shares %.7f to %.5f, shift %0d"}, target_if,
                       rate, BURST, FLOWS, inv_weight[0], inv_weight[FLOWS-1], share[0],
                       share[FLOWS-1], SHIFT));
    write_interface(target_if, 0, 0, SHIFT);
    write_shaper(target_if, 1'b1, rate_field, BURST);

    // One exact-match entry per flow, each in a bucket of its own, whose action is the flow queue
    for (int f = 0; f < FLOWS; f++) begin
      mzp_action_t action;
      int unsigned bucket;
      do begin
        traffic[f] = classes.new_flow(1'b1, SIZE);
        bucket = model.bucket_of(traffic[f].base);
      end while (bucket_taken.exists(bucket));
      bucket_taken[bucket] = 1'b1;
      traffic[f].out_if = target_if;
      traffic[f].id = f;
      traffic[f].in_table = 1'b1;
      action = '0;
      action.kind = ACT_QUEUE;
      action.arg = {2'(QK_FLOW), 14'(flows[f])};
      model.add_flow(f, model.key_of(traffic[f].base), 1'b1, action, bucket);
    end
    classes.tables.load_exact();

    // Backlog every flow from the fabric with its share of the window and a few packets more,
    // in the order of the packets' GPS finish times
    budget = 1.2 * rate * real'(WINDOW);
    for (int f = 0; f < FLOWS; f++) begin
      int unsigned count;
      count = int'(share[f] * budget / real'(SIZE)) + 3;
      for (int k = 1; k <= count; k++) begin
        sched_fill_t item;
        item.at = real'(k) / share[f];
        item.flow = f;
        item.size = SIZE;
        fill.push_back(item);
      end
    end
    fill.sort with (item.at);
    foreach (fill[i]) begin
      mzp_packet pkt;
      class_input_t in;
      mzp_class_expect exp;
      int unsigned f;
      int unsigned queued;
      f = fill[i].flow;
      pkt = classes.flow_packet_of(traffic[f], SIZE, in);
      exp = model.predict(pkt, in);

      // A flow queue implies no interface, so the copy leaves on the IH's out_if
      queued = 0;
      foreach (exp.copies[k]) begin
        if (exp.copies[k].kind == QK_FLOW && exp.copies[k].qindex == flows[f]) begin
          exp.copies[k].dest = DEST_LINE;
          exp.copies[k].port = target_if;
          queued++;
        end
      end
      env.checks++;
      if (queued != 1 || exp.copies.size() != 1) begin
        env.fail($sformatf("the model gives a packet of flow %0d %0d copies, %0d to its flow queue",
                           flows[f], exp.copies.size(), queued));
      end
      sb.add_copies(exp);
      classes.offer(traffic[f], pkt);
      flow_of_id[pkt.id] = flows[f];
      arrival_flow.push_back(flows[f]);
    end
    env.note($sformatf("offered %0d packets of %0d bytes to the reserved flows from the fabric, %0d to %0d a flow",
                       fill.size(), SIZE, int'(share[0] * budget / real'(SIZE)) + 3,
                       int'(share[FLOWS-1] * budget / real'(SIZE)) + 3));

    // Open the interface once every packet is in
    while (!(env.fabric.idle() && env.fabric.quiet())) @(posedge env.ctl.clk);
    arrived = env.cycle;
    wait_cycles(OPEN_DELAY);
    env.checks++;
    if (line_log.count_on.exists(target_if)) begin
      env.fail($sformatf("interface %0d sent with a quantum of 0", target_if));
    end
    env.note($sformatf("every packet in by cycle %0d, interface %0d opened", arrived, target_if));
    watched.push_back(target_if);
    report_progress(watched, 10000);
    write_interface(target_if, DEFAULT_QUANTUM, 0, SHIFT);
    wait_first(target_if, 100000, first);
    if (first == 0) begin
      reporting = 1'b0;
      return;
    end
    env.note($sformatf("first departure on interface %0d at cycle %0d, window to %0d", target_if,
                       first, first + WINDOW));
    wait_until(first + WINDOW + 2000);
    reporting = 1'b0;

    // Let the backlogs go at line rate
    env.note("window over, shaper off to drain the queues");
    write_shaper(target_if, 1'b0, rate_field, BURST);
    quiet(100000);
    settle("reserved flows");

    // Departure log for the script
    fd = $fopen("sched_reserved.log", "w");
    env.checks++;
    if (fd == 0) begin
      env.fail("cannot write sched_reserved.log");
      return;
    end
    $fwrite(fd, "rate %.12f\n", rate);
    $fwrite(fd, "window %0d %0d\n", first, first + WINDOW);
    $fwrite(fd, "largest %0d\n", SIZE);
    $fwrite(fd, "basis served\n");
    $fwrite(fd, "bound %0d %0d\n", 1 << SHIFT, SIZE);
    for (int f = 0; f < FLOWS; f++) $fwrite(fd, "flow %0d %0d\n", flows[f], inv_weight[f]);
    foreach (arrival_flow[i]) $fwrite(fd, "arrival %0d %0d %0d\n", arrival_flow[i], SIZE, arrived);
    foreach (line_log.departures[i]) begin
      sched_departure_t departure;
      departure = line_log.departures[i];
      if (departure.out_if != target_if) continue;
      if (!flow_of_id.exists(departure.id)) begin
        env.fail($sformatf("packet %0d on interface %0d belongs to no reserved flow", departure.id,
                           target_if));
        continue;
      end
      $fwrite(fd, "departure %0d %0d %0d\n", flow_of_id[departure.id], departure.bytes,
              departure.cycle);
    end
    $fclose(fd);
    status = $system({"python3 dv/top/sched_rates.py sched_reserved.log >sched_rates.out; ",
                      "code=$?; cat sched_rates.out; exit $code"});
    env.checks++;
    if (status != 0) begin
      env.fail($sformatf("the departure-log check failed (status %0d): %s", status,
                         script_summary("sched_rates.out")));
    end
  endtask

  // The script's worst-flow line, for the failure message
  function string script_summary(string path);
    int fd;
    string line;
    string found;
    found = "no summary";
    fd = $fopen(path, "r");
    if (fd == 0) return found;
    while ($fgets(line, fd) > 0) begin
      if (line.len() > 26 && line.substr(0, 24) == "rates: largest flow error") begin
        found = line.substr(7, line.len() - 2);
        for (int i = 0; i + 12 < found.len(); i++) begin
          if (found.substr(i, i + 11) == ", departures") begin
            found = found.substr(0, i - 1);
            break;
          end
        end
      end
    end
    $fclose(fd);
    return found;
  endfunction

  // Shapers at a low, a middle and a high rate with 20 bytes of framing overhead, long-run error
  // at most 0.05% of the rate plus one packet
  task shaper();
    localparam int unsigned OVERHEAD = 20;
    localparam int unsigned HIGH_WINDOW = 100000;
    localparam int unsigned LOW_RUN = 300000;
    string names[3] = '{"4 Mb/s", "100 Mb/s", "5 Gb/s"};
    real gbps[3] = '{0.004, 0.1, 5.0};
    int unsigned smallest[3] = '{64, 576, 64};
    int unsigned largest[3] = '{64, 576, 1500};
    int unsigned interfaces[$];
    int unsigned taken[$];
    logic [31:0] fields[3];
    real rates[3];
    longint unsigned first[3];
    longint unsigned last_first;
    longint unsigned offered;
    real worst;
    real worst_point;

    prepare(48, 10.0);
    env.watchdog = env.cycle + 3000000;
    other_interfaces(3, taken, interfaces);
    for (int k = 0; k < 3; k++) begin
      fields[k] = mzp_sched_words::rate_field(gbps_to_bytes(gbps[k]));
      rates[k]  = mzp_sched_words::rate_of(fields[k]);
      write_interface(interfaces[k], DEFAULT_QUANTUM, OVERHEAD, 0);
    end

    // Shapers start with the traffic, so that no bucket has filled beforehand
    for (int k = 0; k < 3; k++) begin
      write_shaper(interfaces[k], 1'b1, fields[k], burst_for(rates[k]));
      if (k == 2) begin
        offered = feed_interface(
            interfaces[k],
            longint'(1.2 * rates[k] * real'(HIGH_WINDOW + 30000)),
            smallest[k],
            largest[k]
        );
      end else begin
        offered = feed_interface(
            interfaces[k],
            longint'(1.3 * rates[k] * real'(LOW_RUN)) + 5 * largest[k],
            smallest[k],
            largest[k]
        );
      end
      env.note($sformatf(
               "interface %0d shaped to %s (%.7f bytes per cycle), %0d bytes offered",
               interfaces[k],
               names[k],
               rates[k],
               offered
               ));
    end
    report_progress(interfaces, 50000);
    last_first = 0;
    for (int k = 0; k < 3; k++) begin
      wait_first(interfaces[k], 100000, first[k]);
      if (first[k] > last_first) last_first = first[k];
    end
    wait_until(last_first + LOW_RUN + 1000);
    reporting = 1'b0;
    worst = 0.0;
    worst_point = 0.0;
    for (int k = 0; k < 3; k++) begin
      sched_departure_t seen[$];
      real excursion;
      longint unsigned at_cycle;
      int start_at;
      int end_at;
      longint unsigned charged;
      longint unsigned elapsed;
      real expected;
      real error;
      real allowance;
      line_log.of_interface(interfaces[k], seen);

      // From the fourth packet, or past the first bucket for the high rate, to the last one
      // while the interface is still backlogged
      start_at = 3;
      end_at   = seen.size() - 1;
      if (k == 2) begin
        while (start_at < seen.size() && seen[start_at].cycle < first[k] + 10000) start_at++;
        while (end_at > start_at && seen[end_at].cycle > first[k] + 10000 + HIGH_WINDOW) end_at--;
        env.checks++;
        if (seen.size() == 0 || seen[seen.size()-1].cycle < seen[end_at].cycle + 2000) begin
          env.fail($sformatf("interface %0d ran dry before its window ended", interfaces[k]));
        end
      end else begin
        int unsigned waiting;
        while (end_at > start_at && seen[end_at].cycle > first[k] + LOW_RUN) end_at--;
        waiting = 0;
        foreach (sb.expected[id]) begin
          if (sb.expected[id].dest == DEST_LINE && sb.expected[id].port == interfaces[k]) waiting++;
        end
        env.checks++;
        if (waiting == 0) begin
          env.fail($sformatf("interface %0d ran dry before its window ended", interfaces[k]));
        end
      end
      env.checks++;
      if (end_at <= start_at + 4) begin
        env.fail($sformatf("interface %0d: only %0d packets left", interfaces[k], seen.size()));
        continue;
      end
      charged = 0;
      for (int i = start_at; i < end_at; i++) charged += seen[i].bytes + OVERHEAD;
      elapsed = seen[end_at].cycle - seen[start_at].cycle;
      expected = rates[k] * real'(elapsed);
      error = real'(charged) - expected;
      allowance = 0.0005 * expected + real'(largest[k] + OVERHEAD);
      env.note($sformatf(
               {
                 "interface %0d at %s: %0d bytes charged over %0d cycles (%0d packets), ",
                 "%.1f at the rate, error %.1f bytes (%.4f%% of the rate), %.3f of the ",
                 "allowed %.1f"
               },
               interfaces[k],
               names[k],
               charged,
               elapsed,
               end_at - start_at,
               expected,
               error,
               100.0 * error / expected,
               ratio(
                   error, allowance
               ),
               allowance
               ));
      if (ratio(error, allowance) > worst) worst = ratio(error, allowance);
      env.checks++;
      if (ratio(error, allowance) > 1.0) begin
        env.fail($sformatf(
                 "interface %0d at %s sent %0d bytes where its rate allows %.1f",
                 interfaces[k],
                 names[k],
                 charged,
                 expected
                 ));
      end

      // The same error at every departure of the window, which a shaper that lets several
      // packets go at once exceeds between its bursts
      excursion = 0.0;
      at_cycle  = 0;
      charged   = 0;
      for (int i = start_at + 1; i <= end_at; i++) begin
        real point;
        charged += seen[i-1].bytes + OVERHEAD;
        point = real'(charged) - rates[k] * real'(seen[i].cycle - seen[start_at].cycle);
        if (ratio(point, allowance) > ratio(excursion, allowance)) begin
          excursion = point;
          at_cycle  = seen[i].cycle;
        end
      end
      env.note($sformatf(
               {
                 "interface %0d at %s: largest error at a departure %.1f bytes at cycle ",
                 "%0d, %.3f of the allowed %.1f"
               },
               interfaces[k],
               names[k],
               excursion,
               at_cycle,
               ratio(
                   excursion, allowance
               ),
               allowance
               ));
      if (ratio(excursion, allowance) > worst_point) worst_point = ratio(excursion, allowance);
      env.checks++;
      if (ratio(excursion, allowance) > 1.0) begin
        env.fail($sformatf(
                 "interface %0d at %s was %.1f bytes off its rate at cycle %0d",
                 interfaces[k],
                 names[k],
                 excursion,
                 at_cycle
                 ));
      end
    end
    env.note($sformatf(
             {
               "largest shaper error %.3f of the allowance over the window, %.3f at ",
               "any departure"
             },
             worst,
             worst_point
             ));
    foreach (interfaces[k]) write_shaper(interfaces[k], 1'b0, fields[k], 1000);
    quiet(100000);
    settle("shapers");
  endtask

  // Registers of the line scheduler
  task read_linesched(int unsigned offset, output logic [31:0] value);
    env.read(LINESCHED_BASE + offset, value);
  endtask

  // Processor packets that left for one queue
  int unsigned proc_seen[int unsigned];
  int unsigned proc_taken;

  task count_proc();
    while (proc_taken < env.proc_adapter.credits_due.size()) begin
      int unsigned proc_queue;
      proc_queue = env.proc_adapter.credits_due[proc_taken];
      proc_seen[proc_queue] = proc_seen.exists(proc_queue) ? proc_seen[proc_queue] + 1 : 1;
      proc_taken++;
    end
  endtask

  // Wait until the queue has sent what the model allows, hold a while, and compare
  task settle_window(mzp_proc_window_model window_model, int unsigned proc_queue, string what);
    longint unsigned start;
    logic [31:0] value;
    longint unsigned excess_packets;
    longint unsigned excess_bytes;
    start = env.cycle;
    do begin
      @(posedge env.ctl.clk);
      count_proc();
    end while ((!proc_seen.exists(
        proc_queue
    ) || proc_seen[proc_queue] < window_model.sent) && env.cycle < start + 40000);

    // A queue at its window must stay there
    wait_cycles(4000);
    count_proc();
    env.checks++;
    if (!proc_seen.exists(proc_queue) || proc_seen[proc_queue] != window_model.sent) begin
      env.fail($sformatf(
               "%s: %0d packets left queue %0d, the window allows %0d",
               what,
               proc_seen.exists(
                   proc_queue
               ) ? proc_seen[proc_queue] : 0,
               proc_queue,
               window_model.sent
               ));
    end
    read_linesched(32'hC00 + 4 * proc_queue, value);
    env.expect_eq(value, window_model.outstanding, $sformatf(
                  "%s: PROC_OUTSTANDING%0d", what, proc_queue));
    env.read_stat(mzp_stats_pkg::STAT_EVT_BASE + mzp_stats_pkg::EVT_LINE_EXCESS_CREDIT,
                  excess_packets, excess_bytes);
    env.expect_eq(32'(excess_packets), window_model.excess, {what, ": excess credits counted"});
    env.note($sformatf(
             "%s: %0d sent, %0d outstanding, %0d still queued, %0d excess credits",
             what,
             window_model.sent,
             window_model.outstanding,
             window_model.queued,
             window_model.excess
             ));
  endtask

  // Processor packet that carries window credits, either alone or with a datagram
  task send_credit(int unsigned proc_queue, int unsigned count, bit with_data);
    mzp_ih_t ih;
    ih = with_data ? proc_direct_ih() : '0;
    if (!with_data) ih.cmd = CMD_CREDIT;
    ih.credit_queue = PQ_W'(proc_queue);
    ih.credit_count = 4'(count);
    send_proc(ih, egress_packet($urandom_range(300, 64)));
  endtask

  // A processor queue held at its window, reopened by the credits of IH fields and of
  // PROC_CREDIT, with credits beyond the window counted
  task window();
    localparam int unsigned WINDOW_SIZE = 3;
    localparam int unsigned PACKETS = 10;
    mzp_proc_window_model window_model;
    int unsigned proc_queue;
    logic [31:0] value;
    prepare(48, 10.0);
    env.watchdog = env.cycle + 1000000;
    proc_queue   = $urandom_range(env.cfg.num_proc_queues - 1, 1);
    proc_taken   = env.proc_adapter.credits_due.size();
    window_model = env.model.proc_window(proc_queue, WINDOW_SIZE);
    env.write(LINESCHED_BASE + 32'h800 + 4 * proc_queue, WINDOW_SIZE);
    env.note($sformatf(
             "processor queue %0d with a window of %0d, %0d packets queued",
             proc_queue,
             WINDOW_SIZE,
             PACKETS
             ));
    for (int i = 0; i < PACKETS; i++) begin
      mzp_ih_t ih;
      ih = '0;
      ih.cmd = CMD_DIRECT;
      ih.qkind = QK_PROC;
      ih.qindex = QIDX_W'(proc_queue);
      ih.in_if = IF_W'(any_if());
      send_proc(ih, egress_packet($urandom_range(600, 64)));
    end
    window_model.arrive(PACKETS);
    settle_window(window_model, proc_queue, "held at the window");

    // One credit in a credit-only packet
    send_credit(proc_queue, 1, 1'b0);
    window_model.credit_sum += 1;
    window_model.credit_events++;
    window_model.credit(1);
    settle_window(window_model, proc_queue, "one credit from an IH");

    // Two credits riding on a datagram
    send_credit(proc_queue, 2, 1'b1);
    window_model.credit_sum += 2;
    window_model.credit_events++;
    window_model.credit(2);
    settle_window(window_model, proc_queue, "two credits on a datagram's IH");

    // Three through the register
    env.write(LINESCHED_BASE + 32'h024, (proc_queue << 8) | 3);
    window_model.credit(3);
    settle_window(window_model, proc_queue, "three credits by PROC_CREDIT");

    // Beyond the window, by the register and then by an IH
    env.write(LINESCHED_BASE + 32'h024, (proc_queue << 8) | 5);
    window_model.credit(5);
    settle_window(window_model, proc_queue, "five credits by PROC_CREDIT");
    send_credit(proc_queue, 4, 1'b0);
    window_model.credit_sum += 4;
    window_model.credit_events++;
    window_model.credit(4);
    settle_window(window_model, proc_queue, "four credits from an IH");

    read_linesched(32'h014, value);
    env.expect_eq(value, window_model.credit_sum, "PROC_CREDITS");
    read_linesched(32'h018, value);
    env.expect_eq(value, window_model.credit_events, "CREDIT_EVENTS");
    env.checks++;
    if (window_model.queued != 0 || window_model.excess == 0) begin
      env.fail("the window test left packets queued or made no excess credit");
    end
    settle("processor window");
    check_counters();
  endtask

  // A flow alternating 9,216- and 64-byte packets beside two others on one interface. Every
  // flow is queued before the interface opens, and every departure is held to exact SCFQ and
  // the jitter bound. The alternating flow is the slowest, so that a tag made from the wrong
  // one of its two lengths moves its packet by more other bytes than the bound's two packets.
  task alternating();
    localparam int unsigned SHIFT = 10;
    localparam int unsigned PAIRS = 5;
    localparam int unsigned FLOWS = 3;
    int unsigned target_if;
    int unsigned flows[FLOWS];
    int unsigned weights[FLOWS] = '{5000, 1000, 4000};
    int unsigned counts[FLOWS];
    bit flow_taken[int unsigned];
    mzp_scfq_model scfq;
    logic [31:0] rate_field;
    real rate;
    longint unsigned width;
    longint unsigned sent;
    longint unsigned bound;
    longint unsigned margin;
    longint unsigned tag;
    real lag;
    real lag_bound;
    real worst_lag;
    real used;
    real worst_used;
    longint unsigned first;
    sched_departure_t seen[$];
    logic [31:0] value;

    prepare(48, 10.0);
    env.watchdog = env.cycle + 2000000;
    target_if = any_if();
    scfq = env.model.line_scheduler(target_if);
    for (int f = 0; f < FLOWS; f++) begin
      do flows[f] = $urandom_range(env.cfg.num_flows - 1, 0); while (flow_taken.exists(flows[f]));
      flow_taken[flows[f]] = 1'b1;
      write_flow(flows[f], weights[f], target_if);
      scfq.add_flow(flows[f], weights[f]);
    end

    // The interface stays closed (quantum 0) while the flows fill
    rate_field = mzp_sched_words::rate_field(gbps_to_bytes(5.0));
    rate = mzp_sched_words::rate_of(rate_field);
    width = 64'd1 << SHIFT;
    write_interface(target_if, 0, 0, SHIFT);
    write_shaper(target_if, 1'b1, rate_field, burst_for(rate));

    // The other flows last until the alternating one has finished
    counts[0] = 2 * PAIRS;
    for (int f = 1; f < FLOWS; f++) begin
      counts[f] = PAIRS * (MAX_PKT_BYTES + 64) * weights[0] / weights[f] / 700 + 4;
    end
    for (int f = 0; f < FLOWS; f++) begin
      bit big;
      big = $urandom_range(1, 0);
      for (int i = 0; i < counts[f]; i++) begin
        mzp_packet   pkt;
        int unsigned size;
        if (f == 0) begin
          size = big ? MAX_PKT_BYTES : 64;
          big  = !big;
        end else begin
          size = $urandom_range(1500, 64);
        end
        pkt = send_flow(flows[f], size);
        scfq.add_packet(pkt.id, flows[f], pkt.size());
      end
    end
    env.note($sformatf(
             {
               "interface %0d at 5 Gb/s, shift %0d: flow %0d alternating 9,216 and 64 ",
               "bytes (inv_weight %0d) beside flows %0d and %0d (%0d and %0d), %0d, %0d ",
               "and %0d packets"
             },
             target_if,
             SHIFT,
             flows[0],
             weights[0],
             flows[1],
             flows[2],
             weights[1],
             weights[2],
             counts[0],
             counts[1],
             counts[2]
             ));
    while (!env.proc_in.idle()) @(posedge env.ctl.clk);
    wait_cycles(3000);
    env.checks++;
    if (line_log.count_on.exists(target_if)) begin
      env.fail($sformatf("interface %0d sent with a quantum of 0", target_if));
    end
    read_linesched(32'h01C, value);
    env.note($sformatf("flows filled, %0d reserved-flow events, interface opened", value));
    write_interface(target_if, DEFAULT_QUANTUM, 0, SHIFT);
    wait_first(target_if, 20000, first);
    quiet(200000);
    settle("alternating flow");

    // Bytes through each departure against B(T + w) + 2 * L_max, and the departure time against
    // the exact SCFQ one plus the bound in cycles
    line_log.of_interface(target_if, seen);
    sent = 0;
    margin = '1;
    worst_used = 0.0;
    worst_lag = -1.0e9;
    lag_bound = (real'(width) * scfq.weight_sum() + real'(FLOWS + 2) * real'(scfq.largest)) / rate;
    foreach (seen[i]) begin
      if (!scfq.tag_of.exists(seen[i].id)) begin
        env.fail($sformatf(
                 "packet %0d on interface %0d was not sent to a flow", seen[i].id, target_if));
        continue;
      end
      sent += seen[i].bytes;
      tag   = scfq.tag_of[seen[i].id];
      bound = scfq.bytes_through(tag + width) + 2 * scfq.largest;
      used  = real'(sent) / real'(bound);
      if (used > worst_used) worst_used = used;
      if (bound >= sent && bound - sent < margin) margin = bound - sent;
      lag = real'(seen[i].cycle - first) - real'(scfq.bytes_through(tag)) / rate;
      if (lag > worst_lag) worst_lag = lag;
      env.checks++;
      if (sent > bound) begin
        env.fail($sformatf(
                 {
                   "packet %0d of flow %0d (%0d bytes, tag %0d) left after %0d bytes, ",
                   "exact SCFQ and the bound allow %0d"
                 },
                 seen[i].id,
                 scfq.flow_of[seen[i].id],
                 seen[i].bytes,
                 tag,
                 sent,
                 bound
                 ));
      end
    end
    env.checks++;
    if (seen.size() != scfq.tag_of.num()) begin
      env.fail($sformatf(
               "%0d packets left on interface %0d, %0d were sent",
               seen.size(),
               target_if,
               scfq.tag_of.num()
               ));
    end
    env.note($sformatf(
             {
               "%0d departures: bytes sent reach at most %.3f of B(T + w) + 2 L_max, ",
               "smallest margin %0d bytes"
             },
             seen.size(),
             worst_used,
             margin
             ));
    env.note($sformatf(
             {
               "latest departure %.0f cycles after exact SCFQ at the rate, %.3f of the ",
               "bound's %.0f cycles"
             },
             worst_lag,
             worst_lag / lag_bound,
             lag_bound
             ));
  endtask

  // Rates applied to every VOQ, from the fabric scheduler's window
  task read_applied(int unsigned num_voq, ref int unsigned applied[int unsigned]);
    for (int v = 0; v < num_voq; v++) begin
      logic [31:0] value;
      env.read(FABSCHED_BASE + 32'h800 + 4 * v, value);
      applied[v] = value[15:0];
    end
  endtask

  // Data cells and packet starts per VOQ, counted while the flag is set. They are members, because
  // a process that a task forks cannot write the task's variables in Verilator.
  int unsigned cells[int unsigned];
  int unsigned packets[int unsigned];
  bit counting;

  // Data cells toward every destination over a window against the rates applied to its VOQs.
  // The cells that the pacing rule charges, (len + 16) / 64 per packet, are given beside them.
  task fabric_cells();
    localparam int unsigned RATE = 600;
    localparam int unsigned WINDOW = 40000;
    localparam int unsigned PACE_BURST = 4;
    localparam int unsigned LARGEST = 129;
    mzp_top_xchg exchange;
    int unsigned sizes[$] = '{65, LARGEST};
    int unsigned count;
    int unsigned applied_start[int unsigned];
    int unsigned applied_end[int unsigned];
    int unsigned num_voq;
    longint unsigned start;
    real worst;
    real round;
    real voq_allowance;

    exchange = new(env);
    env.flow_count = 6;
    prepare(48, 5.0);
    num_voq = env.cfg.num_fab_ports * XCHG_CLASSES;
    exchange.setup(RATE / 2, 1'b1);
    for (int v = 0; v < num_voq; v++) exchange.player.fixed_rate[v] = RATE;
    exchange.player.fixed_rates = 1'b1;
    count = 5000;
    env.note($sformatf(
             "every VOQ paced at %0d (%.5f cells per cycle), %0d packets of 65 and %0d bytes at 5 Gb/s",
             RATE,
             real'(RATE) / 65536.0,
             count,
             LARGEST
             ));
    env.ingress_traffic(count, sizes, 5.0, 0);
    env.watchdog = env.cycle + 1500000;

    // Count data cells per VOQ on the fabric output
    counting = 1'b0;
    fork
      forever begin
        mzp_cell_hdr_t hdr;
        @(negedge env.ctl.clk);
        if (counting && env.fabric.vif.tx_valid === 1'b1) begin
          hdr = env.fabric.vif.tx_hdr;
          if (hdr.ctype == CELL_DATA) begin
            int unsigned voq;
            voq = hdr.dst * XCHG_CLASSES + hdr.cls;
            cells[voq] = cells.exists(voq) ? cells[voq] + 1 : 1;
            if (hdr.sop) packets[voq] = packets.exists(voq) ? packets[voq] + 1 : 1;
          end
        end
      end
    join_none

    // Count once the first sets apply, with the charged bytes of the fabric model beside it
    wait_cycles(8 * XCHG_PERIOD);
    exchange.check_applied();
    read_applied(num_voq, applied_start);
    env.fabric.pace_bytes.delete();
    env.fabric.pace_from = env.fabric.cycle;
    start = env.cycle;
    counting = 1'b1;
    for (int step = 0; step < 4; step++) begin
      int unsigned total;
      wait_cycles(WINDOW / 4);
      total = 0;
      foreach (cells[v]) total += cells[v];
      env.note($sformatf(
               "progress: %0d data cells on %0d VOQs in %0d cycles",
               total,
               cells.num(),
               env.cycle - start
               ));
    end
    counting = 1'b0;
    env.fabric.pace_from = '1;
    read_applied(num_voq, applied_end);
    exchange.check_applied();
    exchange.take_player_errors();

    // A bucket holds at most PACE_BURST cells plus one round, and one packet can take it below
    // zero, so a VOQ may run ahead of its rate by that and the cells of two packets
    round = real'(num_voq) * real'(RATE) / 65536.0;
    voq_allowance = real'(PACE_BURST) + round + 2.0 * real'((LARGEST + IH_BYTES + 63) / 64);
    worst = 0.0;
    for (int d = 0; d < env.cfg.num_fab_ports; d++) begin
      int unsigned dst_cells;
      int unsigned dst_packets;
      int unsigned active;
      real charged;
      real expected;
      real allowance;
      dst_cells = 0;
      dst_packets = 0;
      active = 0;
      charged = 0.0;
      expected = 0.0;
      for (int k = 0; k < XCHG_CLASSES; k++) begin
        int unsigned voq;
        voq = d * XCHG_CLASSES + k;
        if (!cells.exists(voq)) continue;
        dst_cells += cells[voq];
        dst_packets += packets.exists(voq) ? packets[voq] : 0;
        if (env.fabric.pace_bytes.exists(voq)) charged += real'(env.fabric.pace_bytes[voq]) / 64.0;
        expected += real'(applied_start[voq] > applied_end[voq] ? applied_start[voq] :
                              applied_end[voq]) * real'(WINDOW) / 65536.0;
        env.checks++;
        if (applied_start[voq] == 0 && applied_end[voq] == 0) begin
          env.fail($sformatf("VOQ %0d.%0d sent cells with no applied rate", d, k));
        end
        active++;
      end
      if (active == 0) continue;
      allowance = real'(active) * voq_allowance;
      env.note($sformatf(
               {
                 "destination %0d: %0d data cells for %0d packets on %0d VOQs, %.1f at ",
                 "the applied rates, %.1f charged by (len + 16) / 64, %.1f over the ",
                 "rates (%.3f of the allowed %.1f)"
               },
               d,
               dst_cells,
               dst_packets,
               active,
               expected,
               charged,
               real'(dst_cells) - expected,
               (real'(dst_cells) - expected) / allowance,
               allowance
               ));
      if ((real'(dst_cells) - expected) / allowance > worst) begin
        worst = (real'(dst_cells) - expected) / allowance;
      end
      env.checks++;
      if (real'(dst_cells) > expected + allowance) begin
        env.fail($sformatf(
                 {
                   "destination %0d took %0d data cells in %0d cycles, its applied ",
                   "rates allow %.1f"
                 },
                 d,
                 dst_cells,
                 WINDOW,
                 expected + allowance
                 ));
      end
    end
    env.checks++;
    if (cells.num() == 0) env.fail("no data cell left while paced");
    env.note($sformatf("largest excess over the applied rates %.3f of the allowance", worst));
    exchange.stop();
  endtask
endclass
