// Live table updates through the update queue under line-rate traffic

class mzp_top_updates extends mzp_top_case;
  localparam real LINE_GBPS = 10.0;
  localparam int unsigned BACKLOG_BYTES = 3000;
  localparam int unsigned WALKS_WANTED = 8;

  mzp_top_class cls;
  mzp_top_sb usb;
  mzp_route_trie trie;

  // Traffic
  class_traffic_flow_t ingress[$];
  class_traffic_flow_t egress[$];
  class_traffic_flow_t hot[$];
  int unsigned hot_pct;
  int unsigned sizes[$];
  bit feeding;
  bit settling;
  int unsigned line_sent;
  int unsigned fabric_sent;

  // Window registers as last staged, and the queue as software counts it
  logic [31:0] staged[16];
  bit staged_valid;
  int unsigned staged_id;
  int unsigned staged_addr;
  int unsigned queued;
  int unsigned pushes;
  int unsigned barriers;
  longint unsigned barrier_max;
  longint unsigned barrier_sum;
  int unsigned barrier_count;

  function new(mzp_top_env env);
    super.new(env);
    cls = new(env);
    usb = env.sb;
    hot_pct = 50;
    sizes = '{64, 65, 129, 300, 576, 1500};
    feeding = 1'b0;
    settling = 1'b0;
    line_sent = 0;
    fabric_sent = 0;
    staged_valid = 1'b0;
    queued = 0;
    pushes = 0;
    barriers = 0;
    barrier_max = 0;
    barrier_sum = 0;
    barrier_count = 0;
  endfunction

  task run(string name);
    if (!env.unicast_path_built() || !env.has(
            "linesched"
        ) || !env.has(
            "exact"
        ) || !env.has(
            "gfilter"
        )) begin
      env.fail("the classifiers and the unicast path are not built in the top");
      return;
    end
    env.watchdog = env.cycle + 4000000;
    case (name)
      "route": route_updates(1'b0, 40);
      "route_full": route_updates(1'b1, 24);
      "route_walks": route_walks(12);
      "class": class_updates(24);
      "barrier": barrier_irq(16);
      default: env.fail($sformatf("unknown update test %s", name));
    endcase
  endtask

  // First beats timed, traffic fed behind a short backlog
  task start_traffic();
    env.line_in.accepted.delete();
    fork
      forever begin
        @(posedge env.ctl.clk);
        while (env.line_in.accepted.size() > 0) begin
          mzp_packet pkt;
          pkt = env.line_in.accepted.pop_front();
          usb.started(pkt.id, env.cycle - 2);
        end
      end
      forever begin
        @(posedge env.ctl.clk);
        if (!feeding || settling) continue;
        while (ingress.size() > 0 && line_backlog() < BACKLOG_BYTES) send_one(pick_flow(1'b0));
        while (egress.size() > 0 && fabric_backlog() < BACKLOG_BYTES) send_one(pick_flow(1'b1));
      end
    join_none
    feeding = 1'b1;
  endtask

  // A flow of one side, a hot one at hot_pct percent
  function class_traffic_flow_t pick_flow(bit egress_side);
    int unsigned picks[$];
    foreach (hot[i]) if (hot[i].egress == egress_side) picks.push_back(i);
    if (picks.size() > 0 && $urandom_range(99, 0) < hot_pct) begin
      return hot[picks[$urandom_range(picks.size()-1, 0)]];
    end
    if (egress_side) return egress[$urandom_range(egress.size()-1, 0)];
    return ingress[$urandom_range(ingress.size()-1, 0)];
  endfunction

  // Bytes waiting in the drivers, kept short so that a packet starts soon after it is predicted
  // and the feed can pause while a switch settles
  function int unsigned line_backlog();
    int unsigned total;
    total = 0;
    foreach (env.line_in.pending[i]) total += env.line_in.pending[i].size();
    return total;
  endfunction

  function int unsigned fabric_backlog();
    int unsigned total;
    total = 0;
    foreach (env.fabric.pending[key])
    foreach (env.fabric.pending[key][i]) begin
      total += env.fabric.pending[key][i].size();
    end
    return total;
  endfunction

  function void send_one(class_traffic_flow_t flow);
    mzp_packet pkt;
    class_input_t in;
    pkt = cls.flow_packet_of(flow, sizes[$urandom_range(sizes.size()-1, 0)], in);
    usb.add_versioned(pkt, in, model.predict(pkt, in), env.cycle);
    cls.offer(flow, pkt);
    if (flow.egress) fabric_sent++;
    else line_sent++;
  endfunction

  // Every packet still in flight gets its answer under the version that starts now
  function void open_version();
    int unsigned ids[$];
    usb.open_version(env.cycle);
    usb.open_ids(ids);
    foreach (ids[i])
    usb.revise(ids[i], model.predict(usb.entries[ids[i]].pkt, usb.entries[ids[i]].in));
  endfunction

  // Update queue
  task stage(table_write_t command);
    if (!staged_valid || staged_id != command.table_id) begin
      env.write(env.regs.find("ctrl", "TBL_ID"), command.table_id);
    end
    if (!staged_valid || staged_addr != command.addr) begin
      env.write(env.regs.find("ctrl", "TBL_ADDR"), command.addr);
    end
    for (int i = 0; i < 16; i++) begin
      if (!staged_valid || staged[i] != command.data[32*i+:32]) begin
        env.write(env.regs.find("ctrl", $sformatf("TBL_DATA%0d", i)), command.data[32*i+:32]);
        staged[i] = command.data[32*i+:32];
      end
    end
    staged_valid = 1'b1;
    staged_id = command.table_id;
    staged_addr = command.addr;
  endtask

  task push(int unsigned op);
    logic [31:0] status;
    int unsigned polls;
    polls = 0;
    while (queued >= 6 &&
    polls++
    < 400) begin
      env.read(env.regs.find("ctrl", "SEQ_STATUS"), status);
      queued = status[3:0];
      if (status[8]) begin
        env.fail("the update queue halted");
        return;
      end
    end
    env.write(env.regs.find("ctrl", "SEQ_PUSH"), op);
    queued++;
    pushes++;
  endtask

  task queue_write(table_write_t command);
    stage(command);
    push(0);
  endtask

  function table_write_t command_of(int unsigned id, int unsigned addr, table_word_t data);
    table_write_t command;
    command.table_id = id;
    command.addr = addr;
    command.data = data;
    return command;
  endfunction

  task wait_empty(string what, output longint unsigned at);
    logic [31:0] status;
    logic [31:0] error;
    int unsigned polls;
    polls = 0;
    do
      env.read(env.regs.find("ctrl", "SEQ_STATUS"), status);
    while (status[3:0] != 0 && !status[8] &&
    ++polls
    < 400);
    at = env.cycle;
    queued = status[3:0];
    env.checks++;
    if (status[8]) begin
      env.read(env.regs.find("ctrl", "SEQ_ERR"), error);
      env.fail($sformatf(
               "%s: the update queue halted on table %0d word %0d (SEQ_ERR 0x%08x)",
               what,
               error[25:20],
               error[19:0],
               error
               ));
    end else if (status[3:0] != 0) begin
      env.fail($sformatf("%s: %0d commands still queued after %0d polls", what, status[3:0], polls
               ));
    end
  endtask

  // A barrier, seen complete in SEQ_BARRIERS and in IRQ_STATUS
  task barrier(string what, bit quiet = 1'b0);
    longint unsigned start;
    longint unsigned latency;
    logic [31:0] count;
    logic [31:0] irq_status;
    int unsigned polls;
    start = env.cycle;
    push(1);
    barriers++;
    polls = 0;
    do
      env.read(env.regs.find("ctrl", "SEQ_BARRIERS"), count);
    while (count != barriers &&
    ++polls
    < 500);
    latency = env.cycle - start;
    env.expect_eq(count, barriers, {what, ": SEQ_BARRIERS"});
    env.read(env.regs.find("ctrl", "IRQ_STATUS"), irq_status);
    env.expect_eq(irq_status[IRQ_TBL_DONE], 1'b1, {what, ": IRQ_STATUS.TBL_DONE after the barrier"
                  });
    env.write(env.regs.find("ctrl", "IRQ_STATUS"), 32'h1 << IRQ_TBL_DONE);
    queued = 0;
    note_barrier(latency);
    if (!quiet)
      env.note($sformatf(
               "%s: barrier %0d complete, seen %0d cycles after its push", what, barriers, latency
               ));
  endtask

  function void note_barrier(longint unsigned latency);
    barrier_count++;
    barrier_sum += latency;
    if (latency > barrier_max) barrier_max = latency;
  endfunction

  task start_queue();
    logic [31:0] value;
    env.read(env.regs.find("ctrl", "SEQ_BARRIERS"), value);
    barriers = value;
    env.write(env.regs.find("ctrl", "IRQ_STATUS"), 32'h1 << IRQ_TBL_DONE);
    staged_valid = 1'b0;
    cls.tables.shadow_valid = 1'b0;
    queued = 0;
  endtask

  // Route tables
  function mzp_route_result_t random_result(int unsigned pick);
    mzp_route_result_t result;
    result = '0;
    result.out_port = PORT_W'(1 + pick % (env.cfg.num_fab_ports - 1));
    result.out_if = IF_W'(any_if());
    result.cls_valid = ($urandom_range(3, 0) == 0);
    result.cls = CLASS_W'($urandom_range(7, 0));
    case ($urandom_range(
        19, 0
    ))
      0: result.action = RT_PROC;
      1: result.action = RT_DROP;
      default: result.action = RT_FORWARD;
    endcase
    return result;
  endfunction

  function bit route_present(route_t route);
    foreach (model.routes[i]) begin
      if (model.routes[i].v6 == route.v6 && model.routes[i].len == route.len &&
          model.routes[i].addr == route.addr)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function void add_route(route_t route);
    if (!route_present(route)) model.routes.push_back(route);
  endfunction

  // IPv4 prefixes from /13 to /32, and IPv6 clusters along one path down to /128 with siblings
  function void make_update_routes(int unsigned count4, int unsigned clusters6);
    route_t route;
    mzp_route_result_t result;
    int unsigned lengths[$] = '{16, 32, 48, 64, 96, 120, 124, 128};
    model.routes.delete();
    model.routes_changed();
    for (int i = 0; i < count4; i++) begin
      route.v6   = 1'b0;
      route.len  = $urandom_range(32, 13);
      route.addr = {8'd10, 8'($urandom_range(3, 0)), $urandom, 80'h0};
      route.addr &= env.builder.prefix_mask(route.len);
      route.result = 35'(random_result(i));
      add_route(route);
    end
    for (int c = 0; c < clusters6; c++) begin
      logic [127:0] base;
      base = {8'h20, 8'($urandom_range(1, 0)), $urandom, $urandom, $urandom, 16'($urandom)};
      foreach (lengths[k]) begin
        route.v6 = 1'b1;
        route.len = lengths[k];
        route.addr = base & env.builder.prefix_mask(route.len);
        route.result = 35'(random_result(c + k));
        add_route(route);
      end
      for (int s = 1; s < 4; s++) begin
        route.len = 128;
        route.addr = base ^ 128'(s);
        route.result = 35'(random_result(c + s));
        add_route(route);
      end
    end

    // Default routes of both families
    route.len = 0;
    route.addr = '0;
    result = '0;
    result.out_port = PORT_W'(env.cfg.num_fab_ports - 1);
    result.action = RT_FORWARD;
    route.result = 35'(result);
    route.v6 = 1'b0;
    model.routes.push_front(route);
    route.v6 = 1'b1;
    model.routes.push_front(route);
  endfunction

  // Load through the backdoor, take the images over, and check them against the linear match
  task route_setup(bit full);
    if (full) env.make_full_routes(16384, 4096, 50);
    else make_update_routes(160, 24);
    env.route_backdoor = 1'b1;
    env.configure();
    env.line_in.bytes_per_cycle = LINE_GBPS * 1.0e9 / 8.0 / 80.0e6;
    env.fabric.bytes_per_cycle = LINE_GBPS * 1.0e9 / 8.0 / 80.0e6;
    trie = new(env.cfg.route_node_words);
    trie.import_images(env.builder);
    env.note($sformatf(
             "route trie: %0d prefixes in %0d words", model.routes.size(), trie.words_in_use()));
    self_check("loaded table", full ? 64 : 400);
    env.proc_credits();
    start_queue();
  endtask

  function logic [127:0] address_under(route_t route);
    logic [127:0] addr;
    addr = {$urandom, $urandom, $urandom, $urandom};
    addr = (addr & ~env.builder.prefix_mask(route.len)) | route.addr;
    if (!route.v6) addr[95:0] = '0;
    return addr;
  endfunction

  // Software's walk of its own images against the linear match of the model
  function void self_check(string what, int unsigned count);
    int unsigned mismatches;
    mismatches = 0;
    for (int i = 0; i < count; i++) begin
      route_t route;
      logic [127:0] addr;
      logic [34:0] walked;
      logic [34:0] linear;
      bit hit_walk;
      bit hit_linear;
      if (i < hot.size()) begin
        ip_info_t ip;
        ip = hot[i].base.info();
        route.v6 = (ip.version == 6);
        addr = ip.dst;
      end else begin
        route = model.routes[$urandom_range(model.routes.size()-1, 0)];
        addr  = address_under(route);
      end
      hit_walk   = trie.image.walk(addr, route.v6, walked);
      hit_linear = model.lookup(addr, route.v6, linear);
      env.checks++;
      if (hit_walk != hit_linear || (hit_walk && walked != linear)) begin
        if (mismatches++ < 4) begin
          env.fail($sformatf(
                   "%s: the route images give %0d/%09x for %032x, the linear match %0d/%09x",
                   what,
                   hit_walk,
                   walked,
                   addr,
                   hit_linear,
                   linear
                   ));
        end
      end
    end
    if (trie.out_of_words) env.fail({what, ": the route memories ran out of free words"});
  endfunction

  // Forget the model's remembered answers under a changed prefix
  function void forget_answers(route_t route);
    logic [128:0] stale[$];
    foreach (model.answers[key]) begin
      if (key[128] == route.v6 && (key[127:0] & env.builder.prefix_mask(
              route.len
          )) == route.addr) begin
        stale.push_back(key);
      end
    end
    foreach (stale[i]) model.answers.delete(stale[i]);
  endfunction

  // Traffic flows: line flows under the routes, and fabric flows
  function void make_pools(int unsigned ingress_count, int unsigned egress_count);
    for (int i = 0; i < ingress_count; i++) ingress.push_back(cls.new_flow(1'b0, 128));
    for (int i = 0; i < egress_count; i++) egress.push_back(cls.new_flow(1'b1, 128));
  endfunction

  // A line flow toward one destination
  function class_traffic_flow_t flow_to(logic [127:0] dst, bit v6);
    class_traffic_flow_t flow;
    string kinds[$];
    flow = cls.new_flow(1'b0, 128);
    if (v6) kinds = '{"tcp6", "udp6", "icmp6"};
    else kinds = '{"tcp4", "udp4", "icmp4"};
    flow.base = env.make_packet(kinds[$urandom_range(kinds.size()-1, 0)], 128, flow.in_if);
    flow.base.in_if = flow.in_if;
    env.set_destination(flow.base, dst);
    return flow;
  endfunction

  function string route_name(route_t route);
    if (route.v6) return $sformatf("%032x/%0d", route.addr, route.len);
    return $sformatf(
        "%0d.%0d.%0d.%0d/%0d",
        route.addr[127:120],
        route.addr[119:112],
        route.addr[111:104],
        route.addr[103:96],
        route.len
    );
  endfunction

  // A new prefix beside or below an existing one, so that it shares its nodes
  function route_t pick_insert();
    route_t route;
    route_t near;
    forever begin
      int unsigned keep;
      near = model.routes[$urandom_range(model.routes.size()-1, 0)];
      if (near.len < 13) continue;
      route.v6 = near.v6;
      route.len = near.v6 ? $urandom_range(128, 13) : $urandom_range(32, 13);
      keep = (route.len < near.len) ? route.len : near.len;
      keep = $urandom_range(keep, (keep > 8) ? keep - 8 : 0);
      route.addr = {$urandom, $urandom, $urandom, $urandom};
      route.addr = (near.addr & env.builder.prefix_mask(keep)) |
          (route.addr & ~env.builder.prefix_mask(keep));
      route.addr &= env.builder.prefix_mask(route.len);
      if (route.addr[127:116] != near.addr[127:116]) continue;
      if (!route_present(route)) break;
    end
    route.result = 35'(random_result($urandom));
    return route;
  endfunction

  function int pick_delete();
    int unsigned picks[$];
    foreach (model.routes[i]) if (model.routes[i].len >= 13) picks.push_back(i);
    if (picks.size() == 0) return -1;
    return picks[$urandom_range(picks.size()-1, 0)];
  endfunction

  // Apply a prefix change in the trie; the words ahead of the switch are queued at once
  task route_change(bit insert, route_t route, int index, output bit ok);
    if (insert) ok = trie.insert(route);
    else ok = trie.delete_route(route);
    env.checks++;
    if (!ok) begin
      env.fail($sformatf(
               "route model: the trie %s %s",
               insert ? "already holds" : "does not hold",
               route_name(
                   route
               )
               ));
      return;
    end
    foreach (trie.writes[i]) queue_write(trie.writes[i]);
  endtask

  // The switch: a new version in the model, the one word through the queue, and the queue seen
  // empty behind it
  task route_switch(bit insert, route_t route, int index, bit staged_already = 1'b0);
    longint unsigned settled;
    settling = 1'b1;
    if (insert) model.routes.push_back(route);
    else model.routes.delete(index);
    forget_answers(route);
    open_version();
    if (staged_already) push(0);
    else queue_write(trie.switch_write);
    wait_empty("route switch", settled);
    usb.close_version(settled);
    settling = 1'b0;
  endtask

  function string counts();
    return $sformatf(
        "%0d packets checked, %0d overlapped a switch (%0d old and %0d new answers)",
        usb.checked,
        usb.overlapped,
        usb.old_seen,
        usb.new_seen
    );
  endfunction

  // Prefixes inserted and deleted under line-rate traffic
  task route_updates(bit full, int unsigned steps);
    int unsigned writes_total;
    route_setup(full);
    make_pools(48, 16);
    start_traffic();
    wait_cycles(2000);
    writes_total = 0;
    for (int step = 0; step < steps; step++) begin
      route_t route;
      int index;
      bit insert;
      bit ok;
      int unsigned freed;
      string what;
      index  = pick_delete();
      insert = (step % 2 == 0) || index < 0;
      if (insert) route = pick_insert();
      else route = model.routes[index];
      route_change(insert, route, index, ok);
      if (!ok) break;
      writes_total += trie.writes.size() + 1;
      what = $sformatf("%s %s", insert ? "insert" : "delete", route_name(route));

      // Traffic toward the prefix, then the switch while it is in flight
      hot.delete();
      for (int i = 0; i < 6; i++) hot.push_back(flow_to(address_under(route), route.v6));
      wait_cycles($urandom_range(600, 200));
      route_switch(insert, route, index);
      barrier(what, 1'b1);
      freed = trie.reclaim();
      self_check(what, full ? 16 : 64);
      env.note($sformatf(
               "step %0d: %s, %0d words ahead of a switch of the %s, %0d words freed after the barrier, %0d reused so far; %s",
               step,
               what,
               trie.writes.size(),
               trie.switch_place,
               freed,
               trie.reused_words,
               counts()
               ));
      wait_cycles($urandom_range(800, 200));
    end
    finish_updates("route updates");
    env.note($sformatf(
             "route updates: %0d steps, %0d words through the queue, %0d freed words, %0d of them reused",
             steps,
             writes_total,
             trie.freed_words,
             trie.reused_words
             ));
    env.checks++;
    if (trie.reused_words == 0) env.fail("no freed word was reused after its barrier");
  endtask

  // A /128 deleted and put back while lookups walk through its level-28 node
  task route_walks(int unsigned rounds);
    route_t target[$];
    logic [127:0] base;
    int unsigned least;
    int unsigned seen_walks[$];
    route_setup(1'b0);

    // Twelve /128 prefixes in one last-level node under a /64, and every flow into that node
    base = {8'h2a, 8'h01, $urandom, $urandom, $urandom, 16'($urandom)} & ~128'hF;
    for (int v = 0; v < 12; v++) begin
      route_t route;
      bit ok;
      route.v6 = 1'b1;
      route.len = 128;
      route.addr = base | 128'(v);
      route.result = 35'(random_result(v));
      target.push_back(route);
    end
    begin
      route_t covering;
      bit ok;
      covering.v6 = 1'b1;
      covering.len = 64;
      covering.addr = base & env.builder.prefix_mask(64);
      covering.result = 35'(random_result(0));
      target.push_front(covering);
    end
    foreach (target[i]) begin
      bit ok;
      route_change(1'b1, target[i], -1, ok);
      if (!ok) return;
      route_switch(1'b1, target[i], -1);
    end
    barrier("cluster loaded");
    void'(trie.reclaim());
    self_check("cluster loaded", 64);
    sizes = '{100};
    for (int v = 0; v < 16; v++) ingress.push_back(flow_to(base | 128'(v), 1'b1));
    for (int v = 0; v < 16; v++) ingress.push_back(flow_to(base | 128'(v), 1'b1));
    make_pools(0, 8);
    start_traffic();
    wait_cycles(3000);
    least = '1;
    for (int round = 0; round < rounds; round++) begin
      route_t route;
      int index;
      bit insert;
      bit ok;
      logic [31:0] status;
      int unsigned walks;
      int unsigned polls;
      longint unsigned seen_at;
      string what;
      route = target[1+$urandom_range(target.size()-2, 0)];
      index = -1;
      foreach (model.routes[i]) begin
        if (model.routes[i].v6 && model.routes[i].len == 128 && model.routes[i].addr == route.addr)
          index = i;
      end
      insert = index < 0;
      route_change(insert, route, index, ok);
      if (!ok) return;
      what = $sformatf("%s %s", insert ? "insert" : "delete", route_name(route));
      hot.delete();
      hot.push_back(flow_to(route.addr, 1'b1));
      hot_pct = 50;

      // Only the switch is left: stage it, then push it once eight walks are in flight
      wait_cycles($urandom_range(400, 100));
      begin
        longint unsigned unused;
        wait_empty(what, unused);
      end
      stage(trie.switch_write);
      polls = 0;
      do begin
        env.read(env.regs.find("route", "STATUS"), status);
        walks   = status[5:1];
        seen_at = env.cycle;
      end while (walks < WALKS_WANTED &&
      ++polls
      < 400);
      route_switch(insert, route, index, 1'b1);
      env.read(env.regs.find("route", "STATUS"), status);
      seen_walks.push_back(walks);
      if (walks < least) least = walks;
      env.checks++;
      if (walks < WALKS_WANTED) begin
        env.fail($sformatf(
                 "%s: only %0d lookups in flight when the node word was pushed", what, walks));
      end
      barrier(what, 1'b1);
      void'(trie.reclaim());
      self_check(what, 32);
      env.note($sformatf(
               "round %0d: %s, switch of the %s pushed with %0d lookups in flight (%0d after it); %s",
               round,
               what,
               trie.switch_place,
               walks,
               status[5:1],
               counts()
               ));
      wait_cycles($urandom_range(600, 300));
    end
    finish_updates("route walks");
    env.note($sformatf(
             "route walks: at least %0d lookups in flight at each of %0d node writes", least, rounds
             ));
  endtask

  // Flow inserts and deletes, filter bank swaps and multicast list swaps
  task class_updates(int unsigned steps);
    int unsigned free_ids[$];
    int unsigned free_blocks[$];
    int unsigned reused_ids;
    int unsigned reused_blocks;
    int unsigned freed_ids[int unsigned];
    int unsigned freed_blocks[int unsigned];
    cls.mcast_pct = 8;
    cls.setup(env.cfg.num_flows / 2, 16);
    foreach (cls.pool[i]) begin
      if (cls.pool[i].egress) egress.push_back(cls.pool[i]);
      else ingress.push_back(cls.pool[i]);
    end
    for (int id = env.cfg.num_flows / 2; id < env.cfg.num_flows; id++) free_ids.push_back(id);
    for (int b = cls.next_block; b < 2 * env.cfg.num_mc_groups; b++) free_blocks.push_back(b);
    start_queue();
    start_traffic();
    wait_cycles(2000);
    reused_ids = 0;
    reused_blocks = 0;
    for (int step = 0; step < steps; step++) begin
      string what;
      int unsigned released_id;
      int unsigned released_block;
      released_id = '1;
      released_block = '1;
      case (step % 4)
        0: flow_insert(free_ids, freed_ids, reused_ids, what);
        1: flow_delete(released_id, what);
        2: filter_swap(what);
        default: group_swap(free_blocks, freed_blocks, reused_blocks, released_block, what);
      endcase
      barrier(what, 1'b1);

      // Words left behind come back only now, at the front, so that the next step reuses them
      if (released_id != '1) begin
        free_ids.push_front(released_id);
        freed_ids[released_id] = 1;
      end
      if (released_block != '1) begin
        free_blocks.push_front(released_block);
        freed_blocks[released_block] = 1;
      end
      env.note($sformatf("step %0d: %s; %s", step, what, counts()));
      wait_cycles($urandom_range(800, 200));
    end
    finish_updates("class updates");
    env.note($sformatf(
             "class updates: %0d flow identifiers and %0d list blocks reused after their barriers",
             reused_ids,
             reused_blocks
             ));
    env.checks++;
    if (reused_ids == 0 || reused_blocks == 0) env.fail("no freed entry or block was reused");
  endtask

  function int pick_pool(bit in_table);
    int unsigned picks[$];
    foreach (cls.pool[i]) if (cls.pool[i].in_table == in_table) picks.push_back(i);
    if (picks.size() == 0) return -1;
    return picks[$urandom_range(picks.size()-1, 0)];
  endfunction

  function table_word_t entry_bits(mzp_flow_key_t key, bit egress, mzp_action_t action, int next);
    table_word_t word;
    word = '0;
    word[296:0] = key;
    word[297] = egress;
    word[324:298] = action;
    if (next >= 0) begin
      word[338:325] = 14'(next);
      word[339] = 1'b1;
    end
    return word;
  endfunction

  // Version switch of a classification table
  task class_switch(table_write_t command, string what);
    longint unsigned settled;
    open_version();
    queue_write(command);
    wait_empty(what, settled);
    usb.close_version(settled);
    settling = 1'b0;
  endtask

  task flow_insert(ref int unsigned free_ids[$], ref int unsigned freed_ids[int unsigned],
                   ref int unsigned reused_ids, output string what);
    int f;
    int unsigned id;
    int unsigned bucket;
    int next;
    mzp_flow_key_t key;
    mzp_action_t action;
    class_traffic_flow_t focus;
    f = pick_pool(1'b0);
    focus = cls.pool[f];
    id = free_ids.pop_front();
    if (freed_ids.exists(id)) reused_ids++;
    bucket = model.bucket_of(focus.base);
    next = (model.chains.exists(bucket) && model.chains[bucket].size() > 0) ?
        model.chains[bucket][0] : -1;
    key = model.key_of(focus.base);
    action = cls.random_action(focus.egress, 1'b0);
    what = $sformatf(
        "insert of flow %0d at the head of bucket %0d%s",
        id,
        bucket,
        freed_ids.exists(
            id
        ) ? ", reusing a freed entry" : ""
    );

    // Counters and entry first, then the bucket word that links it
    queue_write(command_of(TBL_EXACT_COUNTER, id, '0));
    queue_write(command_of(TBL_EXACT_ENTRY, id, entry_bits(key, focus.egress, action, next)));
    hot.delete();
    hot.push_back(focus);
    wait_cycles($urandom_range(600, 200));
    settling = 1'b1;
    model.add_flow(id, key, focus.egress, action, bucket);
    model.move_to_head(id, bucket);
    cls.pool[f].in_table = 1'b1;
    cls.pool[f].id = id;
    class_switch(command_of(TBL_EXACT_BUCKET, bucket, cls.tables.bucket_word(bucket)), what);
  endtask

  task flow_delete(output int unsigned released_id, output string what);
    int f;
    int unsigned id;
    int unsigned bucket;
    int position;
    table_write_t command;
    class_traffic_flow_t focus;
    f = pick_pool(1'b1);
    focus = cls.pool[f];
    id = focus.id;
    bucket = model.bucket_of(focus.base);
    position = 0;
    foreach (model.chains[bucket][i]) if (model.chains[bucket][i] == id) position = i;
    what = $sformatf("delete of flow %0d at position %0d of bucket %0d", id, position + 1, bucket);
    hot.delete();
    hot.push_back(focus);
    wait_cycles($urandom_range(600, 200));

    // One write unlinks it: the bucket word or the entry ahead of it
    settling = 1'b1;
    model.remove_flow(id, bucket);
    if (position == 0) begin
      command = command_of(TBL_EXACT_BUCKET, bucket, cls.tables.bucket_word(bucket));
    end else begin
      int unsigned prev;
      prev = model.chains[bucket][position-1];
      command = command_of(
          TBL_EXACT_ENTRY,
          prev,
          cls.tables.entry_word(
              prev,
              (position < model.chains[bucket].size()) ? int'(model.chains[bucket][position]) : -1)
      );
    end
    cls.pool[f].in_table = 1'b0;
    class_switch(command, what);
    released_id = id;
  endtask

  task filter_swap(output string what);
    class_rule_t old_rules[$];
    class_rule_t new_rules[$];
    table_word_t image[int unsigned][int unsigned];
    int unsigned shadow;
    int unsigned count;
    logic [31:0] bank;
    old_rules = model.rules;
    new_rules = model.rules;
    for (int i = 0; i < 8; i++) begin
      int unsigned r;
      r = $urandom_range(new_rules.size() - 1, 0);
      if (i < 2) new_rules[r].exclusive = !new_rules[r].exclusive;
      new_rules[r].action = cls.random_action($urandom_range(1, 0), !new_rules[r].exclusive);
    end
    model.rules = new_rules;
    cls.tables.build_filter(image);
    model.rules = old_rules;

    // The shadow bank's changed words through the queue, then the swap
    shadow = 1 - cls.tables.active_bank;
    count = 0;
    foreach (cls.tables.filter_image[shadow][id]) begin
      foreach (cls.tables.filter_image[shadow][id][addr]) begin
        if (!image.exists(id) || !image[id].exists(addr)) begin
          queue_write(command_of(id, addr, '0));
          count++;
        end
      end
    end
    foreach (image[id]) begin
      foreach (image[id][addr]) begin
        if (!cls.tables.filter_image[shadow].exists(
                id
            ) || !cls.tables.filter_image[shadow][id].exists(
                addr
            ) || cls.tables.filter_image[shadow][id][addr] != image[id][addr]) begin
          queue_write(command_of(id, addr, image[id][addr]));
          count++;
        end
      end
    end
    what = $sformatf("filter swap to bank %0d after %0d queued words", shadow, count);
    hot.delete();
    wait_cycles($urandom_range(600, 200));
    settling = 1'b1;
    model.rules = new_rules;
    class_switch(command_of(TBL_GFILTER_SWAP, 0, '0), what);
    cls.tables.filter_image[shadow] = image;
    cls.tables.active_bank = shadow;
    env.read(env.regs.find("gfilter", "BANK"), bank);
    env.expect_eq(bank, shadow, "gfilter.BANK after a queued swap");
  endtask

  task group_swap(ref int unsigned free_blocks[$], ref int unsigned freed_blocks[int unsigned],
                  ref int unsigned reused_blocks, output int unsigned released_block,
                  output string what);
    int unsigned group;
    int unsigned block;
    int unsigned users[$];
    mzp_mc_copy_t list[$];
    table_word_t word;
    int unsigned copies;
    foreach (cls.pool[i]) begin
      if (cls.pool[i].in_table && model.flows[cls.pool[i].id].action.kind == ACT_MCAST &&
          model.lists.exists(
              model.flows[cls.pool[i].id].action.arg
          ))
        users.push_back(i);
    end
    if (users.size() > 0) begin
      group = model.flows[cls.pool[users[$urandom_range(users.size()-1, 0)]].id].action.arg;
    end else group = cls.random_group();
    block = free_blocks.pop_front();
    if (freed_blocks.exists(block)) reused_blocks++;
    copies = $urandom_range(16, 1);
    for (int k = 0; k < copies; k++) begin
      mzp_mc_copy_t copy;
      copy.out_if = IF_W'(any_if());
      if ($urandom_range(9, 0) == 0) copy.qid = {2'(QK_BE), 14'(copy.out_if * 4 + k % 4)};
      else copy.qid = {2'(QK_VOQ), 14'(other_port() * 8 + $urandom_range(7, 0))};
      list.push_back(copy);
    end
    what = $sformatf(
        "list of group %0d to block %0d with %0d copies%s",
        group,
        block,
        copies,
        freed_blocks.exists(
            block
        ) ? ", reusing a freed block" : ""
    );

    // New block first, then the group word
    word = '0;
    foreach (list[k]) word[24*k+:24] = list[k];
    queue_write(command_of(TBL_MC_LISTS, block, word));
    hot.delete();
    foreach (cls.pool[i]) begin
      if (cls.pool[i].in_table && model.flows[cls.pool[i].id].action.kind == ACT_MCAST &&
          model.flows[cls.pool[i].id].action.arg == group && !cls.pool[i].egress) begin
        hot.push_back(cls.pool[i]);
      end
    end
    wait_cycles($urandom_range(600, 200));
    settling = 1'b1;
    released_block = model.group_block[group];
    model.lists[group] = list;
    model.group_block[group] = block;
    word = '0;
    word[15:0] = 16'(block);
    word[20:16] = 5'(copies);
    class_switch(command_of(TBL_MC_GROUPS, group, word), what);
  endtask

  // Barrier completion in its register and as the interrupt
  task barrier_irq(int unsigned count);
    int unsigned enable;
    int unsigned status_addr;
    int unsigned irq_addr;
    int unsigned seen_waiting;
    int unsigned spare;
    logic [31:0] value;
    longint unsigned unused;
    logic [127:0] base;
    route_setup(1'b0);
    enable = env.regs.find("ctrl", "IRQ_ENABLE");
    status_addr = env.regs.find("ctrl", "SEQ_STATUS");
    irq_addr = env.regs.find("ctrl", "IRQ_STATUS");

    // Long walks: IPv6 traffic under the deepest prefixes
    sizes = '{100, 129, 300};
    foreach (model.routes[i]) begin
      if (model.routes[i].v6 && model.routes[i].len == 128) begin
        ingress.push_back(flow_to(model.routes[i].addr, 1'b1));
      end
    end
    make_pools(8, 8);
    start_traffic();
    env.write(enable, 32'h1 << IRQ_TBL_DONE);
    wait_cycles(2000);

    // Queued writes alone raise no interrupt
    spare = trie.alloc(mzp_route_trie::RESULT_MEM, 3);
    for (int i = 0; i < 3; i++) begin
      queue_write(command_of(TBL_ROUTE_RESULT, spare + i, table_word_t'(35'(random_result(i)))));
    end
    wait_empty("three queued writes", unused);
    wait_cycles(4);
    env.read(irq_addr, value);
    env.expect_eq(value[IRQ_TBL_DONE], 1'b0, "IRQ_STATUS.TBL_DONE after queued writes alone");
    env.checks++;
    if (env.ctl.irq !== 1'b0) env.fail("irq high after queued writes alone");
    trie.free_later(mzp_route_trie::RESULT_MEM, spare, 3);

    // Barriers under traffic, each waited for on the interrupt line
    seen_waiting = 0;
    for (int i = 0; i < count; i++) begin
      longint unsigned start;
      longint unsigned latency;
      int unsigned waited;
      wait_cycles($urandom_range(400, 50));
      start = env.cycle;
      push(1);
      barriers++;
      env.read(status_addr, value);
      if (value[10]) seen_waiting++;
      waited = 0;
      while (env.ctl.irq !== 1'b1 && waited < 4000) begin
        @(posedge env.ctl.clk);
        waited++;
      end
      latency = env.cycle - start;
      env.checks++;
      if (env.ctl.irq !== 1'b1) begin
        env.fail($sformatf("barrier %0d: no interrupt within %0d cycles", barriers, waited));
        break;
      end
      note_barrier(latency);
      env.read(env.regs.find("ctrl", "SEQ_BARRIERS"), value);
      env.expect_eq(value, barriers, "SEQ_BARRIERS at the interrupt");
      env.read(irq_addr, value);
      env.expect_eq(value[IRQ_TBL_DONE], 1'b1, "IRQ_STATUS.TBL_DONE at the interrupt");
      env.read(status_addr, value);
      env.expect_eq(value & 32'h40F, 0, "SEQ_STATUS.COUNT and BARRIER after the barrier");
      env.write(irq_addr, 32'h1 << IRQ_TBL_DONE);
      wait_cycles(2);
      env.checks++;
      if (env.ctl.irq !== 1'b0)
        env.fail($sformatf("barrier %0d: irq still high after the clear", barriers));
      queued = 0;
      env.note($sformatf(
               "barrier %0d: interrupt %0d cycles after the push; %s", barriers, latency, counts()
               ));
    end
    void'(trie.reclaim());
    env.note(
        $sformatf(
        "%0d of %0d barriers read SEQ_STATUS.BARRIER set while they waited", seen_waiting, count));
    env.checks++;
    if (seen_waiting == 0) env.fail("SEQ_STATUS.BARRIER was never seen set while a barrier waited");
    finish_updates("barriers", 1'b0);

    // With nothing in flight the barrier completes at once
    barrier("barrier at rest");
    env.write(enable, 0);
  endtask

  // Stop the traffic, wait for every packet, then the counters and the buffers at rest
  task finish_updates(string what, bit switched = 1'b1);
    longint unsigned start;
    feeding = 1'b0;
    hot.delete();
    start = env.cycle;
    if (env.watchdog < env.cycle + 300000) env.watchdog = env.cycle + 300000;
    forever begin
      wait_cycles(64);
      if (env.line_in.idle() && env.fabric.idle() && env.fabric.quiet() && usb.outstanding() == 0)
        break;
      if ((env.cycle - start) % 16384 < 64) begin
        env.note($sformatf("%s: %0d packets still to leave", what, usb.outstanding()));
      end
      if (env.cycle > start + 200000 || (env.line_in.idle() && env.fabric.idle() &&
                                         env.cycle > usb.last_progress + 20000))
        break;
    end
    wait_cycles(1000);
    usb.final_check();
    env.checks += usb.copies;
    env.note($sformatf(
             "%s: %0d packets offered (%0d on the line, %0d from the fabric), %0d copies left, %0d dropped as predicted; %s",
             what,
             usb.packets,
             line_sent,
             fabric_sent,
             usb.copies,
             usb.dropped,
             counts()
             ));
    if (barrier_count > 0) begin
      env.note($sformatf(
               "%s: %0d barriers, %0d pushes, barrier seen complete after %0d cycles on average and %0d at most",
               what,
               barrier_count,
               pushes,
               barrier_sum / barrier_count,
               barrier_max
               ));
    end
    env.checks++;
    if (switched && usb.overlapped == 0)
      env.fail($sformatf("%s: no packet overlapped a switch", what));
    expect_reg("route", "LOOKUP_COUNT", line_sent);
    expect_reg("exact", "LOOKUP_COUNT", line_sent + fabric_sent);
    expect_reg("gfilter", "LOOKUP_COUNT", line_sent + fabric_sent);
    cls.report_rates(what);
    env.check_chunks(what);
  endtask
endclass
