// Reassembly testbench

module tb_reasm #(
    parameter int unsigned BUILD = mzp_pkg::MZP_BUILD_SMALL
);

  import mzp_pkg::*;

  localparam mzp_cfg_t CFG = mzp_cfg_preset(BUILD);
  localparam int NUM_IF = CFG.num_if;
  localparam int NUM_PORTS = CFG.num_fab_ports;
  localparam int FIFO_CELLS = CFG.fab_rx_fifo_cells;
  localparam int NUM_CHUNKS = CFG.num_chunks;
  localparam int NUM_RAMS = 8;
  localparam int POOL_SLACK = 20;

  // Drop reasons as numbered in the register map
  localparam int R_OK = 0;
  localparam int R_ABORT = 1;
  localparam int R_OVERLEN = 2;
  localparam int R_TRUNC = 3;
  localparam int R_MISMATCH = 4;
  localparam int R_HDR = 5;
  localparam int R_TIMEOUT = 6;
  localparam int R_NOBUF = 7;
  localparam int R_WRERR = 8;
  localparam int R_FABRIC = 9;
  localparam int R_ECC = 10;
  localparam int NUM_R = 11;
  localparam logic [15:0] REG_TIMEOUT = 16'h1000;
  localparam logic [15:0] REG_COMMITTED = 16'h1010;

  localparam int K_LINE = 0;
  localparam int K_FAB = 1;
  localparam int K_PROC = 2;

  string test_name;
  int errors = 0;
  longint cycle = 0;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic run = 1'b0;
  mzp_ram_ctl_t ram_ctl = '0;
  mzp_ram_err_t ram_err[NUM_RAMS];
  logic init_done;
  mzp_csr_req_t csr_req = '0;
  mzp_csr_rsp_t csr_rsp;
  logic [NUM_IRQ-1:0] irq_evt;

  logic line_rx_tvalid = 1'b0;
  logic line_rx_tready;
  logic [LINE_DATA_W-1:0] line_rx_tdata = '0;
  logic [LINE_KEEP_W-1:0] line_rx_tkeep = '0;
  logic line_rx_tlast = 1'b0;
  logic [IF_W-1:0] line_rx_tid = '0;
  logic line_rx_tuser = 1'b0;

  logic fab_rx_valid = 1'b0;
  logic [CELL_HDR_W-1:0] fab_rx_hdr = '0;
  logic [CELL_DATA_W-1:0] fab_rx_data = '0;
  logic fab_rx_credit;
  logic ctrl_cell_valid;
  logic [CELL_HDR_W-1:0] ctrl_cell_hdr;
  logic [CELL_DATA_W-1:0] ctrl_cell_data;

  logic proc_rx_tvalid = 1'b0;
  logic proc_rx_tready;
  logic [PROC_DATA_W-1:0] proc_rx_tdata = '0;
  logic [PROC_KEEP_W-1:0] proc_rx_tkeep = '0;
  logic proc_rx_tlast = 1'b0;
  logic proc_rx_tuser = 1'b0;

  logic alloc_req_valid;
  logic alloc_req_ready = 1'b0;
  mzp_alloc_req_t alloc_req;
  logic alloc_rsp_valid = 1'b0;
  mzp_alloc_rsp_t alloc_rsp = '0;
  logic rel_valid;
  logic rel_ready = 1'b0;
  mzp_release_t rel;
  logic chunk_wr_valid[2];
  logic chunk_wr_ready[2] = '{1'b0, 1'b0};
  mzp_chunk_wr_t chunk_wr[2];
  logic wr_rsp_valid[2] = '{1'b0, 1'b0};
  mzp_wr_rsp_t wr_rsp[2] = '{'0, '0};
  logic hdr_rec_valid;
  logic hdr_rec_ready = 1'b0;
  mzp_hdr_rec_t hdr_rec;
  mzp_stat_evt_t [NUM_R-1:0] stat_drop;
  mzp_stat_evt_t stat_overflow;
  longint stat_drop_packets[NUM_R];
  longint stat_drop_bytes[NUM_R];
  longint stat_overflow_cells = 0;

  mzp_reasm #(
      .CFG(CFG)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .run            (run),
      .ram_ctl        (ram_ctl),
      .ram_err        (ram_err),
      .init_done      (init_done),
      .csr_req        (csr_req),
      .csr_rsp        (csr_rsp),
      .irq_evt        (irq_evt),
      .line_rx_tvalid (line_rx_tvalid),
      .line_rx_tready (line_rx_tready),
      .line_rx_tdata  (line_rx_tdata),
      .line_rx_tkeep  (line_rx_tkeep),
      .line_rx_tlast  (line_rx_tlast),
      .line_rx_tid    (line_rx_tid),
      .line_rx_tuser  (line_rx_tuser),
      .fab_rx_valid   (fab_rx_valid),
      .fab_rx_hdr     (fab_rx_hdr),
      .fab_rx_data    (fab_rx_data),
      .fab_rx_credit  (fab_rx_credit),
      .ctrl_cell_valid(ctrl_cell_valid),
      .ctrl_cell_hdr  (ctrl_cell_hdr),
      .ctrl_cell_data (ctrl_cell_data),
      .proc_rx_tvalid (proc_rx_tvalid),
      .proc_rx_tready (proc_rx_tready),
      .proc_rx_tdata  (proc_rx_tdata),
      .proc_rx_tkeep  (proc_rx_tkeep),
      .proc_rx_tlast  (proc_rx_tlast),
      .proc_rx_tuser  (proc_rx_tuser),
      .alloc_req_valid(alloc_req_valid),
      .alloc_req_ready(alloc_req_ready),
      .alloc_req      (alloc_req),
      .alloc_rsp_valid(alloc_rsp_valid),
      .alloc_rsp      (alloc_rsp),
      .rel_valid      (rel_valid),
      .rel_ready      (rel_ready),
      .rel            (rel),
      .chunk_wr_valid (chunk_wr_valid),
      .chunk_wr_ready (chunk_wr_ready),
      .chunk_wr       (chunk_wr),
      .wr_rsp_valid   (wr_rsp_valid),
      .wr_rsp         (wr_rsp),
      .hdr_rec_valid  (hdr_rec_valid),
      .hdr_rec_ready  (hdr_rec_ready),
      .hdr_rec        (hdr_rec),
      .stat_drop      (stat_drop),
      .stat_overflow  (stat_overflow)
  );

  // Add up the drops that the unit reports to the statistics engine
  always @(posedge clk) begin
    if (rst_n) begin
      for (int r = 0; r < NUM_R; r++) begin
        stat_drop_packets[r] += longint'(stat_drop[r].packets);
        stat_drop_bytes[r] += longint'(stat_drop[r].bytes);
      end
      stat_overflow_cells += longint'(stat_overflow.packets);
    end
  end

  always #5 clk = !clk;

  always @(posedge clk) begin
    if (rst_n) cycle <= cycle + 1;
  end

  function automatic void fail(string msg);
    errors++;
    $display("ERROR %0t: %s", $time, msg);
  endfunction

  // ---------------------------------------------------------------------------
  // Model knobs

  int alloc_lat_max = 4;
  int alloc_ready_pct = 100;
  int alloc_refuse_next = 0;
  int alloc_refuse_pct = 0;
  int mem_lat_min = 4;
  int mem_lat_max = 20;
  int mem_ready_pct = 100;
  int mem_err_pmil = 0;
  int rel_ready_pct = 100;
  int rec_ready_pct = 100;
  int line_idle_pct = 0;
  int fab_send_pct = 95;
  bit injected = 1'b0;
  bit verbose = 1'b0;
  bit ecc_lossy = 1'b0;
  bit leak_ok = 1'b0;
  int state_uncorr_reads = 0;
  int ecc_corr[NUM_RAMS];
  int ecc_uncorr[NUM_RAMS];
  localparam int RAM_RECORDS = 7;
  localparam int MAX_CHAIN = 37;
  localparam int RAM_CELLS = 4;

  // ---------------------------------------------------------------------------
  // Buffer manager model: in-order answers after a random latency

  typedef struct {
    longint due;
    bit ok;
    int chunk;
  } alloc_ans_t;

  bit chunk_used[int];
  bit chunk_held[int];
  bit chunk_first[int];
  bit chunk_linked[int];
  int chunk_next[int];
  bit chunk_bad[int];
  int free_list[2][$];
  alloc_ans_t alloc_q[$];
  longint alloc_last_due = 0;
  int alloc_count = 0;
  int released_chunks = 0;

  function automatic void bufmgr_reset();
    free_list[0].delete();
    free_list[1].delete();
    for (int c = 0; c < NUM_CHUNKS; c++) free_list[c%2].push_back(c);
    free_list[0].shuffle();
    free_list[1].shuffle();
    chunk_used.delete();
    chunk_held.delete();
    chunk_first.delete();
    chunk_linked.delete();
    chunk_next.delete();
    chunk_bad.delete();
    alloc_q.delete();
  endfunction

  function automatic int take_chunk(int chan);
    int c;
    c = free_list[chan].pop_front();
    chunk_used[c] = 1'b1;
    chunk_bad[c] = 1'b0;
    return c;
  endfunction

  always @(posedge clk) begin
    if (rst_n && alloc_req_valid && alloc_req_ready) begin
      alloc_ans_t a;
      longint due;
      due = cycle + 1 + ($urandom % alloc_lat_max);
      if (due <= alloc_last_due) due = alloc_last_due + 1;
      alloc_last_due = due;
      a.due = due;
      a.ok = 1'b1;
      a.chunk = 0;
      if (alloc_req.first) begin
        if (alloc_refuse_next > 0 || ($urandom % 100) < alloc_refuse_pct) begin
          if (alloc_refuse_next > 0) alloc_refuse_next--;
          a.ok = 1'b0;
          injected = 1'b1;
        end else begin
          a.chunk = take_chunk(free_list[0].size() >= free_list[1].size() ? 0 : 1);
          chunk_first[a.chunk] = 1'b1;
          chunk_linked[a.chunk] = 1'b0;
        end
      end else begin
        int p;
        p = int'(alloc_req.prev);
        if (!chunk_used.exists(p) || !chunk_used[p])
          fail($sformatf("allocation after free chunk %0d", p));
        a.chunk = take_chunk(1 - (p % 2));
        chunk_first[a.chunk] = 1'b0;
        chunk_linked[a.chunk] = 1'b1;
        chunk_next[p] = a.chunk;
      end
      alloc_count++;
      alloc_q.push_back(a);
    end
    alloc_ready_drive();
    if (alloc_q.size() > 0 && alloc_q[0].due <= cycle + 1) begin
      alloc_rsp_valid <= 1'b1;
      alloc_rsp <= '{ok: alloc_q[0].ok, chunk: CHUNK_W'(alloc_q[0].chunk)};
      void'(alloc_q.pop_front());
    end else begin
      alloc_rsp_valid <= 1'b0;
    end
  end

  task automatic alloc_ready_drive();
    alloc_req_ready <= ($urandom % 100) < alloc_ready_pct;
  endtask

  // Walk a chain of the model's links
  function automatic void chain_of(int head, int n, ref int chain[$]);
    int c;
    chain.delete();
    c = head;
    for (int i = 0; i < n; i++) begin
      chain.push_back(c);
      if (i < n - 1) begin
        if (!chunk_next.exists(c)) begin
          fail($sformatf("chain from %0d has no link after %0d", head, c));
          return;
        end
        c = chunk_next[c];
      end
    end
  endfunction

  // Releases free the chain
  always @(posedge clk) begin
    if (rst_n && rel_valid && rel_ready) begin
      int chain[$];
      if (!rel.direct) fail("release without direct");
      if (verbose) $display("[%0t] release head %0d chunks %0d", $time, rel.head, rel.nchunks);
      chain_of(int'(rel.head), int'(rel.nchunks), chain);
      foreach (chain[i]) begin
        int c;
        c = chain[i];
        if (!chunk_used.exists(c) || !chunk_used[c])
          fail($sformatf("release of free chunk %0d", c));
        else if (chunk_held.exists(c) && chunk_held[c])
          fail($sformatf("release of committed chunk %0d", c));
        else begin
          chunk_used[c] = 1'b0;
          chunk_next.delete(c);
          free_list[c%2].push_back(c);
          released_chunks++;
        end
      end
    end
    rel_ready <= ($urandom % 100) < rel_ready_pct;
  end

  // ---------------------------------------------------------------------------
  // Memory port model: one write stream per channel

  typedef struct {
    longint due;
    bit err;
    int hold_for;
  } wr_ans_t;

  logic [511:0] mem_data[int];
  wr_ans_t wr_q[2][$];
  longint wr_last_due[2] = '{0, 0};
  int wr_errors = 0;

  // Targeted write errors: the writes of one packet that fail, and the packet whose start
  // must come before the failed answer
  typedef struct {
    int id;
    int len;
    bit beat0;
    int next_id;
  } wr_target_t;

  localparam logic [63:0] TAIL_MAGIC = 64'hC3A5_5AC3_0FF0_7EE7;
  wr_target_t wr_targets[$];
  int wr_target_hits = 0;

  // Find a beat 0 by its IH length and the packet number at datagram byte 20, and a last data
  // beat that ends on a beat boundary by the magic and number in its last 12 bytes
  function automatic int wr_target_match(mzp_chunk_wr_t w);
    foreach (wr_targets[i]) begin
      if (wr_targets[i].beat0) begin
        if (w.beat == 2'd0 && w.strb[0] && int'(w.data[LEN_W-1:0]) == wr_targets[i].len &&
            int'(w.data[8*36+:32]) == wr_targets[i].id)
          return i;
      end else if (w.strb[63] && w.data[8*52+:64] == TAIL_MAGIC &&
                   int'(w.data[8*60+:32]) == wr_targets[i].id) begin
        return i;
      end
    end
    return -1;
  endfunction

  for (genvar c = 0; c < 2; c++) begin : g_mem
    always @(posedge clk) begin
      if (rst_n && chunk_wr_valid[c] && chunk_wr_ready[c]) begin
        wr_ans_t a;
        int key;
        longint due;
        key = int'(chunk_wr[c].chunk) * 4 + int'(chunk_wr[c].beat);
        if (int'(chunk_wr[c].chunk[0]) != c)
          fail($sformatf("chunk %0d written on channel %0d", chunk_wr[c].chunk, c));
        if (!chunk_used.exists(int'(chunk_wr[c].chunk)))
          fail($sformatf("write to never allocated chunk %0d", chunk_wr[c].chunk));
        a.err = (($urandom % 1000) < mem_err_pmil);
        a.hold_for = 0;
        begin
          int t;
          t = wr_target_match(chunk_wr[c]);
          if (t >= 0) begin
            a.err = 1'b1;
            a.hold_for = wr_targets[t].next_id;
            wr_target_hits++;
            if (verbose) $display("[%0t] failing write of packet %0d", $time, wr_targets[t].id);
            wr_targets.delete(t);
          end
        end
        if (a.err) begin
          chunk_bad[int'(chunk_wr[c].chunk)] = 1'b1;
          wr_errors++;
          injected = 1'b1;
        end else begin
          logic [511:0] d;
          d = mem_data.exists(key) ? mem_data[key] : '0;
          for (int b = 0; b < 64; b++)
          if (chunk_wr[c].strb[b]) d[8*b+:8] = chunk_wr[c].data[8*b+:8];
          mem_data[key] = d;
        end
        due = cycle + mem_lat_min + ($urandom % (mem_lat_max - mem_lat_min + 1));
        if (due <= wr_last_due[c]) due = wr_last_due[c] + 1;
        wr_last_due[c] = due;
        a.due = due;
        wr_q[c].push_back(a);
      end
      chunk_wr_ready[c] <= ($urandom % 100) < mem_ready_pct;
      // Hold a targeted answer until the next packet of its context has been under way a while
      if (wr_q[c].size() > 0 && wr_q[c][0].hold_for != 0) begin
        if (pkt_started(wr_q[c][0].hold_for, 20)) wr_q[c][0].hold_for = 0;
      end
      if (wr_q[c].size() > 0 && wr_q[c][0].due <= cycle + 1 && wr_q[c][0].hold_for == 0) begin
        wr_rsp_valid[c] <= 1'b1;
        wr_rsp[c] <= '{err: wr_q[c][0].err, chan: 1'(c)};
        void'(wr_q[c].pop_front());
      end else begin
        wr_rsp_valid[c] <= 1'b0;
      end
    end
  end

  function automatic byte mem_byte(int chain[$], int offset);
    int key;
    key = chain[offset/256] * 4 + (offset % 256) / 64;
    if (!mem_data.exists(key)) return 8'h00;
    return mem_data[key][8*(offset%64)+:8];
  endfunction

  // ---------------------------------------------------------------------------
  // Reference model: packets and their expected outcome

  typedef struct {
    int id;
    int kind;
    int ctx;
    byte data[$];
    logic [127:0] ih_in;
    int reason;
    int taken;
    longint t_first;
    bit done;
  } pkt_t;

  pkt_t pkts[int];
  int ctx_q[int][$];
  int exp_drops[NUM_R];
  longint exp_drop_bytes[NUM_R];
  int next_id = 1;
  int committed = 0;
  int missing = 0;
  int line_stalls = 0;
  int line_beats = 0;

  function automatic void new_pkt(int id, int kind, int ctx, byte d[$], logic [127:0] ih,
                                  int reason);
    pkts[id].id = id;
    pkts[id].kind = kind;
    pkts[id].ctx = ctx;
    pkts[id].data = d;
    pkts[id].ih_in = ih;
    pkts[id].reason = reason;
    pkts[id].taken = 0;
    pkts[id].t_first = 0;
    pkts[id].done = 1'b0;
  endfunction

  function automatic bit pkt_started(int id, int cycles);
    return pkts[id].t_first != 0 && cycle >= pkts[id].t_first + cycles;
  endfunction

  function automatic int ctx_key(int kind, int ctx);
    return kind * 4096 + ctx;
  endfunction

  // Expected outcome goes into the per-context order, or into the drop count
  function automatic void expect_pkt(int id);
    if (pkts[id].reason == R_OK) ctx_q[ctx_key(pkts[id].kind, pkts[id].ctx)].push_back(id);
    else begin
      exp_drops[pkts[id].reason]++;
      exp_drop_bytes[pkts[id].reason] += pkts[id].taken;
    end
  endfunction

  // IPv4 datagram with a valid header checksum and the packet number after the header
  function automatic void make_ipv4(ref byte d[$], input int total, input int id,
                                    input int ihl = 5);
    int sum;
    d.delete();
    for (int i = 0; i < total; i++) d.push_back(byte'($urandom));
    if (total < 4 * ihl) return;
    d[0]  = byte'(8'h40 | ihl);
    d[1]  = 8'h00;
    d[2]  = byte'(total >> 8);
    d[3]  = byte'(total);
    d[6]  = 8'h00;
    d[7]  = 8'h00;
    d[8]  = 8'd64;
    d[9]  = 8'd17;
    d[10] = 8'h00;
    d[11] = 8'h00;
    sum   = 0;
    for (int i = 0; i < 2 * ihl; i++) sum += {d[2*i], d[2*i+1]};
    while (sum > 16'hFFFF) sum = (sum & 16'hFFFF) + (sum >> 16);
    sum   = ~sum & 16'hFFFF;
    d[10] = byte'(sum >> 8);
    d[11] = byte'(sum);
    if (total >= 4 * ihl + 4) for (int i = 0; i < 4; i++) d[4*ihl+i] = byte'(id >> (8 * i));
  endfunction

  function automatic void make_ipv6(ref byte d[$], input int total, input int id);
    d.delete();
    for (int i = 0; i < total; i++) d.push_back(byte'($urandom));
    d[0] = 8'h60;
    d[1] = 8'h00;
    d[2] = 8'h00;
    d[3] = 8'h00;
    d[4] = byte'((total - 40) >> 8);
    d[5] = byte'(total - 40);
    d[6] = 8'd17;
    d[7] = 8'd64;
    if (total >= 44) for (int i = 0; i < 4; i++) d[40+i] = byte'(id >> (8 * i));
  endfunction

  function automatic int ones_sum(byte d[$], int n);
    int sum;
    sum = 0;
    for (int i = 0; i < n / 2; i++) sum += {d[2*i], d[2*i+1]};
    while (sum > 16'hFFFF) sum = (sum & 16'hFFFF) + (sum >> 16);
    return sum;
  endfunction

  // Checks in beat order, as the packet checks are specified
  function automatic int line_reason(byte d[$], int abort_beat, output int taken);
    int n, beats, ver, ihl, claimed, recv;
    n = d.size();
    beats = (n + 31) / 32;
    ver = (d[0] >> 4) & 15;
    ihl = d[0] & 15;
    claimed = (ver == 4 && n >= 4) ? {d[2], d[3]} : (ver == 6 && n >= 6) ? {d[4], d[5]} + 40 : 0;
    // A drop counts the bytes received up to the beat that dropped the packet
    taken = n;
    for (int k = 0; k < beats; k++) begin
      recv  = (32 * (k + 1) < n) ? 32 * (k + 1) : n;
      taken = recv;
      if (k == abort_beat) return R_ABORT;
      if (k == 0 && ((ver != 4 && ver != 6) || (ver == 4 && ihl < 5))) return R_HDR;
      // A datagram that ends inside its fixed header is truncated
      if (k == beats - 1 && ((ver == 4 && n < 20) || (ver == 6 && n < 40))) return R_TRUNC;
      if (recv > MAX_PKT_BYTES) return R_OVERLEN;
      if (recv > claimed) return R_MISMATCH;
      if (k == beats - 1 && recv < claimed) return R_TRUNC;
    end
    taken = n;
    if (ver == 4) begin
      if (4 * ihl > n) return R_HDR;
      if (ones_sum(d, 4 * ihl) != 16'hFFFF) return R_HDR;
    end
    return R_OK;
  endfunction

  function automatic int proc_reason(byte d[$], int claimed, int abort_group, output int taken);
    int n, groups, recv;
    n = d.size();
    groups = (n + 31) / 32;
    if (groups == 0) groups = 1;
    taken = n;
    for (int k = 0; k < groups; k++) begin
      recv  = (32 * (k + 1) < n) ? 32 * (k + 1) : n;
      taken = recv;
      if (k == abort_group) return R_ABORT;
      if (recv > MAX_PKT_BYTES) return R_OVERLEN;
      if (recv > claimed) return R_MISMATCH;
      if (k == groups - 1 && recv < claimed) return R_TRUNC;
    end
    return R_OK;
  endfunction

  function automatic int packet_number(byte d[$]);
    int off, id;
    off = ((d[0] >> 4) == 6) ? 40 : 4 * (d[0] & 15);
    id  = 0;
    for (int i = 0; i < 4; i++) id |= (int'(d[off+i]) & 255) << (8 * i);
    return id;
  endfunction

  // ---------------------------------------------------------------------------
  // Line driver: beats of the interfaces interleaved round robin

  typedef struct {
    logic [255:0] data;
    logic [31:0] keep;
    bit last;
    bit user;
    int id;
    bit first;
  } lbeat_t;

  lbeat_t line_q[NUM_IF][$];
  int line_rr = 0;
  int line_cur = -1;
  bit line_hold[NUM_IF];

  function automatic void line_send(int tid, byte d[$], int abort_beat, int id);
    int n = d.size();
    for (int k = 0; k * 32 < n; k++) begin
      lbeat_t b;
      b.data = '0;
      b.keep = '0;
      for (int i = 0; i < 32 && 32 * k + i < n; i++) begin
        b.data[8*i+:8] = d[32*k+i];
        b.keep[i] = 1'b1;
      end
      b.last = (32 * (k + 1) >= n);
      b.user = (k == abort_beat);
      b.id = id;
      b.first = (k == 0);
      line_q[tid].push_back(b);
    end
  endfunction

  // Queue one line packet and predict its outcome
  function automatic int line_packet(int tid, byte d[$], int abort_beat = -1, bit cut_tail = 0);
    int id, taken, reason;
    id = next_id++;
    reason = line_reason(d, abort_beat, taken);
    new_pkt(id, K_LINE, tid, d, '0, reason);
    pkts[id].taken = taken;
    // A cut packet sends its first beat alone
    if (cut_tail) begin
      pkts[id].reason = R_TIMEOUT;
      pkts[id].taken  = 32;
    end
    expect_pkt(id);
    if (cut_tail) begin
      byte part[$];
      for (int i = 0; i < 64; i++) part.push_back(d[i]);
      line_send(tid, part, -1, id);
      void'(line_q[tid].pop_back());
      line_q[tid][line_q[tid].size()-1].last = 1'b0;
    end else begin
      line_send(tid, d, abort_beat, id);
    end
    return id;
  endfunction

  always @(posedge clk) begin
    if (rst_n && line_rx_tvalid && !line_rx_tready) line_stalls++;
    if (rst_n && line_rx_tvalid && line_rx_tready) begin
      lbeat_t b;
      b = line_q[line_cur].pop_front();
      line_beats++;
      if (b.first) pkts[b.id].t_first = cycle;
      line_cur = -1;
    end
    if (!line_rx_tvalid || line_rx_tready) begin
      line_cur = -1;
      for (int i = 0; i < NUM_IF; i++) begin
        int t;
        t = (line_rr + i) % NUM_IF;
        if (line_cur < 0 && line_q[t].size() > 0 && !line_hold[t]) line_cur = t;
      end
      // Leave idle cycles when asked, which RAM maintenance needs to reach the context RAMs
      if (($urandom % 100) < line_idle_pct) line_cur = -1;
      if (line_cur >= 0) begin
        line_rr = (line_cur + 1) % NUM_IF;
        line_rx_tvalid <= 1'b1;
        line_rx_tdata <= line_q[line_cur][0].data;
        line_rx_tkeep <= line_q[line_cur][0].keep;
        line_rx_tlast <= line_q[line_cur][0].last;
        line_rx_tuser <= line_q[line_cur][0].user;
        line_rx_tid <= IF_W'(line_cur);
      end else begin
        line_rx_tvalid <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Processor driver

  typedef struct {
    logic [63:0] data;
    logic [7:0] keep;
    bit last;
    bit user;
    int id;
    bit first;
  } pbeat_t;

  pbeat_t proc_q[$];

  function automatic logic [127:0] random_ih(int len, int cmd, int cls);
    mzp_ih_t ih;
    ih = {$urandom, $urandom, $urandom, $urandom};
    ih.len = LEN_W'(len);
    ih.cmd = mzp_cmd_e'(cmd);
    ih.cls = CLASS_W'(cls);
    return ih;
  endfunction

  // Queue one processor packet, or only its first cut_beats beats with no last
  function automatic int proc_packet(byte d[$], int claimed, int abort_group = -1,
                                     int cut_beats = -1);
    int id, n, groups, taken, reason;
    byte all[$];
    logic [127:0] ih;
    id = next_id++;
    ih = random_ih(claimed, $urandom % 3, $urandom % 8);
    reason = proc_reason(d, claimed, abort_group, taken);
    new_pkt(id, K_PROC, 0, d, ih, reason);
    pkts[id].taken = taken;
    // A cut packet counts the datagram bytes of the beats sent, the IH's two beats left out
    if (cut_beats >= 0) begin
      pkts[id].reason = R_TIMEOUT;
      pkts[id].taken  = (cut_beats > 2) ? 8 * cut_beats - 16 : 0;
    end
    expect_pkt(id);
    for (int i = 0; i < 16; i++) all.push_back(ih[8*i+:8]);
    foreach (d[i]) all.push_back(d[i]);
    n = all.size();
    for (int k = 0; 8 * k < n; k++) begin
      pbeat_t b;
      int group;
      b.data = '0;
      b.keep = '0;
      for (int i = 0; i < 8 && 8 * k + i < n; i++) begin
        b.data[8*i+:8] = all[8*k+i];
        b.keep[i] = 1'b1;
      end
      b.last = (8 * (k + 1) >= n);
      group = (k < 2) ? 0 : (k - 2) / 4;
      b.user = (abort_group >= 0) && (group == abort_group) && (k == 0 || k == 2 + 4 * group);
      b.id = id;
      b.first = (k == 0);
      if (cut_beats >= 0 && k >= cut_beats) break;
      if (cut_beats >= 0 && k == cut_beats - 1) b.last = 1'b0;
      proc_q.push_back(b);
    end
    return id;
  endfunction

  always @(posedge clk) begin
    if (rst_n && proc_rx_tvalid && proc_rx_tready) begin
      pbeat_t b;
      b = proc_q.pop_front();
      if (b.first) pkts[b.id].t_first = cycle;
    end
    if (!proc_rx_tvalid || proc_rx_tready) begin
      if (proc_q.size() > (proc_rx_tvalid && proc_rx_tready ? 0 : 0)) begin
        proc_rx_tvalid <= 1'b1;
        proc_rx_tdata  <= proc_q[0].data;
        proc_rx_tkeep  <= proc_q[0].keep;
        proc_rx_tlast  <= proc_q[0].last;
        proc_rx_tuser  <= proc_q[0].user;
      end else begin
        proc_rx_tvalid <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Fabric: packer, receiver model and credit-limited driver

  typedef struct {
    mzp_cell_hdr_t hdr;
    logic [511:0] data;
    int start_id;
  } cell_t;

  typedef struct {
    int seq;
    bit open;
    bit has_start;
    int fill;
    cell_t open_cell;
    cell_t cells[$];
  } stream_t;

  stream_t streams[int];
  cell_t fab_q[$];
  cell_t ctrl_sent[$];
  int fab_credits = 0;
  int fab_cells_sent = 0;
  int credits_seen = 0;
  int ctrl_seen = 0;

  function automatic void stream_close(int s);
    if (!streams[s].open) return;
    streams[s].open_cell.hdr.seq = SEQ_W'(streams[s].seq);
    streams[s].seq++;
    streams[s].cells.push_back(streams[s].open_cell);
    streams[s].open = 1'b0;
  endfunction

  function automatic void stream_open(int s);
    streams[s].open_cell = '{hdr: '0, data: '0, start_id: 0};
    streams[s].open_cell.hdr.ctype = CELL_DATA;
    streams[s].open_cell.hdr.src = PORT_W'(s / 8);
    streams[s].open_cell.hdr.cls = CLASS_W'(s % 8);
    streams[s].open = 1'b1;
    streams[s].has_start = 1'b0;
    streams[s].fill = 0;
  endfunction

  // Pack one packet at the next 16-byte slot, one start per cell
  function automatic void stream_pack(int s, byte bytes[$], int id);
    if (!streams.exists(s)) begin
      streams[s].seq = 0;
      streams[s].open = 1'b0;
      streams[s].has_start = 1'b0;
      streams[s].fill = 0;
    end
    if (streams[s].open && (streams[s].has_start || streams[s].fill >= 64)) stream_close(s);
    if (!streams[s].open) stream_open(s);
    streams[s].open_cell.hdr.sop = 1'b1;
    streams[s].open_cell.hdr.sop_slot = 2'(streams[s].fill / 16);
    streams[s].open_cell.start_id = id;
    streams[s].has_start = 1'b1;
    foreach (bytes[i]) begin
      if (streams[s].fill == 64) begin
        stream_close(s);
        stream_open(s);
      end
      streams[s].open_cell.data[8*streams[s].fill+:8] = bytes[i];
      streams[s].fill++;
    end
    streams[s].fill = (streams[s].fill + 15) / 16 * 16;
  endfunction

  function automatic int fab_packet(int port, int cls, byte d[$]);
    int id, s;
    byte all[$];
    logic [127:0] ih;
    id = next_id++;
    s  = port * 8 + cls;
    ih = random_ih(d.size(), 1, cls);
    new_pkt(id, K_FAB, s, d, ih, R_OK);
    for (int i = 0; i < 16; i++) all.push_back(ih[8*i+:8]);
    foreach (d[i]) all.push_back(d[i]);
    stream_pack(s, all, id);
    return id;
  endfunction

  // Receiver rules applied to the cells as delivered
  typedef struct {
    int exp_seq;
    bit open;
    int rem;
    int id;
  } rx_t;
  rx_t rx[int];

  // A dropped packet counts the datagram bytes of the cells taken before the dropping one
  function automatic void rx_drop(int s, int reason);
    pkts[rx[s].id].reason = reason;
    pkts[rx[s].id].taken  = pkts[rx[s].id].data.size() - rx[s].rem;
    expect_pkt(rx[s].id);
    rx[s].open = 1'b0;
  endfunction

  function automatic void rx_model(cell_t c);
    int s, slot, len;
    bit gap;
    s = int'(c.hdr.src) * 8 + int'(c.hdr.cls);
    if (!rx.exists(s)) rx[s] = '{exp_seq: 0, open: 0, rem: 0, id: 0};
    gap = (int'(c.hdr.seq) != rx[s].exp_seq);
    rx[s].exp_seq = (int'(c.hdr.seq) + 1) % 256;
    if (rx[s].open && (gap || c.hdr.err)) rx_drop(s, R_FABRIC);
    if (rx[s].open) begin
      if (c.hdr.sop && (rx[s].rem > 64 || 16 * int'(c.hdr.sop_slot) < rx[s].rem)) begin
        rx_drop(s, R_FABRIC);
      end else if (rx[s].rem <= 64) begin
        pkts[rx[s].id].reason = R_OK;
        expect_pkt(rx[s].id);
        rx[s].open = 1'b0;
      end else begin
        rx[s].rem -= 64;
      end
    end
    if (c.hdr.sop) begin
      slot = int'(c.hdr.sop_slot);
      len = int'(c.data[128*slot+:LEN_W]);
      rx[s].id = c.start_id;
      if (c.hdr.err) begin
        pkts[c.start_id].reason = R_FABRIC;
        expect_pkt(c.start_id);
      end else if (len > MAX_PKT_BYTES) begin
        pkts[c.start_id].reason = R_OVERLEN;
        expect_pkt(c.start_id);
      end else if (16 + len <= 64 - 16 * slot) begin
        pkts[c.start_id].reason = R_OK;
        expect_pkt(c.start_id);
      end else begin
        rx[s].open = 1'b1;
        rx[s].rem  = 16 + len - (64 - 16 * slot);
      end
    end
  endfunction

  // Hand a cell to the driver and to the receiver model
  function automatic void fab_deliver(cell_t c);
    if (c.hdr.ctype == CELL_DATA) rx_model(c);
    fab_q.push_back(c);
  endfunction

  // Close every stream and deliver its cells
  function automatic void streams_deliver();
    foreach (streams[k]) begin
      stream_close(k);
      foreach (streams[k].cells[i]) fab_deliver(streams[k].cells[i]);
      streams[k].cells.delete();
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n && fab_rx_credit) begin
      fab_credits++;
      credits_seen++;
      if (fab_credits > FIFO_CELLS) fail("more receive credits than FIFO cells");
    end
    fab_rx_valid <= 1'b0;
    if (rst_n && fab_q.size() > 0 && (fab_credits > 0) && ($urandom % 100) < fab_send_pct) begin
      cell_t c;
      c = fab_q.pop_front();
      fab_credits--;
      fab_cells_sent++;
      fab_rx_valid <= 1'b1;
      fab_rx_hdr   <= c.hdr;
      fab_rx_data  <= c.data;
      if (c.hdr.ctype == CELL_CTRL) ctrl_sent.push_back(c);
      if (c.hdr.sop && c.start_id != 0 && pkts.exists(c.start_id))
        pkts[c.start_id].t_first = cycle + 1;
    end
    if (rst_n && ctrl_cell_valid) begin
      if (ctrl_sent.size() == 0) fail("control cell out of nowhere");
      else begin
        cell_t c;
        c = ctrl_sent.pop_front();
        if (c.hdr != ctrl_cell_hdr || c.data != ctrl_cell_data) fail("control cell changed");
        ctrl_seen++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Header record scoreboard

  always @(posedge clk) begin
    if (rst_n && hdr_rec_valid && hdr_rec_ready) check_record(hdr_rec);
    hdr_rec_ready <= ($urandom % 100) < rec_ready_pct;
  end

  function automatic void check_record(mzp_hdr_rec_t r);
    mzp_ih_t ih, exp_ih;
    byte d[$];
    int id, len, kind, ctx, key, nch;
    int chain[$];
    ih  = r.ih;
    len = int'(ih.len);
    for (int i = 0; i < 128 && i < len; i++) d.push_back(r.hdr[8*i+:8]);
    if (len < 24) begin
      fail($sformatf("committed packet of %0d bytes", len));
      return;
    end
    id = packet_number(d);
    if (!pkts.exists(id)) begin
      fail($sformatf("committed packet %0d unknown", id));
      return;
    end
    kind = pkts[id].kind;
    ctx  = pkts[id].ctx;
    key  = ctx_key(kind, ctx);
    if (pkts[id].done) fail($sformatf("packet %0d committed twice", id));
    pkts[id].done = 1'b1;
    if (pkts[id].reason != R_OK)
      fail($sformatf("packet %0d committed, expected drop reason %0d", id, pkts[id].reason));
    else begin
      // Packets of one context commit in order, and a skipped one was lost to a counted error
      while (ctx_q[key].size() > 0 && ctx_q[key][0] != id) begin
        void'(ctx_q[key].pop_front());
        missing++;
      end
      if (ctx_q[key].size() == 0) fail($sformatf("packet %0d committed out of order", id));
      else void'(ctx_q[key].pop_front());
    end
    committed++;
    if (verbose) $display("[%0t] commit packet %0d, %0d bytes", $time, id, len);

    // Internal header as the specification builds it
    exp_ih = (kind == K_LINE) ? '0 : mzp_ih_t'(pkts[id].ih_in);
    exp_ih.len = LEN_W'(pkts[id].data.size());
    exp_ih.src = (kind == K_LINE) ? SRC_LINE : (kind == K_FAB) ? SRC_FABRIC : SRC_PROC;
    if (kind == K_LINE) begin
      exp_ih.cmd   = CMD_INGRESS;
      exp_ih.in_if = IF_W'(ctx);
    end
    exp_ih.in_port   = (kind == K_FAB) ? PORT_W'(ctx / 8) : '0;
    exp_ih.timestamp = ih.timestamp;
    if (ih != exp_ih) fail($sformatf("packet %0d IH %h, expected %h", id, ih, exp_ih));
    if (((longint'(ih.timestamp) - pkts[id].t_first) & 24'hFFFFFF) > 1000) begin
      fail($sformatf(
           "packet %0d timestamp %0d, first beat at %0d", id, ih.timestamp, pkts[id].t_first));
    end

    // Header bytes, zero past the end
    for (int i = 0; i < 128; i++) begin
      byte e;
      e = (i < pkts[id].data.size()) ? pkts[id].data[i] : 8'h00;
      if (r.hdr[8*i+:8] != e) begin
        fail($sformatf("packet %0d header byte %0d is %h, expected %h", id, i, r.hdr[8*i+:8], e));
        break;
      end
    end

    // Chain and buffer contents
    nch = (16 + len + 255) / 256;
    if (int'(r.nchunks) != nch)
      fail($sformatf("packet %0d has %0d chunks, expected %0d", id, r.nchunks, nch));
    chain_of(int'(r.head), int'(r.nchunks), chain);
    if (chain.size() != int'(r.nchunks)) return;
    foreach (chain[i]) begin
      if (!chunk_used.exists(chain[i]) || !chunk_used[chain[i]])
        fail($sformatf("packet %0d uses free chunk %0d", id, chain[i]));
      if (chunk_bad.exists(chain[i]) && chunk_bad[chain[i]])
        fail($sformatf("packet %0d committed after a failed write", id));
      chunk_held[chain[i]] = 1'b1;
    end
    for (int i = 0; i < 16; i++) begin
      if (mem_byte(chain, i) != ih[8*i+:8]) begin
        fail($sformatf("packet %0d IH byte %0d in DRAM differs", id, i));
        break;
      end
    end
    for (int i = 0; i < len; i++) begin
      if (mem_byte(chain, 16 + i) != pkts[id].data[i]) begin
        fail($sformatf(
             "packet %0d byte %0d in DRAM is %h, expected %h",
             id,
             i,
             mem_byte(
                 chain, 16 + i
             ),
             pkts[id].data[i]
             ));
        break;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Register access

  task automatic csr_access(input logic [15:0] addr, input bit we, input logic [31:0] wdata,
                            output logic [31:0] rdata);
    @(posedge clk);
    csr_req <= '{valid: 1'b1, we: we, addr: addr, wdata: wdata};
    @(posedge clk);
    csr_req <= '0;
    for (int i = 0; i < 20; i++) begin
      @(posedge clk);
      if (csr_rsp.ack) begin
        rdata = csr_rsp.rdata;
        if (csr_rsp.err) fail($sformatf("register %h answered with an error", addr));
        if (we && (rdata != '0)) fail($sformatf("write of register %h answered with data", addr));
        return;
      end
    end
    fail($sformatf("register %h not answered", addr));
  endtask

  task automatic csr_write(input logic [15:0] addr, input logic [31:0] wdata);
    logic [31:0] unused;
    csr_access(addr, 1'b1, wdata, unused);
  endtask

  task automatic csr_read(input logic [15:0] addr, output logic [31:0] rdata);
    csr_access(addr, 1'b0, '0, rdata);
  endtask

  // ---------------------------------------------------------------------------
  // Sequencing

  task automatic start();
    bufmgr_reset();
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    ram_ctl.init_start <= 1'b1;
    @(posedge clk);
    ram_ctl.init_start <= 1'b0;
    wait (init_done);
    repeat (3) @(posedge clk);
    if (line_rx_tready || proc_rx_tready || fab_rx_credit) fail("ready or credit before run");
    run <= 1'b1;
    // Let the first-chunk pools fill
    repeat (40) @(posedge clk);
    $display("[%0t] initialized, running", $time);
  endtask

  function automatic bit traffic_left();
    for (int t = 0; t < NUM_IF; t++) if (line_q[t].size() > 0) return 1'b1;
    return (proc_q.size() > 0) || (fab_q.size() > 0);
  endfunction

  // Count only granted chunks in flight, because a refused pool keeps asking while idle
  function automatic bit alloc_granted_left();
    foreach (alloc_q[i]) if (alloc_q[i].ok) return 1'b1;
    return 1'b0;
  endfunction

  task automatic drain(int quiet = 300);
    int idle = 0;
    longint limit;
    limit = cycle + 400000;
    while ((traffic_left() || idle < quiet) && cycle < limit) begin
      @(posedge clk);
      if (traffic_left() || hdr_rec_valid || rel_valid || alloc_granted_left() ||
          wr_q[0].size() > 0 || wr_q[1].size() > 0 || chunk_wr_valid[0] || chunk_wr_valid[1])
        idle = 0;
      else idle++;
    end
    if (cycle >= limit) fail("traffic did not drain");
  endtask

  // Every chunk is committed, released, or waiting unlinked in a first-chunk pool
  function automatic void check_chunks();
    int spare = 0;
    int leaked = 0;
    foreach (chunk_used[c]) begin
      if (chunk_used[c] && !(chunk_held.exists(c) && chunk_held[c])) begin
        if (!chunk_first[c] || chunk_next.exists(c)) begin
          if (leak_ok) leaked++;
          else fail($sformatf("chunk %0d leaked", c));
        end else spare++;
      end
    end
    if (!leak_ok && spare > POOL_SLACK)
      fail($sformatf("%0d unlinked chunks left, more than the pools hold", spare));
    if (leak_ok && (spare + leaked > POOL_SLACK + state_uncorr_reads * MAX_CHAIN))
      fail($sformatf(
           "%0d chunks leaked after %0d unreadable state words", leaked, state_uncorr_reads));
    $display("[%0t] chunks: %0d allocated, %0d released, %0d in pools, %0d leaked", $time,
             alloc_count, released_chunks, spare, leaked);
  endfunction

  task automatic check_counters();
    logic [31:0] value;
    int got[NUM_R];
    int lost;
    lost = missing;
    foreach (ctx_q[k]) begin
      lost += ctx_q[k].size();
      foreach (ctx_q[k][i]) begin
        $display("[%0t] packet %0d of kind %0d context %0d, %0d bytes, never committed", $time,
                 ctx_q[k][i], pkts[ctx_q[k][i]].kind, pkts[ctx_q[k][i]].ctx,
                 pkts[ctx_q[k][i]].data.size());
      end
    end
    for (int r = 1; r < NUM_R; r++) got[r] = int'(stat_drop_packets[r]);
    if (stat_drop_packets[R_OK] != 0) fail("drops reported without a reason");
    if (stat_overflow_cells != 0)
      fail($sformatf("%0d receive overflows reported", stat_overflow_cells));
    for (int r = 1; r < NUM_R; r++) begin
      if (r == R_NOBUF || r == R_WRERR || (ecc_lossy && r == R_ECC)) continue;
      if (got[r] != exp_drops[r])
        fail($sformatf("drop counter %0d is %0d, expected %0d", r, got[r], exp_drops[r]));
      else if (stat_drop_bytes[r] != exp_drop_bytes[r])
        fail($sformatf(
             "drop counter %0d counted %0d bytes, expected %0d",
             r,
             stat_drop_bytes[r],
             exp_drop_bytes[r]
             ));
    end
    // An unreadable state word may also count a context that held no packet
    if (ecc_lossy && (got[R_ECC] < lost || got[R_ECC] > lost + state_uncorr_reads)) begin
      fail($sformatf(
           "%0d packets lost, %0d ECC drops counted after %0d unreadable state words",
           lost,
           got[R_ECC],
           state_uncorr_reads
           ));
    end
    // Targeted write errors are predicted, random ones are among the losses
    if (!ecc_lossy && got[R_NOBUF] + got[R_WRERR] != lost + exp_drops[R_WRERR]) begin
      fail($sformatf(
           "%0d packets lost, counters say %0d no-buffer, %0d write error and %0d ECC",
           lost + exp_drops[R_WRERR],
           got[R_NOBUF],
           got[R_WRERR],
           got[R_ECC]
           ));
    end
    if (got[R_ECC] < ecc_uncorr[RAM_RECORDS])
      fail($sformatf(
           "%0d commit records read with errors, only %0d ECC drops",
           ecc_uncorr[RAM_RECORDS],
           got[R_ECC]
           ));
    if (!injected && lost != 0) fail($sformatf("%0d packets lost without injected errors", lost));
    csr_read(REG_COMMITTED, value);
    if (int'(value) != committed)
      fail($sformatf("committed counter %0d, seen %0d", value, committed));
    $display("[%0t] committed %0d, lost to injected errors %0d, drops by reason %p, bytes %p",
             $time, committed, lost, exp_drops, exp_drop_bytes);
  endtask

  task automatic finish_test();
    drain();
    check_chunks();
    check_counters();
    if (fab_credits != FIFO_CELLS && credits_seen > 0)
      fail($sformatf("%0d receive credits back, expected %0d", fab_credits, FIFO_CELLS));
    if (ctrl_sent.size() != 0) fail("control cells not passed out");
    if (errors == 0) $display("PASS %s", test_name);
    else begin
      $display("FAIL %s: %0d errors", test_name, errors);
      $fatal(1, "test failed");
    end
    $finish;
  endtask

  // ---------------------------------------------------------------------------
  // Tests

  function automatic int rand_len(int lo, int hi);
    return lo + ($urandom % (hi - lo + 1));
  endfunction

  function automatic void line_good(int tid, int total, bit v6);
    byte d[$];
    if (v6) make_ipv6(d, total, next_id);
    else make_ipv4(d, total, next_id);
    void'(line_packet(tid, d));
  endfunction

  // All line contexts open at once, one packet stalls and times out
  task automatic test_ctx_all();
    int stuck;
    csr_write(REG_TIMEOUT, 32'(8 * NUM_IF + 2000));
    stuck = $urandom % NUM_IF;
    for (int t = 0; t < NUM_IF; t++) line_hold[t] = 1'b1;
    for (int t = 0; t < NUM_IF; t++) begin
      byte d[$];
      if (t == stuck) begin
        make_ipv4(d, 600, next_id);
        void'(line_packet(t, d, -1, 1'b1));
      end else begin
        line_good(t, rand_len(200, 1500), t % 3 == 0);
        line_good(t, rand_len(64, 300), t % 2 == 0);
      end
    end
    // Release every interface at once so the beats interleave
    for (int t = 0; t < NUM_IF; t++) line_hold[t] = 1'b0;
    $display("[%0t] %0d interfaces open, interface %0d will stall", $time, NUM_IF, stuck);
    drain(3 * (8 * NUM_IF + 2000));
  endtask

  // Every drop reason and the size sweep
  task automatic test_drops();
    int sizes[5] = '{64, 65, 129, 1500, 9216};
    byte d[$];
    int t;
    csr_write(REG_TIMEOUT, 32'(8 * NUM_IF + 2000));
    foreach (sizes[i]) begin
      line_good(i % NUM_IF, sizes[i], 1'b0);
      if (sizes[i] >= 100) line_good((i + 1) % NUM_IF, sizes[i], 1'b1);
    end
    line_good(2 % NUM_IF, 100, 1'b1);
    $display("[%0t] size sweep queued", $time);
    t = 3 % NUM_IF;
    make_ipv4(d, 9217, next_id);
    void'(line_packet(t, d));
    make_ipv4(d, 300, next_id);
    void'(line_packet(t, d, 2));
    make_ipv4(d, 40, next_id);
    void'(line_packet(t, d, 0));
    make_ipv4(d, 300, next_id);
    d = d[0:199];
    void'(line_packet(t, d));
    make_ipv4(d, 300, next_id);
    for (int i = 0; i < 40; i++) d.push_back(8'h55);
    void'(line_packet(t, d));
    make_ipv4(d, 120, next_id);
    d[0] = 8'h55;
    void'(line_packet(t, d));
    make_ipv4(d, 120, next_id);
    d[0] = 8'h44;
    void'(line_packet(t, d));
    make_ipv4(d, 120, next_id);
    d[10] = d[10] ^ 8'h01;
    void'(line_packet(t, d));
    make_ipv4(d, 200, next_id, 15);
    void'(line_packet(t, d));
    make_ipv4(d, 40, next_id);
    d[0] = 8'h4F;
    void'(line_packet(t, d));
    make_ipv6(d, 200, next_id);
    d = d[0:150];
    void'(line_packet(t, d));
    line_good(t, 500, 1'b0);
    $display("[%0t] line drop cases queued", $time);
    drain();

    // Stalled packet times out
    make_ipv4(d, 700, next_id);
    void'(line_packet((t + 1) % NUM_IF, d, -1, 1'b1));
    drain(3 * (8 * NUM_IF + 2000));
    line_good((t + 1) % NUM_IF, 300, 1'b0);

    // One refused first chunk and failed writes
    alloc_refuse_next = 1;
    mem_err_pmil = 20;
    for (int i = 0; i < 40; i++) line_good($urandom % NUM_IF, rand_len(64, 800), i % 2 == 1);
    drain();
    mem_err_pmil = 0;

    // Fabric and processor reasons
    fab_basic(1'b1);
    proc_basic(1'b1);
  endtask

  // Runts of every length below the fixed IP header, cut from good packets, among good traffic
  task automatic test_runts();
    byte good[$];
    byte d[$];
    int t;
    int trunc_before;
    int runts;
    csr_write(REG_TIMEOUT, 32'(8 * NUM_IF + 2000));
    trunc_before = exp_drops[R_TRUNC];
    runts = 0;

    // Send IPv4 runts of 1 to 19 bytes
    make_ipv4(good, 64, next_id);
    for (int n = 1; n < 20; n++) begin
      t = n % NUM_IF;
      d = good[0:n-1];
      void'(line_packet(t, d));
      runts++;
      line_good((t + 1) % NUM_IF, rand_len(64, 300), n % 2 == 1);
    end
    $display("[%0t] IPv4 runts of 1 to 19 bytes queued", $time);

    // Send a 10-byte IPv4 datagram whose total length agrees with its size
    d = good[0:9];
    d[2] = 8'h00;
    d[3] = 8'd10;
    void'(line_packet(0, d));
    runts++;

    // Send IPv6 runts of 1 to 39 bytes
    make_ipv6(good, 100, next_id);
    for (int n = 1; n < 40; n++) begin
      t = (3 * n) % NUM_IF;
      d = good[0:n-1];
      void'(line_packet(t, d));
      runts++;
      if (n % 4 == 0) line_good((t + 1) % NUM_IF, rand_len(64, 300), 1'b0);
    end
    $display("[%0t] IPv6 runts of 1 to 39 bytes queued", $time);

    // Check that the expected counts call every runt truncated
    if (exp_drops[R_TRUNC] - trunc_before != runts)
      fail($sformatf(
           "%0d of %0d runts expected as truncated", exp_drops[R_TRUNC] - trunc_before, runts));
    drain();
  endtask

  // Cells with packing, gaps, a restart that matches, err cells and credits
  task automatic fab_basic(bit faults);
    byte d [$];
    int  s;
    for (int p = 0; p < NUM_PORTS && p < 3; p++) begin
      for (int c = 0; c < 2; c++) begin
        for (int i = 0; i < 6; i++) begin
          int len = (i % 3 == 0) ? 65 : rand_len(40, 600);
          if (i % 2 == 0) make_ipv4(d, len, next_id);
          else make_ipv6(d, len < 44 ? 44 : len, next_id);
          void'(fab_packet(p, c * 3, d));
        end
      end
    end
    make_ipv4(d, 1500, next_id);
    void'(fab_packet(0, 0, d));
    make_ipv4(d, 9216, next_id);
    void'(fab_packet(1, 0, d));
    make_ipv4(d, 30, next_id);
    void'(fab_packet(0, 0, d));
    make_ipv4(d, 64, next_id);
    void'(fab_packet(0, 0, d));
    foreach (streams[k]) stream_close(k);

    // Deliver the streams interleaved, with faults on some cells
    begin
      int keys [$];
      int pos  [int];
      int left;
      foreach (streams[k]) begin
        keys.push_back(k);
        pos[k] = 0;
      end
      left = 0;
      foreach (streams[k]) left += streams[k].cells.size();
      while (left > 0) begin
        int k;
        cell_t c;
        k = keys[$urandom%keys.size()];
        if (pos[k] >= streams[k].cells.size()) continue;
        c = streams[k].cells[pos[k]];
        pos[k]++;
        left--;
        if (faults && k == keys[0] && pos[k] == 3) begin
          $display("[%0t] fabric: dropping cell %0d of stream %0d", $time, c.hdr.seq, k);
          continue;
        end
        if (faults && k == keys[1] && pos[k] == 2) c.hdr.err = 1'b1;
        if (($urandom % 10) == 0) begin
          cell_t ctl;
          ctl.hdr = '0;
          ctl.hdr.ctype = CELL_CTRL;
          ctl.hdr.src = PORT_W'($urandom % NUM_PORTS);
          ctl.data = {16{$urandom}};
          ctl.start_id = 0;
          fab_deliver(ctl);
        end
        fab_deliver(c);
      end
    end
    foreach (streams[k]) streams[k].cells.delete();
    drain();

    // A restarted stream whose first sequence number matches
    if (faults) begin
      s = (NUM_PORTS > 2) ? 2 * 8 + 1 : 1;
      while (!streams.exists(
          s
      ) || streams[s].seq < 250) begin
        make_ipv4(d, 200, next_id);
        void'(fab_packet(s / 8, s % 8, d));
      end
      make_ipv4(d, 2000, next_id);
      void'(fab_packet(s / 8, s % 8, d));
      stream_close(s);
      for (int i = 0; i < 256; i++) fab_deliver(streams[s].cells[i]);
      streams[s].cells.delete();
      streams[s].seq = 0;
      make_ipv4(d, 300, next_id);
      void'(fab_packet(s / 8, s % 8, d));
      make_ipv6(d, 200, next_id);
      void'(fab_packet(s / 8, s % 8, d));
      stream_close(s);
      foreach (streams[s].cells[i]) fab_deliver(streams[s].cells[i]);
      streams[s].cells.delete();
      $display("[%0t] fabric: stream %0d restarted at sequence 0", $time, s);
      drain();
    end
  endtask

  // Processor packets carry their own IH
  task automatic proc_basic(bit faults);
    byte d[$];
    for (int i = 0; i < 12; i++) begin
      int len = rand_len(40, 1000);
      make_ipv4(d, len, next_id);
      void'(proc_packet(d, len));
    end
    make_ipv6(d, 100, next_id);
    void'(proc_packet(d, 100));
    if (faults) begin
      make_ipv4(d, 300, next_id);
      void'(proc_packet(d, 300, 1));
      make_ipv4(d, 300, next_id);
      void'(proc_packet(d, 350));
      make_ipv4(d, 300, next_id);
      void'(proc_packet(d, 250));
      make_ipv4(d, 9300, next_id);
      void'(proc_packet(d, 9300));
      make_ipv4(d, 64, next_id);
      void'(proc_packet(d, 64));
    end
    drain();
  endtask

  // A processor packet stops mid-datagram and times out, then good packets follow
  task automatic test_proc_timeout();
    int proc_cut_beats[3] = '{21, 9, 6};
    byte d[$];
    int timeout = 2000;
    csr_write(REG_TIMEOUT, 32'(timeout));
    foreach (proc_cut_beats[i]) begin
      make_ipv4(d, 576, next_id);
      void'(proc_packet(d, 576, -1, proc_cut_beats[i]));
      $display("[%0t] processor packet cut after %0d beats", $time, proc_cut_beats[i]);
      drain(3 * timeout);
      for (int k = 0; k < 6; k++) begin
        int len = rand_len(40, 1000);
        make_ipv4(d, len, next_id);
        void'(proc_packet(d, len));
      end
      drain();
      $display("[%0t] six processor packets sent after the time-out", $time);
    end
  endtask

  // Processor packets cut before their first 32 datagram bytes are counted as time-outs
  task automatic test_proc_cut_short();
    int proc_cut_beats[4] = '{1, 2, 4, 5};
    byte d[$];
    int timeout = 2000;
    csr_write(REG_TIMEOUT, 32'(timeout));
    foreach (proc_cut_beats[i]) begin
      make_ipv4(d, 300, next_id);
      void'(proc_packet(d, 300, -1, proc_cut_beats[i]));
      $display("[%0t] processor packet cut after %0d beats", $time, proc_cut_beats[i]);
      drain(3 * timeout);
      for (int k = 0; k < 3; k++) begin
        int len = rand_len(40, 600);
        make_ipv4(d, len, next_id);
        void'(proc_packet(d, len));
      end
      drain();
      $display("[%0t] three processor packets sent after the time-out", $time);
    end
  endtask

  // Sustained cells from every stream with prompt models, in a mix of short and long packets
  // or in long packets only
  task automatic test_cell_rate(bit long_only);
    byte d[$];
    int sent_before, target;
    longint t0, t1;
    mem_lat_min   = 2;
    mem_lat_max   = 6;
    alloc_lat_max = 3;
    fab_send_pct  = 100;
    for (int i = 0; i < (long_only ? 200 : 600); i++) begin
      int sizes[4] = '{65, 129, 1500, 64};
      int long_sizes[4] = '{1500, 9216, 1024, 1500};
      make_ipv4(d, long_only ? long_sizes[i%4] : sizes[i%4], next_id);
      void'(fab_packet(i % NUM_PORTS, (i / NUM_PORTS) % 8, d));
    end
    foreach (streams[k]) stream_close(k);

    // Interleave the streams cell by cell
    begin
      int keys[$];
      int pos[int];
      int left = 0;
      foreach (streams[k]) begin
        keys.push_back(k);
        pos[k] = 0;
        left += streams[k].cells.size();
      end
      while (left > 0) begin
        foreach (keys[i]) begin
          int k = keys[i];
          if (pos[k] < streams[k].cells.size()) begin
            fab_deliver(streams[k].cells[pos[k]]);
            pos[k]++;
            left--;
          end
        end
      end
      foreach (streams[k]) streams[k].cells.delete();
    end

    // Measure once the first FIFO's worth of credits is spent
    target = fab_q.size() - 100;
    sent_before = fab_cells_sent;
    while (fab_cells_sent - sent_before < FIFO_CELLS) @(posedge clk);
    sent_before = fab_cells_sent;
    t0 = cycle;
    while (fab_cells_sent - sent_before < target && fab_q.size() > 0) @(posedge clk);
    t1 = cycle;
    $display("[%0t] %0d cells in %0d cycles", $time, fab_cells_sent - sent_before, t1 - t0);
    if (fab_cells_sent - sent_before < target) fail("cells ran out before the measurement ended");
    if ((t1 - t0) > (fab_cells_sent - sent_before) + 20) fail("cells not taken one per cycle");
    drain();
  endtask

  // Sustained line beats with prompt models
  task automatic test_line_rate();
    int beats_before, stalls_before;
    longint t0;
    mem_lat_min   = 2;
    mem_lat_max   = 6;
    alloc_lat_max = 3;
    for (int i = 0; i < 400; i++) begin
      int sizes[4] = '{65, 129, 1500, 64};
      line_good(i % NUM_IF, sizes[i%4], i % 5 == 0);
    end
    stalls_before = line_stalls;
    beats_before = line_beats;
    t0 = cycle;
    while (line_beats - beats_before < 4000 && traffic_left()) @(posedge clk);
    $display("[%0t] %0d beats in %0d cycles, %0d stalls", $time, line_beats - beats_before,
             cycle - t0, line_stalls - stalls_before);
    if (line_stalls != stalls_before)
      fail($sformatf("line input stalled %0d cycles", line_stalls - stalls_before));
    if (cycle - t0 > line_beats - beats_before + 20) fail("line beats not one per cycle");
    drain();
  endtask

  // Everything at once with slow and faulty models
  task automatic test_random();
    byte d[$];
    alloc_lat_max = 12;
    alloc_ready_pct = 80;
    mem_ready_pct = 70;
    mem_lat_max = 60;
    rel_ready_pct = 70;
    rec_ready_pct = 70;
    mem_err_pmil = 5;
    alloc_refuse_pct = 2;
    for (int i = 0; i < 300; i++) begin
      int len = rand_len(64, 2000);
      int choice = $urandom % 10;
      if (choice < 6) line_good($urandom % NUM_IF, len, choice == 0);
      else if (choice < 9) begin
        make_ipv4(d, len, next_id);
        void'(fab_packet($urandom % NUM_PORTS, $urandom % 8, d));
      end else begin
        make_ipv4(d, len, next_id);
        void'(proc_packet(d, len));
      end
    end
    streams_deliver();
    drain();
  endtask

  // ---------------------------------------------------------------------------
  // Claimed lengths near 2^16

  longint irq_drops = 0;

  always @(posedge clk) begin
    if (rst_n && irq_evt[IRQ_REASM_DROP]) irq_drops++;
  end

  // Rewrite the IPv4 total length and the header checksum to match
  function automatic void set_ipv4_len(ref byte d[$], input int claim);
    int sum;
    d[2]  = byte'(claim >> 8);
    d[3]  = byte'(claim);
    d[10] = 8'h00;
    d[11] = 8'h00;
    sum   = ~ones_sum(d, 4 * (d[0] & 15)) & 16'hFFFF;
    d[10] = byte'(sum >> 8);
    d[11] = byte'(sum);
  endfunction

  function automatic void set_ipv6_payload(ref byte d[$], input int payload);
    d[4] = byte'(payload >> 8);
    d[5] = byte'(payload);
  endfunction

  function automatic bit line_left();
    for (int t = 0; t < NUM_IF; t++) if (line_q[t].size() > 0) return 1'b1;
    return 1'b0;
  endfunction

  // Wait for the queued line beats to be taken, and give up on an input that stopped
  task automatic line_wait(string what, int limit);
    longint t0;
    int left;
    t0 = cycle;
    while (line_left() && cycle < t0 + limit) @(posedge clk);
    if (line_left()) begin
      left = 0;
      for (int t = 0; t < NUM_IF; t++) begin
        left += line_q[t].size();
        line_q[t].delete();
      end
      fail($sformatf(
           "%s: line input stopped for %0d cycles with %0d beats queued", what, limit, left));
    end
    repeat (50) @(posedge clk);
  endtask

  // Compare the drop counters with the model now
  task automatic check_drops_now(string what);
    for (int r = 1; r < NUM_R; r++) begin
      if (r == R_NOBUF || r == R_WRERR) continue;
      if (stat_drop_packets[r] != exp_drops[r] || stat_drop_bytes[r] != exp_drop_bytes[r])
        fail($sformatf(
             "%s: drop counter %0d is %0d packets of %0d bytes, expected %0d of %0d",
             what,
             r,
             stat_drop_packets[r],
             stat_drop_bytes[r],
             exp_drops[r],
             exp_drop_bytes[r]
             ));
    end
    $display("[%0t] %s: drops by reason %p", $time, what, exp_drops);
  endtask

  task automatic test_claim_wrap();
    byte d[$];
    int claim;
    int total_drops;
    csr_write(REG_TIMEOUT, 32'(8 * NUM_IF + 2000));

    // Send a 33-byte IPv6 runt that claims 65,569 bytes, in two beats
    make_ipv6(d, 33, next_id);
    set_ipv6_payload(d, 16'hFFF9);
    void'(line_packet(5 % NUM_IF, d));
    line_wait("IPv6 runt claiming 65,569 bytes", 2000);
    check_drops_now("IPv6 runt claiming 65,569 bytes");

    // Send a 600-byte IPv4 packet that claims 65,530 bytes, then a good one
    make_ipv4(d, 600, next_id);
    set_ipv4_len(d, 65530);
    void'(line_packet(1 % NUM_IF, d));
    line_wait("IPv4 packet claiming 65,530 bytes", 2000);
    line_good(2 % NUM_IF, 100, 1'b0);
    line_wait("good packet after the long claim", 2000);
    check_drops_now("IPv4 packet claiming 65,530 bytes");

    // Sweep IPv6 payload lengths of 65,497 to 65,535 over short packets
    for (int i = 0; i < 39; i++) begin
      make_ipv6(d, rand_len(41, 300), next_id);
      set_ipv6_payload(d, 65497 + i);
      void'(line_packet(i % NUM_IF, d));
      if (i % 4 == 0) line_good((i + 1) % NUM_IF, rand_len(64, 600), i % 8 == 0);
    end
    line_wait("IPv6 payload lengths of 65,497 to 65,535", 20000);
    $display("[%0t] IPv6 payload lengths of 65,497 to 65,535 sent", $time);

    // Sweep IPv4 total lengths of 65,520 to 65,535 over packets of two chunks and more
    for (int i = 0; i < 16; i++) begin
      make_ipv4(d, rand_len(260, 2000), next_id);
      set_ipv4_len(d, 65520 + i);
      void'(line_packet((3 * i) % NUM_IF, d));
      if (i % 4 == 0) line_good((3 * i + 1) % NUM_IF, rand_len(64, 600), 1'b1);
    end
    line_wait("IPv4 total lengths of 65,520 to 65,535", 20000);
    $display("[%0t] IPv4 total lengths of 65,520 to 65,535 sent", $time);

    // Send the largest claims of both versions, one over-length
    make_ipv6(d, 3000, next_id);
    set_ipv6_payload(d, 16'hFFFF);
    void'(line_packet(4 % NUM_IF, d));
    make_ipv4(d, 9300, next_id);
    set_ipv4_len(d, 16'hFFFF);
    void'(line_packet(6 % NUM_IF, d));
    line_good(7 % NUM_IF, 1500, 1'b0);
    line_wait("largest claims", 20000);
    check_drops_now("claims near 2^16");

    // Send a processor packet with the largest IH length
    claim = (1 << LEN_W) - 1;
    make_ipv4(d, 600, next_id);
    void'(proc_packet(d, claim));
    drain();
    check_drops_now("processor claim of the largest IH length");

    // Check one drop event for every drop, none of them in the same cycle
    total_drops = 0;
    for (int r = 1; r < NUM_R; r++) total_drops += exp_drops[r];
    if (irq_drops != total_drops)
      fail($sformatf("%0d drop events raised, expected %0d", irq_drops, total_drops));
  endtask

  // ---------------------------------------------------------------------------
  // First chunks refused while the buffer is full

  // Send line and fabric packets in pairs and processor packets, then wait for them all
  task automatic send_mixed(input int pairs, input int proc_count, output int sent);
    byte d[$];
    sent = 0;
    for (int i = 0; i < pairs; i++) begin
      line_good(i % NUM_IF, rand_len(64, 600), i % 3 == 0);
      make_ipv4(d, rand_len(64, 600), next_id);
      void'(fab_packet(i % NUM_PORTS, (i / NUM_PORTS) % 8, d));
      sent += 2;
    end
    for (int i = 0; i < proc_count; i++) begin
      int len = rand_len(64, 600);
      make_ipv4(d, len, next_id);
      void'(proc_packet(d, len));
      sent++;
    end
    streams_deliver();
    drain();
  endtask

  task automatic test_pool_refused();
    int sent;
    int stalls_before;
    longint nobuf_before;
    int committed_before;
    csr_write(REG_TIMEOUT, 32'(8 * NUM_IF + 2000));

    // Refuse every first chunk and start more packets than the pools hold
    alloc_refuse_pct = 100;
    stalls_before = line_stalls;
    send_mixed(24, 8, sent);
    $display("[%0t] buffer full: %0d of %0d packets dropped for no buffer, %0d line stalls", $time,
             stat_drop_packets[R_NOBUF], sent, line_stalls - stalls_before);
    if (stat_drop_packets[R_NOBUF] < sent - POOL_SLACK)
      fail($sformatf(
           "only %0d of %0d packets dropped for no buffer with every first chunk refused",
           stat_drop_packets[R_NOBUF],
           sent
           ));
    // Allow a start to wait for one refill already asked for, and no more
    if (line_stalls - stalls_before > alloc_lat_max + 8)
      fail($sformatf(
           "line input stalled %0d cycles with every first chunk refused",
           line_stalls - stalls_before
           ));

    // Grant first chunks again, then send packets on every path
    alloc_refuse_pct = 0;
    repeat (200) @(posedge clk);
    nobuf_before = stat_drop_packets[R_NOBUF];
    committed_before = committed;
    send_mixed(12, 4, sent);
    $display("[%0t] buffer with room: %0d of %0d packets committed", $time,
             committed - committed_before, sent);
    if (stat_drop_packets[R_NOBUF] != nobuf_before)
      fail($sformatf(
           "%0d packets dropped for no buffer after first chunks were granted again",
           stat_drop_packets[R_NOBUF] - nobuf_before
           ));
    if (committed - committed_before != sent)
      fail($sformatf(
           "%0d of %0d packets committed after first chunks were granted again",
           committed - committed_before,
           sent
           ));
  endtask

  // ---------------------------------------------------------------------------
  // SECDED error injection

  localparam int RAM_STATE_LINE = 0;
  localparam int RAM_STATE_FAB = 2;
  localparam int RAM_STATE_PROC = 5;
  int injections = 0;

  // Count the error reports of each RAM, a functional read each since scrub is off
  always @(posedge clk) begin
    if (rst_n) begin
      for (int r = 0; r < NUM_RAMS; r++) begin
        if (ram_err[r].valid && ram_err[r].uncorr) ecc_uncorr[r]++;
        else if (ram_err[r].valid) ecc_corr[r]++;
      end
    end
  end

  function automatic int ram_words(int r);
    case (r)
      0, 1: return NUM_IF;
      2, 3: return NUM_PORTS * 8;
      4: return FIFO_CELLS;
      5, 6: return 1;
      default: return int'(CFG.commit_depth);
    endcase
  endfunction

  // Flip one or two data bits of one word. A single flip always takes the same bit of a word,
  // so a word hit twice before it is rewritten goes back to good rather than to two errors.
  task automatic inject(int r, int addr, bit two);
    int bit0, bit1;
    bit0 = two ? $urandom % 16 : (r + addr) % 16;
    bit1 = (bit0 + 1 + ($urandom % 15)) % 16;
    ram_ctl.inj_valid <= 1'b1;
    ram_ctl.inj_ram   <= 8'(RAMID_REASM_BASE + r);
    ram_ctl.inj_addr  <= 24'(addr);
    ram_ctl.inj_bit0  <= 10'(bit0);
    ram_ctl.inj_bit1  <= 10'(bit1);
    ram_ctl.inj_two   <= two;
    @(posedge clk);
    ram_ctl.inj_valid <= 1'b0;
    injections++;
    if (verbose)
      $display(
          "[%0t] inject RAM %0d word %0d bits %0d/%0d two %0d", $time, r, addr, bit0, bit1, two
      );
  endtask

  // Mixed traffic on all three inputs with prompt, error-free models
  task automatic ecc_traffic(int count);
    byte d[$];
    mem_lat_max   = 40;
    line_idle_pct = 40;
    fab_send_pct  = 30;
    mem_ready_pct = 60;
    for (int i = 0; i < count; i++) begin
      int len = rand_len(64, 1500);
      int choice = $urandom % 10;
      if (choice < 6) line_good($urandom % NUM_IF, len, choice == 0);
      else if (choice < 9) begin
        make_ipv4(d, len, next_id);
        void'(fab_packet($urandom % NUM_PORTS, $urandom % 8, d));
      end else begin
        make_ipv4(d, len, next_id);
        void'(proc_packet(d, len));
      end
    end
    streams_deliver();
  endtask

  // Inject into every RAM in turn while traffic flows. Every other injection into the records
  // and the cell payloads aims at the newest entry, which is read soon after.
  task automatic ecc_inject_under_traffic(bit two);
    int r = 0;
    bit aim = 1'b0;
    while (traffic_left()) begin
      int addr;
      repeat (4 + ($urandom % 8)) @(posedge clk);
      addr = $urandom % ram_words(r);
      if (r == RAM_RECORDS) begin
        if (aim) addr = int'(dut.u_commit.cq_wr[$clog2(CFG.commit_depth)-1:0]) - 1;
        aim = !aim;
      end
      if (r == RAM_CELLS && aim) addr = int'(dut.u_fab.u_cellq.wr_ptr[$clog2(FIFO_CELLS)-1:0]) - 1;
      if (addr < 0) addr += ram_words(r);
      inject(r, addr, two);
      r = (r + 1) % NUM_RAMS;
    end
  endtask

  // Inject into the processor context between its packets. Each beat rewrites the context word
  // two cycles after reading it, so a flip only shows while the input pauses.
  task automatic ecc_proc_pauses(int count);
    byte d[$];
    for (int i = 0; i < count; i++) begin
      inject(RAM_STATE_PROC, 0, 1'b0);
      repeat (20) @(posedge clk);
      make_ipv4(d, rand_len(40, 200), next_id);
      void'(proc_packet(d, d.size()));
      while (proc_q.size() > 0) @(posedge clk);
      repeat (20) @(posedge clk);
    end
  endtask

  // Single-bit errors are corrected and change nothing
  task automatic test_ecc_corr();
    ecc_traffic(300);
    ecc_inject_under_traffic(1'b0);
    ecc_proc_pauses(4);
    drain();
    $display("[%0t] %0d single-bit injections, corrected reads per RAM %p", $time, injections,
             ecc_corr);
    foreach (ecc_uncorr[r])
      if (ecc_uncorr[r] != 0) fail($sformatf("RAM %0d reported an uncorrectable error", r));
    // Cell payloads are read a few cycles after they are written, so few injections land there
    foreach (ecc_corr[r])
      if (ecc_corr[r] == 0 && r != RAM_CELLS)
        fail($sformatf("no corrected read in RAM %0d, the injections missed", r));
  endtask

  // Double-bit errors drop the packets that read them, each counted once
  task automatic test_ecc_uncorr();
    int reads;
    ecc_lossy = 1'b1;
    injected  = 1'b1;
    ecc_traffic(300);
    ecc_inject_under_traffic(1'b1);
    drain();
    state_uncorr_reads = ecc_uncorr[RAM_STATE_LINE] + ecc_uncorr[RAM_STATE_FAB] +
        ecc_uncorr[RAM_STATE_PROC];
    leak_ok = (state_uncorr_reads > 0);
    reads = 0;
    foreach (ecc_uncorr[r]) reads += ecc_uncorr[r];
    $display("[%0t] %0d double-bit injections, uncorrectable reads per RAM %p", $time, injections,
             ecc_uncorr);
    if (ecc_uncorr[RAM_RECORDS] == 0) fail("no commit record was read with an error");
    if (reads == 0) fail("no uncorrectable read, the injections missed");
  endtask

  // An unreadable fabric context word drops the open packet under reason 10 and leaks its chain
  task automatic test_ecc_state();
    byte d[$];
    int id;
    int s;
    int key;
    s = 1;
    make_ipv4(d, 1000, next_id);
    id = fab_packet(s / 8, s % 8, d);
    stream_close(s);

    // Open the packet with its first cells
    for (int i = 0; i < 4; i++) fab_deliver(streams[s].cells[i]);
    while (fab_q.size() > 0) @(posedge clk);
    repeat (50) @(posedge clk);

    // Spoil the context word, and let the flip land before the next cell rewrites it
    injected = 1'b1;
    leak_ok = 1'b1;
    state_uncorr_reads = 1;
    inject(RAM_STATE_FAB, s, 1'b1);
    repeat (10) @(posedge clk);

    // Send the rest and expect one ECC drop in place of the packet
    for (int i = 4; i < streams[s].cells.size(); i++) fab_deliver(streams[s].cells[i]);
    streams[s].cells.delete();
    key = ctx_key(K_FAB, s);
    if (ctx_q[key].size() != 1 || ctx_q[key][0] != id) fail("receiver model lost the packet");
    else void'(ctx_q[key].pop_front());
    pkts[id].reason = R_ECC;
    expect_pkt(id);
    drain();
    // The next two cells of the stream may read the word again before its rewrite lands
    if (ecc_uncorr[RAM_STATE_FAB] < 1 || ecc_uncorr[RAM_STATE_FAB] > 3)
      fail($sformatf("%0d unreadable fabric state reads, expected 1 to 3", ecc_uncorr[RAM_STATE_FAB]
           ));
  endtask

  // Corrected reads of one single-bit flip at rest, with scrub running. Every memory of the
  // identifier reports when scrub reads its copy of the word, and the time-out shadow words of
  // identifiers 1 and 3 also once per scan visit until scrub has written them back.
  localparam int SCRUB_PERIOD = 4;

  function automatic int rest_bound(int r);
    int round, busy, depth, reads, visits;
    round = NUM_IF + NUM_PORTS * 8 + 1;
    case (r)
      1: begin
        busy  = NUM_IF;
        depth = NUM_IF;
      end
      3: begin
        busy  = NUM_PORTS * 8;
        depth = NUM_PORTS * 8;
      end
      6: return 13;
      default: return 1;
    endcase
    // Scrub reads the shadow only in the part of the round that the scan leaves free
    reads = (round - busy) / SCRUB_PERIOD;
    if (reads < 1) reads = 1;
    visits = (depth + reads - 1) / reads + 1;
    return ((r == 1) ? 12 : 13) + visits + 1;
  endfunction

  task automatic test_ecc_rest();
    int prior[NUM_RAMS];
    ecc_traffic(150);
    drain();
    fork
      begin
        while (1) begin
          ram_ctl.scrub_tick <= 1'b1;
          @(posedge clk);
          ram_ctl.scrub_tick <= 1'b0;
          repeat (SCRUB_PERIOD - 1) @(posedge clk);
        end
      end
    join_none
    for (int round = 0; round < 6; round++) begin
      for (int r = 0; r < NUM_RAMS; r++) begin
        int addr;
        int got;
        int most;
        most  = rest_bound(r);
        addr  = $urandom % ((ram_words(r) < 16) ? ram_words(r) : 16);
        prior = ecc_corr;
        inject(r, addr, 1'b0);
        repeat (4000) @(posedge clk);
        got = ecc_corr[r] - prior[r];
        $display("[%0t] RAM %0d word %0d: %0d corrected reads at rest, at most %0d allowed", $time,
                 r, addr, got, most);
        if (got < 1 || got > most)
          fail($sformatf(
               "RAM %0d word %0d counted %0d corrected reads, expected 1 to %0d", r, addr, got, most
               ));
        // Check that scrub has written the word back
        prior = ecc_corr;
        repeat (2000) @(posedge clk);
        if (ecc_corr[r] != prior[r])
          fail($sformatf("RAM %0d word %0d still counted after scrub", r, addr));
      end
    end
    disable fork;
    ram_ctl.scrub_tick <= 1'b0;
    foreach (ecc_uncorr[r])
      if (ecc_uncorr[r] != 0) fail($sformatf("RAM %0d reported an uncorrectable error", r));
  endtask

  // A packet's failed write answered after its context has started the next packet is charged
  // to that packet alone, for the last data write and for beat 0, on the line and the fabric
  function automatic void expect_wrerr(int id);
    int key;
    key = ctx_key(pkts[id].kind, pkts[id].ctx);
    for (int i = 0; i < ctx_q[key].size(); i++) begin
      if (ctx_q[key][i] == id) begin
        ctx_q[key].delete(i);
        break;
      end
    end
    pkts[id].reason = R_WRERR;
    pkts[id].taken  = pkts[id].data.size();
    exp_drops[R_WRERR]++;
    exp_drop_bytes[R_WRERR] += pkts[id].taken;
  endfunction

  task automatic test_wrerr_next();
    byte d[$];
    int first, second;
    int targets;
    mem_ready_pct = 40;
    mem_lat_min = 10;
    mem_lat_max = 30;
    injected = 1'b1;
    targets = 0;
    for (int round = 0; round < 8; round++) begin
      bit fabric;
      bit beat0;
      int t, s;
      fabric = round[1];
      beat0 = round[0];
      t = (5 * round + 1) % NUM_IF;
      s = (round % NUM_PORTS) * 8 + (round % 8);

      // The first packet ends on a DRAM beat boundary, with the magic in its last bytes
      make_ipv4(d, 304 + 64 * (round % 4), next_id);
      for (int i = 0; i < 8; i++) d[d.size()-12+i] = TAIL_MAGIC[8*i+:8];
      for (int i = 0; i < 4; i++) d[d.size()-4+i] = byte'(next_id >> (8 * i));
      if (fabric) first = fab_packet(s / 8, s % 8, d);
      else first = line_packet(t, d);
      make_ipv4(d, rand_len(200, 700), next_id);
      if (fabric) second = fab_packet(s / 8, s % 8, d);
      else second = line_packet(t, d);
      wr_targets.push_back('{id: first, len: pkts[first].data.size(), beat0: beat0,
                           next_id: second});
      targets++;
      if (!fabric) expect_wrerr(first);

      // Other traffic beside them
      for (int i = 0; i < 6; i++) line_good((t + 1 + i) % NUM_IF, rand_len(64, 600), i % 2 == 1);
      if (fabric) begin
        streams_deliver();
        expect_wrerr(first);
      end
      $display("[%0t] %s packet %0d fails its %s, packet %0d follows on the same context", $time,
               fabric ? "fabric" : "line", first, beat0 ? "beat 0" : "last data write", second);
      drain();
      if (wr_targets.size() != 0) fail($sformatf("write of packet %0d never seen", first));
      wr_targets.delete();
      if (!pkts[second].done)
        fail($sformatf("packet %0d after the failed one not committed", second));
    end
    if (wr_target_hits != targets)
      fail($sformatf("%0d targeted write errors of %0d", wr_target_hits, targets));
    if (stat_drop_packets[R_WRERR] != longint'(exp_drops[R_WRERR]))
      fail($sformatf(
           "%0d write-error drops, expected %0d", stat_drop_packets[R_WRERR], exp_drops[R_WRERR]));
    if (stat_drop_bytes[R_WRERR] != exp_drop_bytes[R_WRERR])
      fail($sformatf(
           "write-error drops counted %0d bytes, expected %0d",
           stat_drop_bytes[R_WRERR],
           exp_drop_bytes[R_WRERR]
           ));
  endtask

  // Every record read with an error is one ECC drop
  always @(posedge clk) begin
    if (rst_n && ram_err[RAM_RECORDS].valid && ram_err[RAM_RECORDS].uncorr && verbose)
      $display("[%0t] commit record %0d unreadable", $time, ram_err[RAM_RECORDS].addr);
  end

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    verbose = $test$plusargs("verbose");
    $display("[%0t] test %s, %0d interfaces, %0d fabric ports", $time, test_name, NUM_IF,
             NUM_PORTS);
    start();
    case (test_name)
      "ctx_all": test_ctx_all();
      "drops": test_drops();
      "runts": test_runts();
      "fabric": fab_basic(1'b1);
      "proc": proc_basic(1'b1);
      "proc_timeout": test_proc_timeout();
      "line_rate": test_line_rate();
      "proc_cut_short": test_proc_cut_short();
      "cell_rate": test_cell_rate(1'b0);
      "cell_rate_long": test_cell_rate(1'b1);
      "random": test_random();
      "ecc_corr": test_ecc_corr();
      "ecc_uncorr": test_ecc_uncorr();
      "ecc_state": test_ecc_state();
      "wrerr_next": test_wrerr_next();
      "ecc_rest": test_ecc_rest();
      "claim_wrap": test_claim_wrap();
      "pool_refused": test_pool_refused();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    finish_test();
  end

  initial begin
    #200ms;
    $display("FAIL %s: simulation time limit", test_name);
    $fatal(1, "time limit");
  end

endmodule
