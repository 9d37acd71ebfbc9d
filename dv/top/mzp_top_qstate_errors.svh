// Uncorrectable queue state words under traffic

class mzp_top_qstate_errors extends mzp_top_ram_errors;
  localparam int unsigned QUEUE_WORDS = 3;

  // Flat queues that a two-bit flip may have broken
  bit candidate[int unsigned];

  function new(mzp_top_env env);
    super.new(env);
  endfunction

  function int unsigned be_base();
    return env.cfg.num_fab_ports * 8 + env.cfg.num_flows;
  endfunction

  function int unsigned proc_base();
    return be_base() + env.cfg.num_if * 4;
  endfunction

  // Flat queue that a predicted packet passes through, or -1 when none is known
  function int queue_of(mzp_expect exp);
    int unsigned out_if;
    int unsigned sub;
    case (exp.dest)
      DEST_FABRIC: return int'(exp.ih.qindex);
      DEST_PROC: return int'(proc_base()) + int'(exp.ih.qindex);
      DEST_LINE: begin
        if ($sscanf(exp.flow, "line%d.%d", out_if, sub) == 2) begin
          return int'(be_base() + out_if * 4 + sub);
        end
      end
      default: ;
    endcase
    return -1;
  endfunction

  // Queues holding predicted packets, busiest first
  function void busy_queues(ref int unsigned queues[$]);
    int unsigned count[int unsigned];
    int q;
    foreach (sb.expected[id]) begin
      q = queue_of(sb.expected[id]);
      if (q < 0) continue;
      count[q] = count.exists(q) ? count[q] + 1 : 1;
    end
    queues.delete();
    foreach (count[q]) queues.push_back(q);
    queues.shuffle();
  endfunction

  function int unsigned chunks_of(mzp_expect exp);
    return (exp.pkt.size() + IH_BYTES + 255) / 256;
  endfunction

  task run_all();
    int unsigned interfaces[$];
    int unsigned queues[$];
    int unsigned sizes[$] = '{64, 129, 300, 576, 1500};
    int unsigned picked;
    bit iface_done;
    int unsigned ifc;
    int unsigned missing;
    int unsigned missing_chunks;
    int unsigned stray;
    int unsigned corr;
    int unsigned uncorr;
    int unsigned class_chunks;
    logic [31:0] value;
    logic [31:0] free0;
    logic [31:0] free1;
    logic [31:0] chained;
    logic [31:0] leaked;
    logic [31:0] free_desc;
    logic [31:0] queued_desc;
    logic [31:0] leaked_desc;
    logic [31:0] broken_drops;
    if (!env.unicast_path_built() || !env.has("qm") || !env.has("bufmgr")) begin
      env.fail("the unicast path, the queue manager and the buffer manager are not built");
      return;
    end
    env.watchdog = env.cycle + 3000000;
    prepare();
    all_interfaces(interfaces);
    env.write_reg("ctrl", "SCRUB_PERIOD", 0);
    clear_ecc();
    env.flow_count = 16;

    // Fill the queues with the outputs held, and flip words while arrivals still come
    env.note("two-bit flips in queue state words under traffic, with the outputs held");
    hold(1'b1);
    env.ingress_traffic(300, sizes, 10.0, 0);
    env.egress_traffic(300, sizes);
    wait_cycles(4000);
    busy_queues(queues);
    env.note($sformatf("%0d queues hold predicted packets", queues.size()));
    picked = 0;
    iface_done = 1'b0;
    foreach (queues[i]) begin
      if (picked == 2 * QUEUE_WORDS) break;
      if (candidate.exists(queues[i])) continue;

      // The interface counts of the first busy best-effort queue
      if (!iface_done && queues[i] >= be_base() && queues[i] < proc_base()) begin
        ifc = (queues[i] - be_base()) / 4;
        iface_done = 1'b1;
        flip(RAMID_QM_BASE + 5, ifc, 1'b1);
        for (int k = 0; k < 4; k++) candidate[be_base()+ifc*4+k] = 1'b1;
        env.note($sformatf(
                 "interface %0d: best-effort queues %0d to %0d may break",
                 ifc,
                 be_base() + ifc * 4,
                 be_base() + ifc * 4 + 3
                 ));
        wait_cycles(INJECT_GAP);
        continue;
      end

      // Enqueue-side and dequeue-side words in turn
      flip(RAMID_QM_BASE + 3 + (picked % 2), queues[i], 1'b1);
      candidate[queues[i]] = 1'b1;
      picked++;
      wait_cycles(INJECT_GAP);
    end
    env.note($sformatf("%0d queues may break", candidate.num()));

    // Let the outputs go, and send more to every queue so that arrivals meet the broken ones
    hold(1'b0);
    env.ingress_traffic(200, sizes, 10.0, 0);
    env.egress_traffic(200, sizes);
    env.drain(8000);

    // Packets of any other queue have left, in order and once, as the scoreboard checked
    missing = 0;
    missing_chunks = 0;
    stray = 0;
    foreach (sb.expected[id]) begin
      int q;
      q = queue_of(sb.expected[id]);
      if (q >= 0 && candidate.exists(q)) begin
        missing++;
        missing_chunks += chunks_of(sb.expected[id]);
      end else begin
        stray++;
        if (stray <= 8) begin
          env.fail($sformatf(
                   "%s never left, and its queue %0d had no flipped word",
                   sb.expected[id].pkt.describe(),
                   q
                   ));
        end
      end
    end
    env.checks++;
    if (stray != 0) env.fail($sformatf("%0d packets of unbroken queues never left", stray));
    if (sb.lost != 0) env.fail($sformatf("%0d packets skipped in their flows", sb.lost));
    env.note(
        $sformatf(
        "%0d packets (%0d chunks) of possibly broken queues never left", missing, missing_chunks));
    sb.forget_all();

    // The missing packets are either held in the broken queues or discarded at them
    read_stat_count(mzp_stats_pkg::EVT_QM_BROKEN, broken_drops);
    env.read(env.regs.find("qm", "FREE_DESC"), free_desc);
    env.read(env.regs.find("qm", "QUEUED_DESC"), queued_desc);
    env.read(env.regs.find("qm", "LEAKED_DESC"), leaked_desc);
    class_chunks = 0;
    for (int c = 0; c < 8; c++) begin
      env.read(env.regs.find("qm", $sformatf("CLASS_OCC%0d", c)), value);
      class_chunks += value;
    end
    env.note($sformatf(
             "queue manager: %0d descriptors held in broken queues with %0d chunks, %0d arrivals discarded at them",
             queued_desc,
             class_chunks,
             broken_drops
             ));
    env.checks += 5;
    if (broken_drops == 0 || queued_desc == 0) env.fail("no flipped word broke a queue");
    if (queued_desc + broken_drops != missing) begin
      env.fail($sformatf(
               "%0d packets missing, but %0d held and %0d discarded at broken queues",
               missing,
               queued_desc,
               broken_drops
               ));
    end
    if (class_chunks > missing_chunks) begin
      env.fail($sformatf(
               "broken queues hold %0d chunks, more than the %0d of the missing packets",
               class_chunks,
               missing_chunks
               ));
    end
    if (leaked_desc != 0 || free_desc + queued_desc != env.cfg.num_desc) begin
      env.fail($sformatf(
               "descriptors free %0d, queued %0d, leaked %0d", free_desc, queued_desc, leaked_desc
               ));
    end
    expect_stat("descriptor errors", mzp_stats_pkg::EVT_QM_DESC_ERR, 0);
    expect_stat("link errors", mzp_stats_pkg::EVT_QM_LINK_ERR, 0);

    // Chunks are conserved, and the buffer holds exactly what the broken queues hold
    env.read(env.regs.find("bufmgr", "FREE0"), free0);
    env.read(env.regs.find("bufmgr", "FREE1"), free1);
    env.read(env.regs.find("bufmgr", "CHAINED"), chained);
    env.read(env.regs.find("bufmgr", "LEAKED"), leaked);
    env.note($sformatf(
             "buffer: chunks free %0d + %0d, chained %0d, leaked %0d", free0, free1, chained, leaked
             ));
    env.checks += 3;
    if (free0 + free1 + chained + leaked != env.cfg.num_chunks) begin
      env.fail($sformatf(
               "free, chained and leaked chunks add up to %0d, not %0d",
               free0 + free1 + chained + leaked,
               env.cfg.num_chunks
               ));
    end
    if (leaked != 0) env.fail($sformatf("%0d chunks leaked by the buffer manager", leaked));
    if (chained < class_chunks || chained > class_chunks + REASM_POOL_CHUNKS) begin
      env.fail($sformatf("%0d chunks chained, but the broken queues hold %0d", chained, class_chunks
               ));
    end

    // Every flipped RAM counted its word
    for (int r = 3; r <= 5; r++) begin
      read_ecc(RAMID_QM_BASE + r, corr, uncorr);
      env.note($sformatf("%s: %0d uncorrectable reads", ram_name(RAMID_QM_BASE + r), uncorr));
      env.checks++;
      if (uncorr == 0)
        env.fail($sformatf("%s counted no uncorrectable read", ram_name(RAMID_QM_BASE + r)));
    end
    expect_irq(IRQ_ECC_UNCORR, "ECC_UNCORR");
    expect_irq(IRQ_QM_DROP, "QM_DROP");

    // A reset returns the broken queues, and traffic runs clean after it
    env.note("reset, then clean traffic");
    env.reset();
    sb.abandon();
    env.configure();
    env.ingress_traffic(100, sizes, 10.0, 0);
    env.egress_traffic(100, sizes);
    settle("after the reset");
    env.check_chunks("after the reset");
  endtask
endclass
