// Congestion tests of the top level

class mzp_top_congestion extends mzp_top_case;
  localparam real LINE_GBPS = 10.0;
  localparam int unsigned FILL_IF = 5;
  localparam int unsigned HELD_IF = 9;
  localparam int unsigned SOURCE_PORT = 3;
  localparam int unsigned SOURCE_CLASS = 2;
  localparam int unsigned LIMITED_CLASS = 5;

  mzp_admission_model admission;
  mzp_class_tables tables;

  function new(mzp_top_env env);
    super.new(env);
    admission = new();
  endfunction

  task run(string name);
    if (!env.unicast_path_built() || !env.has("linesched")) begin
      env.fail("the unicast and processor paths are not built in the top");
      return;
    end
    case (name)
      "pushout": pushout();
      default: env.fail($sformatf("unknown congestion test %s", name));
    endcase
  endtask

  function int unsigned flat_be(int unsigned index);
    return env.cfg.num_fab_ports * 8 + env.cfg.num_flows + index;
  endfunction

  task read_queue(int unsigned index, output int unsigned packets, output int unsigned chunks);
    table_word_t word;
    bit err;
    tables.window_read(TBL_QM_QCFG, flat_be(index), word, err);
    packets = word[48:32];
    chunks  = word[80:64];
  endtask

  // Packets of one interface queued in its four best-effort queues
  task interface_backlog(int unsigned line_if, output int unsigned packets);
    int unsigned count;
    int unsigned chunks;
    packets = 0;
    for (int q = 0; q < 4; q++) begin
      read_queue(line_if * 4 + q, count, chunks);
      packets += count;
    end
  endtask

  // One interface congested while nothing is dequeued: a packet limit on one of its queues and
  // push-out at its best-effort limit, each arrival's fate predicted before it is sent
  task pushout();
    int unsigned be_limit;
    int unsigned limited;
    int unsigned count;
    int unsigned first_count;
    int unsigned second_count;
    int unsigned admitted;
    int unsigned sizes[$] = '{576, 1500, 1100};
    mzp_packet bases[$];
    longint unsigned pushouts_before;
    longint unsigned limits_before;
    longint unsigned classes_before;
    longint unsigned packets;
    longint unsigned unused_bytes;
    prepare(48, LINE_GBPS);
    tables = new(env, model);
    env.watchdog = env.cycle + 1500000;

    // Hold the line output and let packets of another interface fill the path to it
    env.line_out.ready_pct = 0;
    env.note($sformatf("line output held, filling its path with packets of interface %0d", FILL_IF));
    for (int i = 0; i < 40; i++) begin
      send_fabric(other_port(), $urandom_range(7, 0), egress_packet(1500), FILL_IF);
    end
    while (!env.fabric.idle()) @(posedge env.ctl.clk);
    wait_cycles(3000);
    interface_backlog(FILL_IF, first_count);
    wait_cycles(2000);
    interface_backlog(FILL_IF, second_count);
    env.note($sformatf("interface %0d holds %0d and then %0d packets in its queues", FILL_IF,
                       first_count, second_count));
    env.checks++;
    if (first_count == 0 || first_count != second_count) begin
      env.fail("the held line output still takes packets, so the queues would not stand still");
      return;
    end

    // Best-effort limit of about 14 large packets, a packet limit of three on sub-queue 2, and
    // sub-queue 3 alone in an admission class of 15 chunks
    be_limit = 80;
    limited = HELD_IF * 4 + 2;
    env.write_reg("qm", "BE_LIMIT", be_limit);
    admission.be_limit = be_limit;
    tables.window_write(TBL_QM_QCFG, flat_be(limited), 3);
    admission.packet_limit[limited] = 3;
    tables.window_write(TBL_QM_QCFG, flat_be(HELD_IF * 4 + 3), table_word_t'(LIMITED_CLASS) << 24);
    env.write_reg("qm", $sformatf("CLASS_LIMIT%0d", LIMITED_CLASS), 15);
    admission.queue_class[HELD_IF*4+3] = LIMITED_CLASS;
    admission.class_limit[LIMITED_CLASS] = 15;
    env.read_stat(mzp_stats_pkg::STAT_EVT_BASE + mzp_stats_pkg::EVT_QM_PUSHOUT, pushouts_before,
                  unused_bytes);
    env.read_stat(mzp_stats_pkg::STAT_EVT_BASE + mzp_stats_pkg::EVT_QM_QLIMIT, limits_before,
                  unused_bytes);
    env.read_stat(mzp_stats_pkg::STAT_EVT_BASE + mzp_stats_pkg::EVT_QM_CLASS, classes_before,
                  unused_bytes);

    // Three flows for each of the four queues, all from one fabric input, so that arrivals
    // reach the queue manager one packet apart
    for (int sub = 0; sub < 4; sub++) begin
      int unsigned found;
      found = 0;
      while (found < 3) begin
        mzp_packet base;
        base = egress_packet(128);
        if (base.flow_hash() % 4 != sub) continue;
        bases.push_back(base);
        found++;
      end
    end
    count = 60;
    admitted = 0;
    env.note($sformatf("offering %0d packets of %0d flows to interface %0d, push-out at %0d chunks",
                       count, bases.size(), HELD_IF, be_limit));
    for (int i = 0; i < count; i++) begin
      mzp_packet pkt;
      class_input_t in;
      mzp_class_expect answer;
      int pushed;
      bit kept;
      pkt = bases[$urandom_range(bases.size() - 1, 0)].copy();
      env.size_packet(pkt, sizes[$urandom_range(sizes.size() - 1, 0)]);
      in = model.egress_input(HELD_IF, model.fabric_origin(SOURCE_PORT, SOURCE_CLASS));
      answer = model.predict(pkt, in);
      env.checks++;
      if (answer.copies.size() != 1 || answer.copies[0].kind != QK_BE) begin
        env.fail($sformatf("%s is not predicted to one best-effort queue", pkt.describe()));
        continue;
      end
      kept = admission.arrive(answer.copies[0].qindex, pkt.id, pkt.size(), pushed);
      if (kept) begin
        sb.add(model.departure(answer, in));
        admitted++;
      end
      if (pushed >= 0) sb.withdraw(pushed);
      env.fabric.send(SOURCE_PORT, SOURCE_CLASS,
                      fabric_ih(SOURCE_PORT, SOURCE_CLASS, HELD_IF, pkt.size()), pkt);
    end
    while (!env.fabric.idle()) @(posedge env.ctl.clk);
    wait_cycles(2000);
    env.note($sformatf({"model: %0d admitted, %0d discarded at the packet limit and %0d at the ",
                        "class limit, %0d pushed out"}, admitted, admission.discarded,
                       admission.class_discarded, admission.pushed_out));
    env.checks++;
    if (admission.pushed_out == 0 || admission.discarded == 0 || admission.class_discarded == 0)
    begin
      env.fail("the traffic missed the push-out, the packet limit or the class limit");
    end

    // Each queue of the interface holds what the model left in it
    for (int q = 0; q < 4; q++) begin
      int unsigned queue_packets;
      int unsigned queue_chunks;
      read_queue(HELD_IF * 4 + q, queue_packets, queue_chunks);
      env.checks++;
      if (queue_packets != admission.packets_in(HELD_IF * 4 + q) ||
          queue_chunks != admission.chunks_in(HELD_IF * 4 + q)) begin
        env.fail($sformatf("queue %0d holds %0d packets in %0d chunks, the model %0d in %0d",
                           HELD_IF * 4 + q, queue_packets, queue_chunks,
                           admission.packets_in(HELD_IF * 4 + q),
                           admission.chunks_in(HELD_IF * 4 + q)));
      end else begin
        env.note($sformatf("queue %0d holds %0d packets in %0d chunks as predicted",
                           HELD_IF * 4 + q, queue_packets, queue_chunks));
      end
    end

    // Release the output: every packet the model kept leaves, in flow order, and no other
    env.line_out.ready_pct = 100;
    settle("push-out");
    env.read_stat(mzp_stats_pkg::STAT_EVT_BASE + mzp_stats_pkg::EVT_QM_PUSHOUT, packets,
                  unused_bytes);
    env.expect_eq(packets - pushouts_before, admission.pushed_out, "push-out drops counted");
    env.read_stat(mzp_stats_pkg::STAT_EVT_BASE + mzp_stats_pkg::EVT_QM_QLIMIT, packets,
                  unused_bytes);
    env.expect_eq(packets - limits_before, admission.discarded, "packet-limit discards counted");
    env.read_stat(mzp_stats_pkg::STAT_EVT_BASE + mzp_stats_pkg::EVT_QM_CLASS, packets,
                  unused_bytes);
    env.expect_eq(packets - classes_before, admission.class_discarded,
                  "class-limit discards counted");
    env.check_chunks("push-out");
    env.check_pcap();
  endtask
endclass
