// Buffer manager testbench

module tb_bufmgr_env #(
    parameter int unsigned BUILD = mzp_pkg::MZP_BUILD_SMALL
);

  import mzp_pkg::*;

  localparam mzp_cfg_t CFG = mzp_cfg_preset(BUILD);
  localparam int N = CFG.num_chunks;
  localparam int HALF = N / 2;
  localparam int BATCH = MEM_DATA_W / CHUNK_W;
  localparam int RING_BEATS = N / 64;
  localparam int MAX_CHAIN = 37;
  localparam int NUM_CTX = 4;
  localparam int WATCHDOG = 20000;
  localparam logic [15:0] CSR_BASE = 16'h2000;

  // Register offsets
  localparam int REG_FILL_LOW = 'h000;
  localparam int REG_SPILL_HIGH = 'h004;
  localparam int REG_RESERVE0 = 'h008;
  localparam int REG_RESERVE1 = 'h00C;
  localparam int REG_SPILL_RETRY = 'h010;
  localparam int REG_FREE0 = 'h020;
  localparam int REG_CACHED0 = 'h028;
  localparam int REG_RING0 = 'h030;
  localparam int REG_CHAINED = 'h038;
  localparam int REG_LEAKED = 'h03C;
  localparam int REG_SPILLS = 'h040;
  localparam int REG_FILLS = 'h044;
  localparam int REG_UNDERFLOWS = 'h050;

  // Chunk ownership in the reference model
  typedef enum int {
    OWN_FREE,
    OWN_CHAINED,
    OWN_RELEASING,
    OWN_LEAKED
  } own_e;

  // Ring beat states of the memory model
  typedef enum int {
    BEAT_EMPTY,
    BEAT_WRITING,
    BEAT_FULL,
    BEAT_READING,
    BEAT_BAD
  } beat_e;

  typedef struct {
    int chain[$];
    int copies;
    int pending;
    int lost_from;
  } packet_t;

  typedef struct {
    int chan;
    int beat;
    logic [MEM_DATA_W-1:0] data;
    int due;
  } ring_op_t;

  typedef struct {
    int ctx;
    bit first;
    int prev;
  } alloc_rec_t;

  typedef struct {
    int src;
    int packet;
    int due;
  } deferred_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  // Leaks and errors as the statistics events count them
  mzp_stat_evt_t stat_leak;
  mzp_stat_evt_t stat_ring_wr_err;
  mzp_stat_evt_t stat_ring_rd_err;
  mzp_stat_evt_t stat_underflow;
  longint unsigned stat_leaked;
  longint unsigned stat_underflows;

  always @(posedge clk) begin
    if (!rst_n) begin
      stat_leaked = 0;
      stat_underflows = 0;
    end else begin
      stat_leaked += stat_leak.packets;
      stat_underflows += stat_underflow.packets;
    end
  end
  logic run = 1'b0;
  mzp_ram_ctl_t ram_ctl;
  mzp_ram_err_t ram_err[5];
  logic init_done;
  mzp_csr_req_t csr_req;
  mzp_csr_rsp_t csr_rsp;
  logic [NUM_IRQ-1:0] irq_evt;

  logic alloc_req_valid;
  logic alloc_req_ready;
  mzp_alloc_req_t alloc_req;
  logic alloc_rsp_valid;
  mzp_alloc_rsp_t alloc_rsp;
  logic count_wr_valid;
  logic count_wr_ready;
  mzp_count_wr_t count_wr;
  logic [NUM_REL_SRC-1:0] rel_valid;
  logic [NUM_REL_SRC-1:0] rel_ready;
  mzp_release_t rel[NUM_REL_SRC];
  logic link_rd_valid;
  logic link_rd_ready;
  mzp_link_rd_t link_rd;
  logic link_rsp_valid;
  mzp_link_rsp_t link_rsp;
  logic ring_wr_valid;
  logic ring_wr_ready;
  mzp_ring_wr_t ring_wr;
  logic [1:0] ring_wr_rsp_valid;
  mzp_wr_rsp_t ring_wr_rsp[2];
  logic ring_rd_valid;
  logic ring_rd_ready;
  mzp_ring_rd_t ring_rd;
  logic ring_data_valid;
  mzp_ring_data_t ring_data;
  mzp_buf_status_t buf_status;

  always #5 clk = ~clk;

  mzp_bufmgr #(
      .CFG(CFG)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .run              (run),
      .ram_ctl          (ram_ctl),
      .ram_err          (ram_err),
      .init_done        (init_done),
      .csr_req          (csr_req),
      .csr_rsp          (csr_rsp),
      .irq_evt          (irq_evt),
      .alloc_req_valid  (alloc_req_valid),
      .alloc_req_ready  (alloc_req_ready),
      .alloc_req        (alloc_req),
      .alloc_rsp_valid  (alloc_rsp_valid),
      .alloc_rsp        (alloc_rsp),
      .count_wr_valid   (count_wr_valid),
      .count_wr_ready   (count_wr_ready),
      .count_wr         (count_wr),
      .rel_valid        (rel_valid),
      .rel_ready        (rel_ready),
      .rel              (rel),
      .link_rd_valid    (link_rd_valid),
      .link_rd_ready    (link_rd_ready),
      .link_rd          (link_rd),
      .link_rsp_valid   (link_rsp_valid),
      .link_rsp         (link_rsp),
      .ring_wr_valid    (ring_wr_valid),
      .ring_wr_ready    (ring_wr_ready),
      .ring_wr          (ring_wr),
      .ring_wr_rsp_valid(ring_wr_rsp_valid),
      .ring_wr_rsp      (ring_wr_rsp),
      .ring_rd_valid    (ring_rd_valid),
      .ring_rd_ready    (ring_rd_ready),
      .ring_rd          (ring_rd),
      .ring_data_valid  (ring_data_valid),
      .ring_data        (ring_data),
      .buf_status       (buf_status),
      .stat_leak        (stat_leak),
      .stat_ring_wr_err (stat_ring_wr_err),
      .stat_ring_rd_err (stat_ring_rd_err),
      .stat_underflow   (stat_underflow)
  );

  // Test settings
  string test_name;
  int wr_err_pct;
  int rd_err_pct;
  int link_rd_pct;
  int errors;
  int cycle;

  // Reference model
  own_e owner[N];
  int leaked_expect;
  int leaked_chan[2];
  packet_t packets[int];
  int next_packet;
  int live_chunks;
  int chunk_released_at[N];

  // Memory model of the two rings
  logic [MEM_DATA_W-1:0] ring_mem[2][RING_BEATS];
  beat_e beat_state[2][RING_BEATS];
  int beat_fails[2][RING_BEATS];
  ring_op_t wr_queue[2][$];
  ring_op_t rd_queue[2][$];
  int spill_retry;

  // Stimulus queues
  mzp_release_t rel_queue[NUM_REL_SRC][$];
  int rel_packet_queue[NUM_REL_SRC][$];
  mzp_count_wr_t count_queue[$];
  int count_packet_queue[$];
  alloc_rec_t alloc_pending[$];
  int ctx_packet[NUM_CTX];
  int ctx_target[NUM_CTX];
  bit ctx_waiting[NUM_CTX];
  bit ctx_refused[NUM_CTX];
  int link_expect[$];
  int link_rsp_pending;
  int rel_pct;
  int alloc_pct;
  int refused_first;
  int refused_next;
  int granted;
  bit hold_congested;
  int congested_held[$];
  int congested_ctx;
  int max_imbalance;
  bit seen_empty_spill;
  bit seen_bad_tail;
  bit seen_two_walks;
  int alloc_ctx_q;
  int ctx_rr;
  int count_gap_queue[$];
  int count_src_spread;
  int last_granted;
  int last_live;
  int last_started;
  bit stop_traffic;
  int stop_at;
  deferred_t deferred[$];

  function automatic void fail(string msg);
    $display("ERROR %0t: %s", $time, msg);
    errors++;
  endfunction

  // Register access
  task automatic csr_write(int offset, int value);
    @(posedge clk);
    csr_req <= '{valid: 1'b1, we: 1'b1, addr: CSR_BASE + 16'(offset), wdata: 32'(value)};
    @(posedge clk);
    csr_req <= '0;
    while (!csr_rsp.ack) @(posedge clk);
    if (csr_rsp.err) fail($sformatf("register write 0x%0h answered with an error", offset));
  endtask

  task automatic csr_read(int offset, output int value);
    @(posedge clk);
    csr_req <= '{valid: 1'b1, we: 1'b0, addr: CSR_BASE + 16'(offset), wdata: '0};
    @(posedge clk);
    csr_req <= '0;
    while (!csr_rsp.ack) @(posedge clk);
    value = int'(csr_rsp.rdata);
    if (csr_rsp.err) fail($sformatf("register read 0x%0h answered with an error", offset));
  endtask

  task automatic csr_read_err(int offset, output bit err);
    @(posedge clk);
    csr_req <= '{valid: 1'b1, we: 1'b0, addr: CSR_BASE + 16'(offset), wdata: '0};
    @(posedge clk);
    csr_req <= '0;
    while (!csr_rsp.ack) @(posedge clk);
    err = csr_rsp.err;
  endtask

  // Start from reset and wait for initialization
  task automatic reset_and_init();
    run <= 1'b0;
    rst_n <= 1'b0;
    ram_ctl <= '0;
    csr_req <= '0;
    repeat (5) @(posedge clk);
    rst_n   <= 1'b1;
    // Access the registers in the first cycle after reset
    csr_req <= '{valid: 1'b1, we: 1'b0, addr: CSR_BASE + 16'(REG_FREE0), wdata: '0};
    @(posedge clk);
    csr_req <= '0;
    if (alloc_req_ready || count_wr_ready || rel_ready != '0 || link_rd_ready) begin
      fail("an input is ready before run");
    end
    while (!csr_rsp.ack) @(posedge clk);
    if (int'(csr_rsp.rdata) != HALF) fail($sformatf("FREE0 right after reset %0d", csr_rsp.rdata));
    ram_ctl.init_start <= 1'b1;
    @(posedge clk);
    ram_ctl.init_start <= 1'b0;
    while (!init_done) @(posedge clk);
    @(posedge clk);
    run <= 1'b1;
    $display("[%0t] initialization done, %0d chunks", $time, N);
  endtask

  function automatic void model_reset();
    for (int c = 0; c < N; c++) begin
      owner[c] = OWN_FREE;
      chunk_released_at[c] = 0;
    end
    for (int ch = 0; ch < 2; ch++) begin
      leaked_chan[ch] = 0;
      wr_queue[ch].delete();
      rd_queue[ch].delete();
      for (int b = 0; b < RING_BEATS; b++) begin
        beat_state[ch][b] = BEAT_EMPTY;
        beat_fails[ch][b] = 0;
      end
    end
    leaked_expect = 0;
    packets.delete();
    live_chunks = 0;
    for (int s = 0; s < NUM_REL_SRC; s++) begin
      rel_queue[s].delete();
      rel_packet_queue[s].delete();
    end
    count_queue.delete();
    count_packet_queue.delete();
    count_gap_queue.delete();
    deferred.delete();
    alloc_pending.delete();
    link_expect.delete();
    for (int k = 0; k < NUM_CTX; k++) begin
      ctx_packet[k]  = -1;
      ctx_waiting[k] = 0;
    end
  endfunction

  // Memory model: ring writes
  always @(posedge clk) begin
    if (!rst_n) begin
      ring_wr_ready <= 1'b0;
      ring_wr_rsp_valid <= '0;
    end else begin
      ring_wr_rsp_valid <= '0;
      ring_wr_rsp[0] <= '{err: 1'b0, chan: 1'b0};
      ring_wr_rsp[1] <= '{err: 1'b0, chan: 1'b1};
      if (ring_wr_valid && ring_wr_ready) begin
        ring_op_t op;
        op.chan = int'(ring_wr.chan);
        op.beat = int'(ring_wr.ring_beat);
        op.data = ring_wr.data;
        op.due  = cycle + 5 + $urandom_range(0, 25);
        if (op.beat >= RING_BEATS) fail($sformatf("ring write beyond the ring: %0d", op.beat));
        else if (beat_state[op.chan][op.beat] == BEAT_FULL ||
                 beat_state[op.chan][op.beat] == BEAT_READING ||
                 beat_state[op.chan][op.beat] == BEAT_BAD) begin
          fail($sformatf("spill into channel %0d beat %0d that is still in use", op.chan, op.beat));
        end else begin
          beat_state[op.chan][op.beat] = BEAT_WRITING;
          // Every spilled pointer must be a chunk the model holds as free
          for (int k = 0; k < BATCH; k++) begin
            int c;
            c = int'(op.data[k*CHUNK_W+:CHUNK_W]);
            if (c % 2 != op.chan) fail($sformatf("chunk %0d spilled to channel %0d", c, op.chan));
            if (owner[c] == OWN_CHAINED) fail($sformatf("chained chunk %0d spilled", c));
            if (owner[c] == OWN_LEAKED) fail($sformatf("leaked chunk %0d spilled", c));
          end
        end
        wr_queue[op.chan].push_back(op);
      end
      for (int ch = 0; ch < 2; ch++) begin
        if (wr_queue[ch].size() != 0 && wr_queue[ch][0].due <= cycle) begin
          ring_op_t op;
          bit err;
          op  = wr_queue[ch].pop_front();
          err = ($urandom_range(0, 99) < wr_err_pct);
          // A failed write may or may not have reached the DRAM
          if (!err || $urandom_range(0, 1) == 1) ring_mem[ch][op.beat] = op.data;
          if (!err) begin
            beat_state[ch][op.beat] = BEAT_FULL;
            beat_fails[ch][op.beat] = 0;
          end else begin
            beat_fails[ch][op.beat]++;
            if (beat_fails[ch][op.beat] > spill_retry) begin
              // The spill is abandoned and its pointers are lost
              for (int k = 0; k < BATCH; k++) leak_chunk(int'(op.data[k*CHUNK_W+:CHUNK_W]));
              beat_state[ch][op.beat] = BEAT_BAD;
              beat_fails[ch][op.beat] = 0;
            end
          end
          ring_wr_rsp_valid[ch] <= 1'b1;
          ring_wr_rsp[ch] <= '{err: err, chan: 1'(ch)};
        end
      end
      ring_wr_ready <= ($urandom_range(0, 3) != 0);
    end
  end

  // Memory model: ring reads, in order per channel with 20 to 60 cycles of latency
  always @(posedge clk) begin
    if (!rst_n) begin
      ring_rd_ready   <= 1'b0;
      ring_data_valid <= 1'b0;
    end else begin
      bit sent;
      sent = 0;
      ring_data_valid <= 1'b0;
      if (ring_rd_valid && ring_rd_ready) begin
        ring_op_t op;
        op.chan = int'(ring_rd.chan);
        op.beat = int'(ring_rd.ring_beat);
        op.due  = cycle + $urandom_range(20, 60);
        if (rd_queue[op.chan].size() != 0 && rd_queue[op.chan][$].due > op.due) begin
          op.due = rd_queue[op.chan][$].due;
        end
        if (op.beat >= RING_BEATS) fail($sformatf("ring read beyond the ring: %0d", op.beat));
        else if (beat_state[op.chan][op.beat] != BEAT_FULL) begin
          fail($sformatf(
               "fill of channel %0d beat %0d whose spill was not acknowledged", op.chan, op.beat));
        end else begin
          beat_state[op.chan][op.beat] = BEAT_READING;
        end
        rd_queue[op.chan].push_back(op);
      end
      for (int ch = 0; ch < 2; ch++) begin
        if (!sent && rd_queue[ch].size() != 0 && rd_queue[ch][0].due <= cycle) begin
          ring_op_t op;
          bit err;
          op  = rd_queue[ch].pop_front();
          err = ($urandom_range(0, 99) < rd_err_pct);
          if (err) begin
            for (int k = 0; k < BATCH; k++)
            leak_chunk(int'(ring_mem[ch][op.beat][k*CHUNK_W+:CHUNK_W]));
          end
          beat_state[ch][op.beat] = BEAT_EMPTY;
          ring_data_valid <= 1'b1;
          ring_data <= '{
              data: err ? {MEM_DATA_W{1'b1}} : ring_mem[ch][op.beat],
              err: err,
              chan: 1'(ch)
          };
          sent = 1;
        end
      end
      ring_rd_ready <= ($urandom_range(0, 3) != 0);
    end
  end

  function automatic void leak_chunk(int c);
    if (owner[c] != OWN_FREE) begin
      fail($sformatf("leaked chunk %0d was not free", c));
    end
    owner[c] = OWN_LEAKED;
    leaked_expect++;
    leaked_chan[c%2]++;
  endfunction

  // Every chunk that goes back to a cache must have been released, and only once
  always @(posedge clk) begin
    if (rst_n) begin
      for (int ch = 0; ch < 2; ch++) begin
        if (dut.ret_valid[ch] && dut.ret_ready[ch]) begin
          int c;
          c = int'(dut.ret_chunk[ch]);
          if (owner[c] != OWN_RELEASING) begin
            fail($sformatf("chunk %0d freed but the model holds it as %s", c, owner[c].name()));
          end
          owner[c] = OWN_FREE;
        end
      end
      if (dut.g_chan[0].u_chan.spill_state != 0 && dut.g_chan[0].u_chan.cache_count == 0 &&
          dut.g_chan[0].u_chan.fresh_left == 0) begin
        seen_empty_spill = 1;
      end
      if (dut.u_link.walk_state[0] != 0 && dut.u_link.walk_state[1] != 0) seen_two_walks = 1;
      if (dut.g_chan[0].u_chan.tail_on_bad || dut.g_chan[1].u_chan.tail_on_bad) seen_bad_tail = 1;
      if (dut.g_chan[1].u_chan.spill_state != 0 && dut.g_chan[1].u_chan.cache_count == 0 &&
          dut.g_chan[1].u_chan.fresh_left == 0) begin
        seen_empty_spill = 1;
      end
    end
  end

  // Allocation responses, in request order
  always @(posedge clk) begin
    if (rst_n && alloc_rsp_valid) begin
      alloc_rec_t rec;
      if (alloc_pending.size() == 0) begin
        fail("allocation response without a request");
      end else begin
        rec = alloc_pending.pop_front();
        take_alloc_rsp(rec, alloc_rsp);
      end
    end
  end

  function automatic void take_alloc_rsp(alloc_rec_t rec, mzp_alloc_rsp_t rsp);
    int k;
    int p;
    int c;
    k = rec.ctx;
    p = ctx_packet[k];
    ctx_waiting[k] = 0;
    if (!rsp.ok) begin
      if (rec.first) refused_first++;
      else refused_next++;
      ctx_refused[k] = 1;
      return;
    end
    c = int'(rsp.chunk);
    granted++;
    if (c >= N) begin
      fail($sformatf("chunk %0d out of range", c));
      return;
    end
    if (owner[c] != OWN_FREE) begin
      fail($sformatf("chunk %0d handed out while the model holds it as %s", c, owner[c].name()));
    end
    if (!rec.first && (c % 2) == (rec.prev % 2)) begin
      fail($sformatf("chunk %0d follows %0d on the same channel", c, rec.prev));
    end
    owner[c] = OWN_CHAINED;
    live_chunks++;
    packets[p].chain.push_back(c);
  endfunction

  // Drive allocation requests
  always @(posedge clk) begin
    if (!rst_n) begin
      alloc_req_valid <= 1'b0;
      alloc_req <= '0;
    end else begin
      if (alloc_req_valid && alloc_req_ready) begin
        alloc_req_valid <= 1'b0;
        // Check the channel choice against the status the manager showed
        if (alloc_req.first) begin
          int ch;
          ch = (buf_status.free_chan1 > buf_status.free_chan0) ? 1 : 0;
          if (dut.alloc_grant && dut.take_chunk[dut.alloc_chan][0] != 1'(ch)) begin
            fail("first chunk not taken from the channel with more free chunks");
          end
        end else if (!dut.alloc_grant) begin
          if ((alloc_req.prev[0] ? buf_status.free_chan0 : buf_status.free_chan1) != '0) begin
            fail("continuation refused while its channel had free chunks");
          end
        end
        alloc_pending.push_back('{ctx: alloc_ctx_q, first: alloc_req.first,
                                prev: int'(alloc_req.prev)});
      end
      if (!alloc_req_valid || alloc_req_ready) begin
        int k;
        k = pick_ctx();
        if (k >= 0 && $urandom_range(0, 99) < alloc_pct) begin
          int p;
          p = ctx_packet[k];
          alloc_req_valid <= 1'b1;
          alloc_req.first <= (packets[p].chain.size() == 0);
          alloc_req.prev <= (packets[p].chain.size() == 0) ? '0 : 16'(packets[p].chain[$]);
          alloc_ctx_q <= k;
          ctx_waiting[k] = 1;
        end
      end
    end
  end

  function automatic int pick_ctx();
    for (int i = 0; i < NUM_CTX; i++) begin
      int k;
      k = (ctx_rr + i + 1) % NUM_CTX;
      if (ctx_packet[k] >= 0 && !ctx_waiting[k] && !ctx_refused[k] &&
          packets[ctx_packet[k]].chain.size() < ctx_target[k]) begin
        ctx_rr = k;
        return k;
      end
    end
    return -1;
  endfunction

  // Gap and packet of the count write on the port
  int count_wr_gap;
  int count_wr_packet;

  // A count write whose copies leave at once, spread over fixed sources
  function automatic bit count_releases_at_once();
    return count_wr_valid && count_wr_ready && count_wr_gap == 0 && count_src_spread > 0;
  endfunction

  // Drive count writes; their copies are released only once the write is taken
  always @(posedge clk) begin
    if (!rst_n) begin
      count_wr_valid <= 1'b0;
      count_wr <= '0;
      count_wr_gap <= -1;
      count_wr_packet <= -1;
    end else begin
      if (count_wr_valid && count_wr_ready) begin
        int p;
        int gap;
        p   = count_packet_queue.pop_front();
        gap = count_gap_queue.pop_front();
        void'(count_queue.pop_front());
        count_wr_valid <= 1'b0;
        for (int i = 0; i < packets[p].copies && !count_releases_at_once(); i++) begin
          deferred_t d;
          d.src = (count_src_spread < 0) ? $urandom_range(REL_RESOLVE, REL_OSEG) :
              REL_RESOLVE + (i % count_src_spread);
          d.packet = p;
          d.due = cycle + gap;
          deferred.push_back(d);
        end
      end
      if ((!count_wr_valid || count_wr_ready) && count_queue.size() > 0) begin
        count_wr_valid <= 1'b1;
        count_wr <= count_queue[0];
        count_wr_gap <= count_gap_queue[0];
        count_wr_packet <= count_packet_queue[0];
      end
    end
  end

  // Move releases that are due into their source queues
  always @(posedge clk) begin
    if (rst_n) begin
      for (int i = 0; i < deferred.size(); i++) begin
        if (deferred[i].due <= cycle) begin
          queue_release(deferred[i].src, deferred[i].packet, 1'b0);
          deferred.delete(i);
          i--;
        end
      end
    end
  end

  function automatic void queue_release(int s, int p, bit direct);
    mzp_release_t r;
    r.direct = direct;
    r.head = 16'(packets[p].chain.size() > 0 ? packets[p].chain[0] : 0);
    r.nchunks = 6'(packets[p].chain.size());
    rel_queue[s].push_back(r);
    rel_packet_queue[s].push_back(p);
  endfunction

  // Drive releases, each source in its own order
  for (genvar s = 0; s < NUM_REL_SRC; s++) begin : g_rel
    always @(posedge clk) begin
      if (!rst_n) begin
        rel_valid[s] <= 1'b0;
        rel[s] <= '0;
      end else begin
        bit taken;
        taken = rel_valid[s] && rel_ready[s];
        if (taken) begin
          int p;
          p = rel_packet_queue[s].pop_front();
          void'(rel_queue[s].pop_front());
          packets[p].pending--;
          if (packets[p].pending == 0) begin
            foreach (packets[p].chain[i]) begin
              // Chunks behind an uncorrectable word are never returned
              if (i >= packets[p].lost_from) begin
                owner[packets[p].chain[i]] = OWN_LEAKED;
                leaked_expect++;
                leaked_chan[packets[p].chain[i]%2]++;
              end else begin
                owner[packets[p].chain[i]] = OWN_RELEASING;
              end
              live_chunks--;
            end
            packets.delete(p);
          end
          rel_valid[s] <= 1'b0;
        end

        // Present the copies of this source in the cycle after their count write. The process
        // that drives the count write can run before or after this one, so it must not queue them.
        if (count_releases_at_once()) begin
          for (int i = 0; i < packets[count_wr_packet].copies; i++) begin
            if (REL_RESOLVE + (i % count_src_spread) == s) queue_release(s, count_wr_packet, 1'b0);
          end
        end
        if ((!rel_valid[s] || taken) && rel_queue[s].size() > 0 && $urandom_range(
                0, 99
            ) < rel_pct) begin
          rel_valid[s] <= 1'b1;
          rel[s] <= rel_queue[s][0];
        end
      end
    end
  end

  // Link reads of a live chain, checked against the model
  always @(posedge clk) begin
    if (!rst_n) begin
      link_rd_valid <= 1'b0;
      link_rd <= '0;
    end else begin
      if (link_rsp_valid) begin
        int expect_next;
        if (link_expect.size() == 0) begin
          fail("link response without a read");
        end else begin
          expect_next = link_expect.pop_front();
          if (expect_next >= 0 && int'(link_rsp.next) != expect_next) begin
            fail($sformatf("link read returned %0d, expected %0d", link_rsp.next, expect_next));
          end
        end
      end
      if (link_rd_valid && link_rd_ready) link_rd_valid <= 1'b0;
      if ((!link_rd_valid || link_rd_ready) && $urandom_range(
              0, 99
          ) < link_rd_pct && packets.num() > 0) begin
        int p;
        int i;
        void'(packets.first(p));
        repeat ($urandom_range(0, 3)) void'(packets.next(p));
        if (packets.exists(p) && packets[p].chain.size() > 1 && packets[p].pending >= 0) begin
          i = $urandom_range(0, packets[p].chain.size() - 2);
          link_rd_valid  <= 1'b1;
          link_rd.chunk  <= 16'(packets[p].chain[i]);
          link_rd.stream <= 2'($urandom_range(0, 2));
          link_expect.push_back(packets[p].chain[i+1]);
        end
      end
    end
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Stop the traffic at a given cycle, for a reset in mid-traffic
  always @(posedge clk) if (stop_at != 0 && cycle >= stop_at) stop_traffic <= 1'b1;

  // Packet contexts: allocate a chain, then drop it or commit it with copies
  task automatic start_packet(int k, int len);
    int p;
    p = next_packet++;
    packets[p].chain.delete();
    packets[p].copies = 0;
    packets[p].pending = -1;
    packets[p].lost_from = MAX_CHAIN;
    ctx_packet[k] = p;
    ctx_target[k] = len;
    ctx_refused[k] = 0;
  endtask

  task automatic finish_packet(int k, bit drop, int copies);
    int p;
    p = ctx_packet[k];
    ctx_packet[k] = -1;
    if (packets[p].chain.size() == 0) begin
      packets.delete(p);
      return;
    end
    if (drop || ctx_refused[k]) begin
      packets[p].pending = 1;
      queue_release(REL_REASM, p, 1'b1);
    end else begin
      mzp_count_wr_t cw;
      packets[p].copies = copies;
      packets[p].pending = copies;
      cw.head = 16'(packets[p].chain[0]);
      cw.count = 5'(copies);
      count_queue.push_back(cw);
      count_packet_queue.push_back(p);
      count_gap_queue.push_back($urandom_range(0, 3));
    end
  endtask

  function automatic bit ctx_done(int k);
    return ctx_packet[k] >= 0 && !ctx_waiting[k] &&
        (ctx_refused[k] || packets[ctx_packet[k]].chain.size() >= ctx_target[k]);
  endfunction

  // Random traffic for a number of packets
  task automatic random_traffic(int num_packets, int max_len, int drop_pct);
    int started;
    int idle;
    started = 0;
    idle = 0;
    while ((started < num_packets || busy()) && !stop_traffic) begin
      @(posedge clk);
      for (int k = 0; k < NUM_CTX; k++) begin
        if (ctx_packet[k] < 0 && started < num_packets) begin
          start_packet(k, $urandom_range(1, max_len));
          started++;
          if (started % 200 == 0) $display("[%0t] %0d packets started", $time, started);
        end else if (ctx_packet[k] >= 0 && ctx_done(k)) begin
          finish_packet(k, $urandom_range(0, 99) < drop_pct, $urandom_range(1, 16));
        end
      end
      idle = progress_guard(idle);
    end
  endtask

  function automatic int progress_guard(int idle);
    if (granted != last_granted || live_chunks != last_live || next_packet != last_started) begin
      last_granted = granted;
      last_live = live_chunks;
      last_started = next_packet;
      return 0;
    end
    if (idle + 1 == WATCHDOG) fail("no progress for the watchdog period");
    return idle + 1;
  endfunction

  function automatic bit busy();
    for (int k = 0; k < NUM_CTX; k++) if (ctx_packet[k] >= 0) return 1;
    return packets.num() > 0;
  endfunction

  // Wait until every release has been taken and every chain walked
  task automatic drain();
    int quiet;
    int idle;
    quiet = 0;
    idle = 0;
    while (quiet < 200) begin
      @(posedge clk);
      idle = progress_guard(idle);
      if (idle >= WATCHDOG) break;
      if (packets.num() == 0 && alloc_pending.size() == 0 && dut.u_link.walk_state[0] == 0 && dut.u_link.walk_state[1] == 0 &&
          !dut.free_valid && count_queue.size() == 0) begin
        quiet++;
      end else begin
        quiet = 0;
      end
      if (errors > 20) break;
    end
  endtask

  // At rest every chunk is free or counted as leaked
  task automatic check_quiescent();
    int free0;
    int free1;
    int chained;
    int leaked;
    bit err;
    csr_read(REG_FREE0, free0);
    csr_read(REG_FREE0 + 4, free1);
    csr_read(REG_CHAINED, chained);
    csr_read(REG_LEAKED, leaked);
    csr_read_err(REG_UNDERFLOWS, err);
    if (!err) fail("the retired UNDERFLOWS register still answers");
    if (stat_leaked != longint'(leaked_expect))
      fail($sformatf("leak events add up to %0d chunks, model %0d", stat_leaked, leaked_expect));
    $display("[%0t] at rest: free %0d + %0d, chained %0d, leaked %0d (model %0d)", $time, free0,
             free1, chained, leaked, leaked_expect);
    if (chained != 0) fail($sformatf("%0d chunks still chained at rest", chained));
    if (leaked != leaked_expect) fail($sformatf("leaked %0d, model %0d", leaked, leaked_expect));
    if (free0 != HALF - leaked_chan[0])
      fail($sformatf("channel 0 free %0d, model %0d", free0, HALF - leaked_chan[0]));
    if (free1 != HALF - leaked_chan[1])
      fail($sformatf("channel 1 free %0d, model %0d", free1, HALF - leaked_chan[1]));
    if (stat_underflows != 0) fail("a release found no copy left");
    if (int'(buf_status.free_chan0) != free0 || int'(buf_status.free_chan1) != free1) begin
      fail("status port disagrees with the free registers");
    end
  endtask

  // Take chains until the manager refuses, keeping them; with no reserve this takes every chunk
  task automatic hold_all(int len, ref int held[$], output int got);
    got = 0;
    while (1) begin
      int p;
      start_packet(0, len);
      p = ctx_packet[0];
      while (!ctx_done(
          0
      )) begin
        @(posedge clk);
        if (errors > 20 || stop_traffic) return;
      end
      got += packets[p].chain.size();
      if (ctx_refused[0] && packets[p].chain.size() == 0) begin
        packets.delete(p);
        ctx_packet[0] = -1;
        break;
      end
      held.push_back(p);
      ctx_packet[0] = -1;
      if (ctx_refused[0]) break;
      if (held.size() % 512 == 0) $display("[%0t] holding %0d chunks", $time, got);
    end
  endtask

  // Commit held chains with a few copies each, so that all are released in a burst
  task automatic release_held(ref int held[$]);
    while (held.size() != 0) begin
      int p;
      mzp_count_wr_t cw;
      p = held.pop_front();
      packets[p].copies = $urandom_range(1, 3);
      packets[p].pending = packets[p].copies;
      cw.head = 16'(packets[p].chain[0]);
      cw.count = 5'(packets[p].copies);
      count_queue.push_back(cw);
      count_packet_queue.push_back(p);
      count_gap_queue.push_back($urandom_range(0, 3));
    end
  endtask

  // Hand out every chunk once, then free them all, so that the rings are in use from then on
  task automatic exhaust_fresh();
    int held[$];
    int got;
    csr_write(REG_RESERVE0, 0);
    csr_write(REG_RESERVE0 + 4, 0);
    hold_all(MAX_CHAIN, held, got);
    if (stop_traffic) return;
    $display("[%0t] every chunk handed out: %0d held, model %0d free", $time, got,
             N - leaked_expect);
    if (got != N - leaked_expect)
      fail($sformatf("held %0d chunks, model %0d", got, N - leaked_expect));
    release_held(held);
    csr_write(REG_RESERVE0, 256);
    csr_write(REG_RESERVE0 + 4, 256);
  endtask

  // Hold every free chunk one at a time, then free them all, so that every ring fills
  task automatic cycle_all();
    int held[$];
    int got;
    drain();
    csr_write(REG_RESERVE0, 0);
    csr_write(REG_RESERVE0 + 4, 0);
    hold_all(1, held, got);
    $display("[%0t] held %0d chunks, model %0d", $time, got, N - leaked_expect);
    if (got != N - leaked_expect)
      fail($sformatf("held %0d chunks, model %0d", got, N - leaked_expect));
    release_held(held);
    drain();
    csr_write(REG_RESERVE0, 256);
    csr_write(REG_RESERVE0 + 4, 256);
  endtask

  // Allocate every free chunk once: each must be new and none leaked
  task automatic allocate_all();
    int held[$];
    int got;
    csr_write(REG_RESERVE0, 0);
    csr_write(REG_RESERVE0 + 4, 0);
    hold_all(1, held, got);
    $display("[%0t] allocated %0d chunks before the first refusal, model %0d", $time, got,
             N - leaked_expect);
    if (got != N - leaked_expect)
      fail($sformatf("allocated %0d chunks, model %0d", got, N - leaked_expect));
  endtask

  // Directed cases from the cycle model: a release right behind its count write
  task automatic pipeline_cases();
    int p;
    int heads[$];
    // Build four chains of two chunks each
    for (int i = 0; i < 4; i++) begin
      start_packet(0, 2);
      while (!ctx_done(0)) @(posedge clk);
      heads.push_back(ctx_packet[0]);
      ctx_packet[0] = -1;
    end
    wait_alloc_idle();
    $display("[%0t] release in the cycle after its count write", $time);
    count_then_release(heads[0], 1, 0, 1);
    $display("[%0t] release two cycles after its count write", $time);
    count_then_release(heads[1], 1, 1, 1);
    $display("[%0t] two copies released by two sources in one cycle", $time);
    count_then_release(heads[2], 2, 0, 2);
    $display("[%0t] three copies released back to back", $time);
    count_then_release(heads[3], 3, 0, 3);
  endtask

  task automatic wait_alloc_idle();
    while (alloc_pending.size() != 0 || alloc_req_valid) @(posedge clk);
  endtask

  // Present a count write and release its copies a fixed number of cycles later
  task automatic count_then_release(int p, int copies, int gap, int sources);
    packets[p].copies = copies;
    packets[p].pending = copies;
    count_src_spread = sources;
    rel_pct = 100;
    count_queue.push_back('{count: 5'(copies), head: 16'(packets[p].chain[0])});
    count_packet_queue.push_back(p);
    count_gap_queue.push_back(gap);
    while (packets.exists(p)) @(posedge clk);
    repeat (20) @(posedge clk);
    count_src_spread = -1;
  endtask

  // Flip two bits of one RAM word through the injection port
  task automatic inject_double(int ram, int addr);
    @(posedge clk);
    ram_ctl.inj_valid <= 1'b1;
    ram_ctl.inj_ram   <= 8'(ram);
    ram_ctl.inj_addr  <= 24'(addr);
    ram_ctl.inj_bit0  <= 10'd0;
    ram_ctl.inj_bit1  <= 10'd1;
    ram_ctl.inj_two   <= 1'b1;
    @(posedge clk);
    ram_ctl.inj_valid <= 1'b0;
    repeat (40) @(posedge clk);
  endtask

  // Uncorrectable link and count words lose the rest of a chain and nothing else
  task automatic ecc_cases();
    int ids[$];
    link_rd_pct = 0;
    for (int i = 0; i < 4; i++) begin
      start_packet(0, 4 + i);
      while (!ctx_done(0)) @(posedge clk);
      ids.push_back(ctx_packet[0]);
      ctx_packet[0] = -1;
    end
    wait_alloc_idle();
    // Commit all four with two copies, and hold the releases back
    rel_pct = 0;
    foreach (ids[i]) begin
      packets[ids[i]].copies  = 2;
      packets[ids[i]].pending = 2;
      count_queue.push_back('{count: 5'd2, head: 16'(packets[ids[i]].chain[0])});
      count_packet_queue.push_back(ids[i]);
      count_gap_queue.push_back(0);
    end
    while (count_queue.size() != 0 || deferred.size() != 0) @(posedge clk);
    repeat (10) @(posedge clk);
    $display("[%0t] uncorrectable link word in the middle of a chain", $time);
    begin
      int c;
      c = packets[ids[0]].chain[1];
      inject_double(RAMID_BUFMGR_BASE + 2 + c % 2, c / 2);
      packets[ids[0]].lost_from = 2;
    end
    $display("[%0t] uncorrectable copy count", $time);
    begin
      int c;
      c = packets[ids[1]].chain[0];
      inject_double(RAMID_BUFMGR_BASE + 4, c);
      packets[ids[1]].lost_from = 0;
    end
    rel_pct = 100;
  endtask

  // Two interfaces of single-chunk packets; one output is congested and holds its chunks
  task automatic congestion(int num_packets);
    int started;
    int idle;
    csr_write(REG_RESERVE0, 64);
    csr_write(REG_RESERVE0 + 4, 64);
    started = 0;
    idle = 0;
    max_imbalance = 0;
    while (started < num_packets || busy_except_held()) begin
      @(posedge clk);
      for (int k = 0; k < 2; k++) begin
        if (ctx_packet[k] < 0 && started < num_packets) begin
          // Context 0 is the congested interface, context 1 carries chains
          start_packet(k, (k == 0) ? 1 : $urandom_range(1, MAX_CHAIN));
          started++;
        end else if (ctx_packet[k] >= 0 && ctx_done(k)) begin
          if (k == 0 && !ctx_refused[k]) begin
            congested_held.push_back(ctx_packet[k]);
            ctx_packet[k] = -1;
          end else begin
            if (k == 1 && ctx_refused[k] && packets[ctx_packet[k]].chain.size() > 0) begin
              fail("a continuation of the flowing interface was refused");
            end
            finish_packet(k, 1'b0, 1);
          end
        end
      end
      begin
        int d;
        d = int'(buf_status.free_chan0) - int'(buf_status.free_chan1);
        if (d < 0) d = -d;
        if (d > max_imbalance) max_imbalance = d;
      end
      idle = progress_guard(idle);
      if (errors > 20) break;
    end
    $display("[%0t] congested interface holds %0d chunks, largest channel imbalance %0d", $time,
             congested_held.size(), max_imbalance);
    if (max_imbalance > MAX_CHAIN + 64) fail("channels drifted apart under congestion");
    if (congested_held.size() == 0) fail("the congested interface held nothing");
    // The congested output drains
    while (congested_held.size() != 0) begin
      int p;
      p = congested_held.pop_front();
      packets[p].copies = 1;
      packets[p].pending = 1;
      count_queue.push_back('{count: 5'd1, head: 16'(packets[p].chain[0])});
      count_packet_queue.push_back(p);
      count_gap_queue.push_back(0);
    end
  endtask

  function automatic bit busy_except_held();
    for (int k = 0; k < 2; k++) if (ctx_packet[k] >= 0) return 1;
    return packets.num() > congested_held.size();
  endfunction

  // Registers keep their reset values and take writes
  task automatic register_checks();
    int v;
    csr_read(REG_FILL_LOW, v);
    if (v != CFG.free_cache_depth / 4) fail($sformatf("FILL_LOW reset %0d", v));
    csr_read(REG_SPILL_HIGH, v);
    if (v != CFG.free_cache_depth * 3 / 4) fail($sformatf("SPILL_HIGH reset %0d", v));
    csr_read(REG_SPILL_RETRY, v);
    if (v != 3) fail($sformatf("SPILL_RETRY reset %0d", v));
    csr_read(REG_RESERVE0, v);
    if (v != 256) fail($sformatf("RESERVE0 reset %0d", v));
    csr_read(REG_FREE0, v);
    if (v != HALF) fail($sformatf("FREE0 after reset %0d", v));
    @(posedge clk);
    csr_req <= '{valid: 1'b1, we: 1'b0, addr: CSR_BASE + 16'h0FC, wdata: '0};
    @(posedge clk);
    csr_req <= '0;
    while (!csr_rsp.ack) @(posedge clk);
    if (!csr_rsp.err) fail("an undecoded register answered without an error");
  endtask

  initial begin
    int seed;
    int v;
    errors = 0;
    cycle = 0;
    stop_traffic = 0;
    stop_at = 0;
    next_packet = 0;
    granted = 0;
    refused_first = 0;
    refused_next = 0;
    seen_empty_spill = 0;
    seen_bad_tail = 0;
    seen_two_walks = 0;
    ctx_rr = 0;
    count_src_spread = -1;
    last_granted = 0;
    last_live = 0;
    last_started = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    wr_err_pct = 0;
    rd_err_pct = 0;
    link_rd_pct = 30;
    rel_pct = 60;
    alloc_pct = 90;
    spill_retry = 3;
    model_reset();
    $display("[%0t] test %s, seed %0d, %0d chunks", $time, test_name, seed, N);
    reset_and_init();

    case (test_name)
      "random": begin
        register_checks();
        random_traffic(300, MAX_CHAIN, 10);
        exhaust_fresh();
        random_traffic(N == 65536 ? 3000 : 1500, MAX_CHAIN, 10);
        if (!seen_two_walks) fail("the two chain walks never ran together");
      end
      "errors": begin
        wr_err_pct  = 25;
        rd_err_pct  = 15;
        spill_retry = 1;
        csr_write(REG_SPILL_RETRY, 1);
        // Narrow thresholds so that spills and fills run all the time
        csr_write(REG_FILL_LOW, 40);
        csr_write(REG_SPILL_HIGH, 80);
        exhaust_fresh();
        random_traffic(1500, MAX_CHAIN, 10);
        // Bring each ring tail round to the beats that abandoned spills left bad
        repeat (2) cycle_all();
        if (!seen_bad_tail) fail("no ring tail reached a bad beat");
      end
      "spill_race": begin
        // A cache runs dry while its own spill is still in flight
        csr_write(REG_FILL_LOW, 2);
        csr_write(REG_SPILL_HIGH, 34);
        rel_pct = 100;
        exhaust_fresh();
        random_traffic(1500, MAX_CHAIN, 0);
        if (!seen_empty_spill) fail("no cache ran empty while its spill was in flight");
      end
      "congestion": begin
        congestion(N == 65536 ? 4000 : 1500);
      end
      "pipeline": begin
        pipeline_cases();
      end
      "ecc": begin
        ecc_cases();
      end
      "reset": begin
        // Reset in mid-traffic, with spills, fills and releases in flight
        csr_write(REG_FILL_LOW, 20);
        csr_write(REG_SPILL_HIGH, 60);
        stop_at = cycle + $urandom_range(3000, 9000);
        exhaust_fresh();
        random_traffic(100000, MAX_CHAIN, 10);
        $display("[%0t] reset in mid-traffic: %0d packets live", $time, packets.num());
        stop_at = 0;
        stop_traffic = 0;
        rst_n <= 1'b0;
        @(posedge clk);
        model_reset();
        reset_and_init();
        random_traffic(600, MAX_CHAIN, 10);
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    drain();
    check_quiescent();
    if (errors == 0) allocate_all();
    $display("[%0t] granted %0d, refused %0d first and %0d later chunks", $time, granted,
             refused_first, refused_next);
    csr_read(REG_SPILLS, v);
    $display("[%0t] spills %0d", $time, v);
    csr_read(REG_FILLS, v);
    $display("[%0t] fills %0d", $time, v);
    if (errors == 0) begin
      $display("PASS bufmgr_%s", test_name);
    end else begin
      $display("FAIL bufmgr_%s: %0d errors", test_name, errors);
      $fatal(1);
    end
    $finish;
  end

  // Cover points of the test plan

  covergroup cg_bufmgr_alloc with function sample (bit first);
    cp_first: coverpoint first {bins next = {1'b0}; bins first = {1'b1};}
  endgroup

  covergroup cg_bufmgr_grant with function sample (bit ok, bit chan);
    cp_outcome: coverpoint {ok, chan} {
      bins chan0 = {2'b10};
      bins chan1 = {2'b11};
      bins refused = {2'b00, 2'b01};
    }
  endgroup

  covergroup cg_bufmgr_release with function sample (int source, bit direct, int nchunks);
    cp_source: coverpoint source {
      bins reassembly = {REL_REASM};
      bins resolution = {REL_RESOLVE};
      bins queue_manager = {REL_QM};
      bins segmentation = {REL_OSEG};
    }
    cp_direct: coverpoint direct {bins counted = {1'b0}; bins direct = {1'b1};}
    cp_chain: coverpoint nchunks {bins one = {1}; bins few = {[2:8]}; bins long = {[9:$]};}
  endgroup

  covergroup cg_bufmgr_copies with function sample (int count);
    cp_count: coverpoint count {bins one = {1}; bins several = {[2:15]}; bins most = {16};}
  endgroup

  covergroup cg_bufmgr_link with function sample (int stream, bit err);
    cp_stream: coverpoint stream {bins stream[] = {[0:2]};}
    cp_err: coverpoint err {bins clean = {1'b0}; bins error = {1'b1};}
  endgroup

  covergroup cg_bufmgr_spill with function sample (bit chan, bit err);
    cp_chan: coverpoint chan {bins chan0 = {1'b0}; bins chan1 = {1'b1};}
    cp_err: coverpoint err {bins okay = {1'b0}; bins error = {1'b1};}
    x_chan_err: cross cp_chan, cp_err;
  endgroup

  covergroup cg_bufmgr_fill with function sample (bit chan, bit err);
    cp_chan: coverpoint chan {bins chan0 = {1'b0}; bins chan1 = {1'b1};}
    cp_err: coverpoint err {bins okay = {1'b0}; bins error = {1'b1};}
    x_chan_err: cross cp_chan, cp_err;
  endgroup

  covergroup cg_bufmgr_free with function sample (int free0, int free1);
    cp_free0: coverpoint free0 {bins empty = {0}; bins some = {[1:$]};}
    cp_free1: coverpoint free1 {bins empty = {0}; bins some = {[1:$]};}
  endgroup

  cg_bufmgr_alloc cover_alloc = new;
  cg_bufmgr_grant cover_grant = new;
  cg_bufmgr_release cover_release = new;
  cg_bufmgr_copies cover_copies = new;
  cg_bufmgr_link cover_link = new;
  cg_bufmgr_spill cover_spill = new;
  cg_bufmgr_fill cover_fill = new;
  cg_bufmgr_free cover_free = new;

  // Sample the handshakes as the edge takes them
  logic count_taken_q;
  logic [CHUNK_W-1:0] count_head_q;
  logic [NUM_REL_SRC-1:0] rel_taken_q;
  logic [CHUNK_W-1:0] rel_head_q[NUM_REL_SRC];

  always @(posedge clk) begin
    if (rst_n && run) begin
      if (alloc_req_valid && alloc_req_ready) cover_alloc.sample(alloc_req.first);
      if (alloc_rsp_valid) cover_grant.sample(alloc_rsp.ok, alloc_rsp.chunk[0]);
      for (int s = 0; s < NUM_REL_SRC; s++) begin
        if (rel_valid[s] && rel_ready[s]) cover_release.sample(s, rel[s].direct, int'(rel[s].nchunks));
      end
      if (count_wr_valid && count_wr_ready) cover_copies.sample(int'(count_wr.count));
      if (link_rsp_valid) cover_link.sample(int'(link_rsp.stream), link_rsp.err);
      for (int c = 0; c < 2; c++) begin
        if (ring_wr_rsp_valid[c]) cover_spill.sample(ring_wr_rsp[c].chan, ring_wr_rsp[c].err);
      end
      if (ring_data_valid) cover_fill.sample(ring_data.chan, ring_data.err);
      cover_free.sample(int'(buf_status.free_chan0), int'(buf_status.free_chan1));
    end
    count_taken_q <= rst_n && count_wr_valid && count_wr_ready;
    count_head_q <= count_wr.head;
    for (int s = 0; s < NUM_REL_SRC; s++) begin
      rel_taken_q[s] <= rst_n && rel_valid[s] && rel_ready[s];
      rel_head_q[s] <= rel[s].head;
    end
  end

  // Requests that meet on one head
  function automatic logic release_taken_of(logic [CHUNK_W-1:0] head);
    for (int s = 0; s < NUM_REL_SRC; s++) begin
      if (rel_valid[s] && rel_ready[s] && rel[s].head == head) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic released_again();
    for (int s = 0; s < NUM_REL_SRC; s++) begin
      if (rel_taken_q[s] && release_taken_of(rel_head_q[s])) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic releases_meet();
    for (int a = 0; a < NUM_REL_SRC; a++) begin
      for (int b = a + 1; b < NUM_REL_SRC; b++) begin
        if (rel_valid[a] && rel_valid[b] && rel[a].head == rel[b].head) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Check that no RAM of the unit is accessed before its initialization is done, since the
  // initialization overwrites the whole RAM and a write ahead of it would be lost
  a_counts_after_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      dut.u_count.u_counts.wr_en || dut.u_count.u_counts.rd_en |->
      dut.u_count.u_counts.init_done);
  a_links_after_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      dut.u_link.g_bank[0].u_links.wr_en || dut.u_link.g_bank[0].u_links.rd_en ||
      dut.u_link.g_bank[1].u_links.wr_en || dut.u_link.g_bank[1].u_links.rd_en |->
      dut.u_link.g_bank[0].u_links.init_done && dut.u_link.g_bank[1].u_links.init_done);

  c_bufmgr_count_then_release :
  cover property (@(posedge clk) disable iff (!rst_n) count_taken_q && release_taken_of(
      count_head_q
  ));
  c_bufmgr_release_consecutive :
  cover property (@(posedge clk) disable iff (!rst_n) released_again());
  c_bufmgr_release_same_cycle :
  cover property (@(posedge clk) disable iff (!rst_n) releases_meet());
  c_bufmgr_alloc_and_release :
  cover property (@(posedge clk) disable iff (!rst_n) alloc_req_valid && alloc_req_ready && |(
      rel_valid & rel_ready
  ));

endmodule

module tb_bufmgr;
  tb_bufmgr_env #(.BUILD(mzp_pkg::MZP_BUILD_SMALL)) env ();
endmodule

module tb_bufmgr_full;
  tb_bufmgr_env #(.BUILD(mzp_pkg::MZP_BUILD_DEFAULT)) env ();
endmodule
