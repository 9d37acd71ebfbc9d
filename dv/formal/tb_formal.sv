// Simulation of the formal checks

module tb_formal;

  localparam int unsigned CYCLES = 40000;
  localparam int unsigned RESET_EVERY = 700;
  localparam int unsigned NUM_FIFO = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [NUM_FIFO-1:0] in_valid;
  logic [NUM_FIFO-1:0][3:0] in_data;
  logic [NUM_FIFO-1:0] out_ready;
  logic [5:0] track;
  logic scrub_tick;
  logic inj_valid;
  logic [9:0] inj_bit;
  logic [2:0] inj_addr;
  logic [39:0] req;
  logic [39:0] mask;
  logic [5:0] ptr;
  logic free_pop;
  logic free_push;
  logic [2:0] free_push_desc;
  logic [2:0] held[$];

  // Buffer manager channel, its ring and its chunks out
  localparam int unsigned CHAN_CHUNKS = 128;
  localparam int unsigned CHAN_BEATS = CHAN_CHUNKS / 64;
  logic [15:0] chan_sym;
  logic chan_take;
  logic chan_ret_valid;
  logic [15:0] chan_ret_chunk;
  logic chan_spill_ready;
  logic chan_spill_rsp_valid;
  logic chan_spill_rsp_err;
  logic chan_fill_ready;
  logic chan_fill_data_valid;
  logic [511:0] chan_fill_data;
  logic chan_fill_data_err;
  logic [9:0] chan_fill_low;
  logic [9:0] chan_spill_high;
  logic [3:0] chan_spill_retry;
  logic [511:0] chan_ring[CHAN_BEATS];
  logic [15:0] chan_out[$];
  int chan_wr_wait;
  int chan_rd_wait;
  logic [0:0] chan_rd_beat;
  int unsigned chan_spills;
  int unsigned chan_fills;
  int unsigned chan_takes;
  bit chan_on;

  // Rate allocator snapshots
  localparam int unsigned ALLOC_PORTS = 2;
  logic alloc_start;
  logic [15:0] alloc_capacity;
  logic [ALLOC_PORTS*8-1:0][15:0] alloc_reserved;
  logic [ALLOC_PORTS*8-1:0][23:0] alloc_backlog;
  logic [ALLOC_PORTS-1:0] alloc_counted;
  int unsigned alloc_passes;

  // Codec word and flipped bits
  logic [15:0] codec_data;
  logic [4:0] codec_first;
  logic [4:0] codec_second;
  int unsigned tracked_pops[NUM_FIFO];
  int unsigned free_pops;
  int unsigned injections;
  int unsigned failures;
  logic [NUM_FIFO-1:0] stalled = '0;

  always #5 clk = !clk;

  // Checks under test
  for (genvar k = 0; k < NUM_FIFO; k++) begin : g_fifo
    mzp_fifo_check #(
        .KIND (k),
        .DEPTH(4)
    ) u_check (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid[k]),
        .in_data  (in_data[k]),
        .out_ready(out_ready[k]),
        .track    (track),
        .scrub_tick(scrub_tick),
        .inj_valid(inj_valid && (k == 1 || k == 2)),
        .inj_bit  (inj_bit),
        .inj_addr (inj_addr)
    );
  end

  mzp_rr_pick_check #(
      .N(40)
  ) u_rr (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (req),
      .mask (mask),
      .ptr  (ptr)
  );

  mzp_qm_free_check #(
      .NUM_DESC(8)
  ) u_free (
      .clk       (clk),
      .rst_n     (rst_n),
      .pop       (free_pop),
      .push      (free_push),
      .push_desc (free_push_desc),
      .scrub_tick(scrub_tick),
      .inj_valid (1'b0),
      .inj_bit   ('0),
      .inj_addr  ('0)
  );

  mzp_bufmgr_chan_check #(
      .NUM_CHUNKS (CHAN_CHUNKS),
      .CACHE_DEPTH(4)
  ) u_chan (
      .clk            (clk),
      .rst_n          (rst_n),
      .sym            (chan_sym),
      .take           (chan_take),
      .ret_valid      (chan_ret_valid),
      .ret_chunk      (chan_ret_chunk),
      .spill_ready    (chan_spill_ready),
      .spill_rsp_valid(chan_spill_rsp_valid),
      .spill_rsp_err  (chan_spill_rsp_err),
      .fill_ready     (chan_fill_ready),
      .fill_data_valid(chan_fill_data_valid),
      .fill_data      (chan_fill_data),
      .fill_data_err  (chan_fill_data_err),
      .fill_low       (chan_fill_low),
      .spill_high     (chan_spill_high),
      .spill_retry    (chan_spill_retry)
  );

  mzp_fabsched_alloc_check #(
      .NUM_PORTS(ALLOC_PORTS)
  ) u_alloc (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (alloc_start),
      .capacity     (alloc_capacity),
      .snap_reserved(alloc_reserved),
      .snap_backlog (alloc_backlog),
      .snap_counted (alloc_counted)
  );

  mzp_secded_check #(
      .DATA_W(16)
  ) u_secded (
      .clk   (clk),
      .data  (codec_data),
      .first (codec_first),
      .second(codec_second)
  );

  // Note the entries offered and not taken at each edge
  always @(posedge clk) begin
    for (int k = 0; k < NUM_FIFO; k++) stalled[k] <= in_valid[k] && !fifo_ready(k);
  end

  // Count the tracked pops that the order checks compared
  always_ff @(posedge clk) begin
    for (int k = 0; k < NUM_FIFO; k++) begin
      case (k)
        0: if (rst_n && g_fifo[0].u_check.pop && g_fifo[0].u_check.pops == track) tracked_pops[0]++;
        1: if (rst_n && g_fifo[1].u_check.pop && g_fifo[1].u_check.pops == track) tracked_pops[1]++;
        2: if (rst_n && g_fifo[2].u_check.pop && g_fifo[2].u_check.pops == track) tracked_pops[2]++;
        default:
        if (rst_n && g_fifo[3].u_check.pop && g_fifo[3].u_check.pops == track) tracked_pops[3]++;
      endcase
    end
    if (rst_n && free_pop) free_pops++;
    if (rst_n && u_chan.spill_event) chan_spills++;
    if (rst_n && u_chan.fill_event) chan_fills++;
    if (rst_n && chan_take && (u_chan.take_chunk == chan_sym)) chan_takes++;
    if (rst_n && u_alloc.released) alloc_passes++;
  end

  // Start the channel with new settings and an empty ring
  function automatic void chan_reset();
    chan_out.delete();
    chan_sym = 16'({$urandom_range(0, 7), 1'b0});
    chan_fill_low = 10'($urandom_range(1, 3));
    chan_spill_high = 10'($urandom_range(0, 3));
    chan_spill_retry = 4'($urandom_range(0, 2));
    chan_wr_wait = -1;
    chan_rd_wait = -1;
    chan_take = 1'b0;
    chan_ret_valid = 1'b0;
    chan_ret_chunk = '0;
    chan_spill_ready = 1'b0;
    chan_spill_rsp_valid = 1'b0;
    chan_spill_rsp_err = 1'b0;
    chan_fill_ready = 1'b0;
    chan_fill_data_valid = 1'b0;
    chan_fill_data = '0;
    chan_fill_data_err = 1'b0;
    for (int b = 0; b < CHAN_BEATS; b++) chan_ring[b] = {32{16'hffff}};
  endfunction

  // Take, return and answer the ring as the channel's neighbours would
  function automatic void chan_drive();
    int unsigned pick;
    if (!chan_on) return;
    chan_take = rst_n && u_chan.take_valid && ($urandom_range(0, 2) != 0);
    if (chan_take) chan_out.push_back(u_chan.take_chunk);
    chan_ret_valid = 1'b0;
    if (rst_n && (chan_out.size() != 0) && ($urandom_range(0, 2) != 0)) begin
      pick = $urandom_range(0, chan_out.size() - 1);
      chan_ret_valid = 1'b1;
      chan_ret_chunk = chan_out[pick];
      if (u_chan.ret_ready) chan_out.delete(pick);
    end

    // Write a spill beat when taken and answer it a few cycles later
    chan_spill_rsp_valid = 1'b0;
    chan_spill_rsp_err = 1'b0;
    if (chan_wr_wait == 0) begin
      chan_spill_rsp_valid = 1'b1;
      chan_spill_rsp_err = ($urandom_range(0, 5) == 0);
    end
    if (chan_wr_wait >= 0) chan_wr_wait--;
    chan_spill_ready = rst_n && ($urandom_range(0, 3) != 0) && (chan_wr_wait < 0);
    if (chan_spill_ready && u_chan.spill_valid) begin
      chan_ring[u_chan.spill_beat] = u_chan.spill_data;
      chan_wr_wait = $urandom_range(1, 4);
    end

    // Read a fill beat when taken and return it a few cycles later
    chan_fill_data_valid = 1'b0;
    chan_fill_data_err = 1'b0;
    if (chan_rd_wait == 0) begin
      chan_fill_data_valid = 1'b1;
      chan_fill_data = chan_ring[chan_rd_beat];
      chan_fill_data_err = ($urandom_range(0, 9) == 0);
    end
    if (chan_rd_wait >= 0) chan_rd_wait--;
    chan_fill_ready = rst_n && ($urandom_range(0, 3) != 0) && (chan_rd_wait < 0);
    if (chan_fill_ready && u_chan.fill_valid) begin
      chan_rd_beat = u_chan.fill_beat;
      chan_rd_wait = $urandom_range(1, 4);
    end
  endfunction

  // Start an allocation now and then on snapshots held through the pass
  function automatic void alloc_drive();
    alloc_start = rst_n && !u_alloc.busy && ($urandom_range(0, 7) == 0);
    if (!u_alloc.busy && !alloc_start) begin
      alloc_capacity = 16'($urandom);
      for (int v = 0; v < ALLOC_PORTS * 8; v++) begin
        alloc_reserved[v] = ($urandom_range(0, 3) == 0) ? '0 : 16'($urandom_range(0, 'h3fff));
        alloc_backlog[v] = ($urandom_range(0, 3) == 0) ? '0 : 24'($urandom >> $urandom_range(0, 31));
      end
      alloc_counted = ALLOC_PORTS'($urandom);
    end
  endfunction

  function automatic bit fifo_ready(int k);
    case (k)
      0: return g_fifo[0].u_check.in_ready;
      1: return g_fifo[1].u_check.in_ready;
      2: return g_fifo[2].u_check.in_ready;
      default: return g_fifo[3].u_check.in_ready;
    endcase
  endfunction

  // Drive legal random stimulus, with a reset now and then
  initial begin
    int unsigned since_reset;
    bit injected;
    in_valid = '0;
    in_data = '0;
    out_ready = '0;
    track = 6'($urandom_range(0, 15));
    scrub_tick = 1'b0;
    inj_valid = 1'b0;
    inj_bit = '0;
    inj_addr = '0;
    req = '0;
    mask = '0;
    ptr = '0;
    free_pop = 1'b0;
    free_push = 1'b0;
    free_push_desc = '0;
    since_reset = 0;
    injected = 1'b0;
    chan_on = $test$plusargs("chan");
    chan_reset();
    alloc_start = 1'b0;
    alloc_capacity = '0;
    alloc_reserved = '0;
    alloc_backlog = '0;
    alloc_counted = '0;
    codec_data = '0;
    codec_first = 5'd0;
    codec_second = 5'd1;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle % 5000 == 0) $display("formal sim: cycle %0d", cycle);
      since_reset++;
      if (since_reset == RESET_EVERY) begin
        rst_n = 1'b0;
        held.delete();
        chan_reset();
        track = 6'($urandom_range(0, 15));
        injected = 1'b0;
      end else if (since_reset == RESET_EVERY + 2) begin
        rst_n = 1'b1;
        since_reset = 0;
      end
      // Hold an offered entry until it is taken, as the skid buffer requires
      for (int k = 0; k < NUM_FIFO; k++) begin
        if (!stalled[k] || !rst_n) begin
          in_valid[k] = ($urandom_range(0, 3) != 0);
          in_data[k] = 4'($urandom);
        end
        out_ready[k] = ($urandom_range(0, 2) != 0);
      end
      scrub_tick = ($urandom_range(0, 7) == 0);
      inj_valid = !injected && ($urandom_range(0, 200) == 0);
      if (inj_valid) begin
        injected = 1'b1;
        injections++;
      end
      inj_bit = 10'($urandom_range(0, 8));
      inj_addr = 3'($urandom_range(0, 3));
      req = {$urandom, $urandom};
      mask = {$urandom, $urandom};
      ptr = 6'($urandom_range(0, 39));

      // Pop only a valid head and return only descriptors held
      free_pop = rst_n && u_free.init_done && u_free.head_valid && ($urandom_range(0, 2) != 0);
      free_push = rst_n && u_free.init_done && (held.size() != 0) && ($urandom_range(0, 2) == 0);
      if (free_push) begin
        int unsigned idx;
        idx = $urandom_range(0, held.size() - 1);
        free_push_desc = held[idx];
        held.delete(idx);
      end
      if (free_pop) held.push_back(u_free.head);
      chan_drive();
      alloc_drive();
      codec_data = 16'($urandom);
      codec_first = 5'($urandom_range(0, 21));
      codec_second = 5'((int'(codec_first) + $urandom_range(1, 21)) % 22);
    end

    $display("formal sim: tracked pops %0d %0d %0d %0d, free-list pops %0d, injections %0d",
             tracked_pops[0], tracked_pops[1], tracked_pops[2], tracked_pops[3], free_pops,
             injections);
    for (int k = 0; k < NUM_FIFO; k++) begin
      if (tracked_pops[k] < 20) begin
        $display("FAIL: FIFO kind %0d compared only %0d pops", k, tracked_pops[k]);
        failures++;
      end
    end
    if (free_pops < 1000) begin
      $display("FAIL: free list popped only %0d times", free_pops);
      failures++;
    end
    $display("formal sim: channel spills %0d, fills %0d, tracked chunk taken %0d times",
             chan_spills, chan_fills, chan_takes);
    if (chan_on && (chan_spills < 50 || chan_fills < 50 || chan_takes < 20)) begin
      $display("FAIL: the buffer manager channel saw too few spills, fills or tracked takes");
      failures++;
    end
    $display("formal sim: allocator passes %0d", alloc_passes);
    if (alloc_passes < 100) begin
      $display("FAIL: the allocator finished only %0d passes", alloc_passes);
      failures++;
    end
    if (failures == 0) $display("PASS formal_sim");
    $finish;
  end

endmodule
