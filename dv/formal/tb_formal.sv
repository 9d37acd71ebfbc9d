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

  // Queue manager arrivals and dequeues, with one tracked packet
  localparam int unsigned QM_IF = 2;
  localparam int unsigned QM_DESC = 8;
  logic qm_enq_valid;
  mzp_pkg::mzp_enq_t qm_enq;
  logic qm_line_valid;
  mzp_pkg::mzp_qid_t qm_line_deq;
  logic qm_fab_valid;
  mzp_pkg::mzp_qid_t qm_fab_deq;
  logic qm_line_evt_ready;
  logic qm_fab_evt_ready;
  mzp_pkg::mzp_chunk_t qm_track;
  mzp_pkg::mzp_qid_t qm_track_qid;
  logic [15:0] qm_next_id;
  int unsigned qm_tracked;
  logic qm_enq_stalled = 1'b0;
  logic qm_line_stalled = 1'b0;
  logic qm_fab_stalled = 1'b0;
  int unsigned qm_departures;

  // Route lookups and window writes, with one tracked tag
  logic route_req_valid;
  mzp_pkg::mzp_route_req_t route_req;
  logic route_rsp_ready;
  logic route_tbl_valid;
  mzp_pkg::mzp_tbl_req_t route_tbl;
  logic [mzp_pkg::TAG_W-1:0] route_track;
  logic route_req_stalled = 1'b0;
  logic route_tbl_stalled = 1'b0;
  bit route_wrote;
  int unsigned route_checked;
  int unsigned route_split;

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
        .clk       (clk),
        .rst_n     (rst_n),
        .in_valid  (in_valid[k]),
        .in_data   (in_data[k]),
        .out_ready (out_ready[k]),
        .track     (track),
        .scrub_tick(scrub_tick),
        .inj_valid (inj_valid && (k == 1 || k == 2)),
        .inj_bit   (inj_bit),
        .inj_addr  (inj_addr)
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

  mzp_qm_order_check #(
      .NUM_IF  (QM_IF),
      .NUM_DESC(QM_DESC)
  ) u_qm (
      .clk           (clk),
      .rst_n         (rst_n),
      .enq_valid     (qm_enq_valid),
      .enq           (qm_enq),
      .line_deq_valid(qm_line_valid),
      .line_deq      (qm_line_deq),
      .fab_deq_valid (qm_fab_valid),
      .fab_deq       (qm_fab_deq),
      .line_evt_ready(qm_line_evt_ready),
      .fab_evt_ready (qm_fab_evt_ready),
      .track         (qm_track),
      .track_qid     (qm_track_qid)
  );

  mzp_route_update_check #(
      .ROOT_BITS (4),
      .NODE_WORDS(4)
  ) u_route (
      .clk          (clk),
      .rst_n        (rst_n),
      .req_valid    (route_req_valid),
      .req          (route_req),
      .rsp_ready    (route_rsp_ready),
      .tbl_req_valid(route_tbl_valid),
      .tbl_req      (route_tbl),
      .track        (route_track)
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
    qm_enq_stalled <= qm_enq_valid && !u_qm.enq_ready;
    qm_line_stalled <= qm_line_valid && !u_qm.line_deq_ready;
    qm_fab_stalled <= qm_fab_valid && !u_qm.fab_deq_ready;
    route_req_stalled <= route_req_valid && !u_route.req_ready;
    route_tbl_stalled <= route_tbl_valid && !u_route.tbl_req_ready;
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
    if (rst_n && u_qm.rsp_packet && (u_qm.rsp.desc.head == qm_track)) qm_tracked++;
    if (rst_n && u_qm.rsp_packet) qm_departures++;
    if (rst_n && u_route.track_answer && u_route.answer_new.clean && u_route.answer_old.clean) begin
      route_checked++;
      if (u_route.answer_new != u_route.answer_old) route_split++;
    end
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
    chan_spill_rsp_err   = 1'b0;
    if (chan_wr_wait == 0) begin
      chan_spill_rsp_valid = 1'b1;
      chan_spill_rsp_err   = ($urandom_range(0, 5) == 0);
    end
    if (chan_wr_wait >= 0) chan_wr_wait--;
    chan_spill_ready = rst_n && ($urandom_range(0, 3) != 0) && (chan_wr_wait < 0);
    if (chan_spill_ready && u_chan.spill_valid) begin
      chan_ring[u_chan.spill_beat] = u_chan.spill_data;
      chan_wr_wait = $urandom_range(1, 4);
    end

    // Read a fill beat when taken and return it a few cycles later
    chan_fill_data_valid = 1'b0;
    chan_fill_data_err   = 1'b0;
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
        alloc_backlog[v] = ($urandom_range(0, 3) == 0) ? '0 :
            24'($urandom >> $urandom_range(0, 31));
      end
      alloc_counted = ALLOC_PORTS'($urandom);
    end
  endfunction

  // Pick a legal queue, often the tracked one
  function automatic mzp_pkg::mzp_qid_t qm_queue(bit line);
    mzp_pkg::mzp_qid_t qid;
    if ($urandom_range(0, 1) == 0) return qm_track_qid;
    qid.kind = line ? mzp_pkg::mzp_qkind_e'($urandom_range(1, 3)) : mzp_pkg::QK_VOQ;
    case (qid.kind)
      mzp_pkg::QK_VOQ: qid.index = 14'($urandom_range(0, 7));
      mzp_pkg::QK_FLOW: qid.index = 14'($urandom_range(0, 1));
      mzp_pkg::QK_BE: qid.index = 14'($urandom_range(0, QM_IF * 4 - 1));
      default: qid.index = '0;
    endcase
    return qid;
  endfunction

  // Start the queue manager's traffic with a new tracked packet and queue
  function automatic void qm_reset();
    qm_enq_valid = 1'b0;
    qm_line_valid = 1'b0;
    qm_fab_valid = 1'b0;
    qm_next_id = '0;
    qm_track = 16'($urandom_range(0, 40));
    qm_track_qid.kind = mzp_pkg::mzp_qkind_e'($urandom_range(0, 3));
    case (qm_track_qid.kind)
      mzp_pkg::QK_VOQ: qm_track_qid.index = 14'($urandom_range(0, 7));
      mzp_pkg::QK_FLOW: qm_track_qid.index = 14'($urandom_range(0, 1));
      mzp_pkg::QK_BE: qm_track_qid.index = 14'($urandom_range(0, QM_IF * 4 - 1));
      default: qm_track_qid.index = '0;
    endcase
  endfunction

  // Offer arrivals with unique packet numbers while descriptors remain, and dequeues, each held
  // until taken
  function automatic void qm_drive();
    if (!qm_enq_stalled || !rst_n) begin
      qm_enq_valid = rst_n && ($urandom_range(0, 2) != 0) && (32'(u_qm.held) < QM_DESC - 1);
      qm_enq.desc = mzp_pkg::mzp_desc_t'({$urandom, $urandom, $urandom});
      qm_enq.desc.head = qm_next_id;
      qm_enq.qid = (qm_next_id == qm_track) ? qm_track_qid : qm_queue($urandom_range(0, 1));
      if (qm_enq_valid) qm_next_id++;
    end
    if (!qm_line_stalled || !rst_n) begin
      qm_line_valid = rst_n && ($urandom_range(0, 2) != 0);
      qm_line_deq   = qm_queue(1'b1);
      if (qm_line_deq.kind == mzp_pkg::QK_VOQ) qm_line_deq.kind = mzp_pkg::QK_BE;
    end
    if (!qm_fab_stalled || !rst_n) begin
      qm_fab_valid = rst_n && ($urandom_range(0, 2) != 0);
      qm_fab_deq   = qm_queue(1'b0);
      if (qm_fab_deq.kind != mzp_pkg::QK_VOQ) qm_fab_deq = '{kind: mzp_pkg::QK_VOQ, index: '0};
    end
    qm_line_evt_ready = ($urandom_range(0, 3) != 0);
    qm_fab_evt_ready  = ($urandom_range(0, 3) != 0);
  endfunction

  // Write a random word of a small trie, with pointers mostly inside the tables
  function automatic mzp_pkg::mzp_tbl_req_t route_write();
    mzp_pkg::mzp_tbl_req_t write;
    int unsigned target;
    write = '0;
    write.we = 1'b1;
    target = $urandom_range(0, 7);
    if (target == 0) begin
      write.table_id = mzp_pkg::TBL_ROUTE_ROOT4;
      write.addr = 20'($urandom_range(0, 15));
      write.wdata[33:0] = {
        1'($urandom), 16'($urandom_range(0, 3)), 1'($urandom), 16'($urandom_range(0, 3))
      };
    end else if (target == 7) begin
      write.table_id = mzp_pkg::TBL_ROUTE_RESULT;
      write.addr = 20'($urandom_range(0, 3));
      write.wdata[34:0] = 35'({$urandom, $urandom});
    end else begin
      write.table_id = mzp_pkg::TBL_ROUTE_BANK0 + 6'(target - 1);
      write.addr = 20'($urandom_range(0, 3));
      write.wdata[14:0] = 15'($urandom & $urandom & $urandom);
      if (target == 1) write.wdata[0] = 1'b0;
      write.wdata[30:15] = 16'($urandom & $urandom & $urandom);
      write.wdata[46:31] = 16'($urandom_range(0, 2));
      write.wdata[62:47] = 16'($urandom_range(0, 2));
    end
    return write;
  endfunction

  // Offer lookups on free tags and writes, keeping the tracked lookup to one write
  function automatic void route_drive();
    bit pending;
    if (!rst_n) begin
      route_req_valid = 1'b0;
      route_tbl_valid = 1'b0;
      route_wrote = 1'b0;
      return;
    end
    if (!route_req_stalled) begin
      route_req = '0;
      route_req.addr[127:96] = $urandom;
      route_req.tag = ($urandom_range(0, 3) == 0) ? route_track : 7'($urandom);
      route_req_valid = ($urandom_range(0, 2) != 0) && !u_route.outstanding[route_req.tag];
      if (route_req_valid && (route_req.tag == route_track)) begin
        route_req_valid = !u_route.track_busy && ($countones(u_route.recent_writes) == 0) &&
            !route_tbl_valid;
        route_wrote = 1'b0;
      end
    end
    pending = (route_req_valid && (route_req.tag == route_track)) || u_route.track_busy;
    if (!route_tbl_stalled) begin
      route_tbl_valid = ($urandom_range(0, 5) == 0) && !(pending && route_wrote);
      route_tbl = route_write();
      if (route_tbl_valid && pending) route_wrote = 1'b1;
    end
    route_rsp_ready = ($urandom_range(0, 3) != 0);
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
    route_track = 7'($urandom);
    route_req = '0;
    route_tbl = '0;
    route_rsp_ready = 1'b1;
    route_req_valid = 1'b0;
    route_tbl_valid = 1'b0;
    qm_reset();
    qm_enq = '0;
    qm_line_deq = '0;
    qm_fab_deq = '0;
    qm_line_evt_ready = 1'b1;
    qm_fab_evt_ready = 1'b1;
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
        qm_reset();
        route_track = 7'($urandom);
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
          in_data[k]  = 4'($urandom);
        end
        out_ready[k] = ($urandom_range(0, 2) != 0);
      end
      scrub_tick = ($urandom_range(0, 7) == 0);
      inj_valid  = !injected && ($urandom_range(0, 200) == 0);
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
      qm_drive();
      route_drive();
      codec_data   = 16'($urandom);
      codec_first  = 5'($urandom_range(0, 21));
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
    $display("formal sim: queue manager departures %0d, tracked packet departed %0d times",
             qm_departures, qm_tracked);
    if (qm_tracked < 20) begin
      $display("FAIL: the tracked packet left the queue manager only %0d times", qm_tracked);
      failures++;
    end
    $display("formal sim: route lookups compared %0d, of which old and new differed %0d",
             route_checked, route_split);
    if (route_checked < 100 || route_split < 5) begin
      $display("FAIL: too few tracked route lookups were compared");
      failures++;
    end
    if (failures == 0) $display("PASS formal_sim");
    $finish;
  end

endmodule
