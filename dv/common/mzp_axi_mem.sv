// AXI4 DRAM channel model
//
// One object models one DRAM channel behind an mzp_axi_if. It takes write
// and read bursts of 64-byte beats and answers them with random latency and
// backpressure. Reads of different IDs return out of order and may
// interleave beat by beat. Reads of one ID, and all write responses, keep
// their order.
//
//   import mzp_axi_mem_pkg::*;   compile mzp_axi_if.sv first
//   mem = new(vif, "mem0");      create on a virtual mzp_axi_if
//   mem.run();                   start the model (returns at once)
//   mem.rd_latency_min/max       cycles from AR to first eligible beat (20, 60)
//   mem.wr_latency_min/max       cycles from last W beat to B (1, 8)
//   mem.ar_ready_pct, aw_ready_pct, w_ready_pct, r_gap_pct
//                                ready probabilities and chance of an idle R cycle
//   mem.r_switch_pct             chance of moving to another burst after each
//                                read beat (100: beats of all bursts interleave)
//   mem.add_error_range(lo, hi, on_read, on_write)
//                                answer SLVERR for bursts touching [lo, hi]
//   mem.rd_error_pct, wr_error_pct
//                                answer SLVERR at random; every such burst is
//                                recorded in rd_error_log and wr_error_log
//   mem.write_beat(addr, data, strb), mem.read_beat(addr)
//                                backdoor access to the 64-byte beat at addr
//   mem.write_byte(addr, value), mem.read_byte(addr)
//                                backdoor access to one byte
//   mem.rd_beats, wr_beats, rd_errors, wr_errors, max_rd_outstanding
//                                counts since construction, clear them as needed
//
// A write that is answered with SLVERR leaves memory unchanged. A read that
// is answered with SLVERR returns the stored data. Unwritten memory reads as
// zero. While rst_n is low the model drops every burst in flight and drives
// its outputs idle; memory contents survive the reset. The model samples the
// master at the falling edge and drives one time unit after the rising edge.

package mzp_axi_mem_pkg;

  import mzp_pkg::*;

  localparam int unsigned BEAT_SHIFT = 6;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  typedef logic [MEM_DATA_W-1:0] beat_t;
  typedef logic [MEM_STRB_W-1:0] strb_t;

  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
    bit on_read;
    bit on_write;
  } err_range_t;

  typedef struct {
    logic [MEM_ID_W-1:0] id;
    longint unsigned addr;
    int unsigned beats;
    int unsigned sent;
    longint unsigned due;
    bit err;
  } rd_burst_t;

  typedef struct {
    logic [MEM_ID_W-1:0] id;
    longint unsigned addr;
    int unsigned beats;
  } aw_t;

  typedef struct {
    beat_t data;
    strb_t strb;
    bit last;
  } w_t;

  typedef struct {
    logic [MEM_ID_W-1:0] id;
    longint unsigned due;
    bit err;
  } b_t;

  class mzp_axi_mem;
    virtual mzp_axi_if vif;
    string name;

    // Settings
    int unsigned rd_latency_min = 20;
    int unsigned rd_latency_max = 60;
    int unsigned wr_latency_min = 1;
    int unsigned wr_latency_max = 8;
    int unsigned ar_ready_pct = 80;
    int unsigned aw_ready_pct = 80;
    int unsigned w_ready_pct = 80;
    int unsigned r_gap_pct = 5;
    int unsigned r_switch_pct = 100;
    int unsigned rd_error_pct = 0;
    int unsigned wr_error_pct = 0;
    err_range_t error_ranges[$];

    // Statistics and logs
    longint unsigned cycle;
    int unsigned rd_bursts;
    int unsigned rd_beats;
    int unsigned wr_beats;
    int unsigned rd_errors;
    int unsigned wr_errors;
    int unsigned max_rd_outstanding;
    longint unsigned rd_error_log[$];
    longint unsigned wr_error_log[$];

    // Master outputs taken at the falling edge before each rising edge
    logic seen_arvalid;
    logic [MEM_ID_W-1:0] seen_arid;
    logic [MEM_ADDR_W-1:0] seen_araddr;
    logic [7:0] seen_arlen;
    logic seen_awvalid;
    logic [MEM_ID_W-1:0] seen_awid;
    logic [MEM_ADDR_W-1:0] seen_awaddr;
    logic [7:0] seen_awlen;
    logic seen_wvalid;
    beat_t seen_wdata;
    strb_t seen_wstrb;
    logic seen_wlast;
    logic seen_bready;
    logic seen_rready;
    logic seen_arready;
    logic seen_awready;
    logic seen_wready;

    // State
    beat_t mem[longint unsigned];
    rd_burst_t reads[$];
    aw_t aw_queue[$];
    w_t w_queue[$];
    b_t b_queue[$];
    bit r_active;
    int r_index;
    int r_keep;
    bit b_active;

    function new(virtual mzp_axi_if vif, string name);
      this.vif  = vif;
      this.name = name;
    endfunction

    // Backdoor
    function void write_beat(longint unsigned addr, beat_t data, strb_t strb);
      longint unsigned key;
      beat_t old;
      key = addr >> BEAT_SHIFT;
      old = mem.exists(key) ? mem[key] : '0;
      for (int i = 0; i < MEM_STRB_W; i++) begin
        if (strb[i]) old[8*i+:8] = data[8*i+:8];
      end
      mem[key] = old;
    endfunction

    function beat_t read_beat(longint unsigned addr);
      longint unsigned key;
      key = addr >> BEAT_SHIFT;
      return mem.exists(key) ? mem[key] : '0;
    endfunction

    function void write_byte(longint unsigned addr, byte unsigned value);
      beat_t data;
      strb_t strb;
      data = '0;
      strb = '0;
      data[8*(addr%MEM_STRB_W)+:8] = value;
      strb[addr%MEM_STRB_W] = 1'b1;
      write_beat(addr, data, strb);
    endfunction

    function byte unsigned read_byte(longint unsigned addr);
      beat_t data;
      data = read_beat(addr);
      return data[8*(addr%MEM_STRB_W)+:8];
    endfunction

    function void add_error_range(longint unsigned lo, longint unsigned hi, bit on_read,
                                  bit on_write);
      err_range_t range;
      range.lo = lo;
      range.hi = hi;
      range.on_read = on_read;
      range.on_write = on_write;
      error_ranges.push_back(range);
    endfunction

    function bit in_error_range(longint unsigned addr, int unsigned beats, bit is_read);
      longint unsigned last;
      last = addr + longint'(beats) * MEM_STRB_W - 1;
      foreach (error_ranges[i]) begin
        if ((is_read ? error_ranges[i].on_read : error_ranges[i].on_write) &&
            addr <= error_ranges[i].hi && last >= error_ranges[i].lo)
          return 1'b1;
      end
      return 1'b0;
    endfunction

    function int unsigned pick_latency(int unsigned lo, int unsigned hi);
      return $urandom_range(hi, lo);
    endfunction

    // Drop everything in flight
    function void flush();
      reads.delete();
      aw_queue.delete();
      w_queue.delete();
      b_queue.delete();
      r_active = 1'b0;
      r_keep   = -1;
      b_active = 1'b0;
    endfunction

    task run();
      fork
        main_loop();
      join_none
    endtask

    task automatic main_loop();
      flush();
      drive_idle();
      forever begin
        @(negedge vif.clk);
        snapshot();
        @(posedge vif.clk);
        #1;
        cycle++;
        if (!vif.rst_n) begin
          flush();
          drive_idle();
        end else begin
          sample ();
          complete_writes();
          drive();
        end
      end
    endtask

    function void drive_idle();
      vif.awready <= 1'b0;
      vif.wready  <= 1'b0;
      vif.arready <= 1'b0;
      vif.bvalid  <= 1'b0;
      vif.bid     <= '0;
      vif.bresp   <= RESP_OKAY;
      vif.rvalid  <= 1'b0;
      vif.rid     <= '0;
      vif.rdata   <= '0;
      vif.rresp   <= RESP_OKAY;
      vif.rlast   <= 1'b0;
    endfunction

    function void snapshot();
      seen_arvalid = vif.arvalid;
      seen_arid = vif.arid;
      seen_araddr = vif.araddr;
      seen_arlen = vif.arlen;
      seen_awvalid = vif.awvalid;
      seen_awid = vif.awid;
      seen_awaddr = vif.awaddr;
      seen_awlen = vif.awlen;
      seen_wvalid = vif.wvalid;
      seen_wdata = vif.wdata;
      seen_wstrb = vif.wstrb;
      seen_wlast = vif.wlast;
      seen_bready = vif.bready;
      seen_rready = vif.rready;
      seen_arready = vif.arready;
      seen_awready = vif.awready;
      seen_wready = vif.wready;
    endfunction

    // Take the handshakes of the edge just passed
    function void sample ();
      if (seen_arvalid && seen_arready) begin
        rd_burst_t burst;
        burst.id = seen_arid;
        burst.addr = longint'(seen_araddr);
        burst.beats = int'(seen_arlen) + 1;
        burst.sent = 0;
        burst.due = cycle + pick_latency(rd_latency_min, rd_latency_max);
        burst.err = in_error_range(burst.addr, burst.beats, 1'b1) ||
            ($urandom_range(99, 0) < rd_error_pct);
        if (burst.err) rd_error_log.push_back(burst.addr);
        reads.push_back(burst);
        rd_bursts++;
        if (reads.size() > max_rd_outstanding) max_rd_outstanding = reads.size();
      end
      if (seen_awvalid && seen_awready) begin
        aw_t aw;
        aw.id = seen_awid;
        aw.addr = longint'(seen_awaddr);
        aw.beats = int'(seen_awlen) + 1;
        aw_queue.push_back(aw);
      end
      if (seen_wvalid && seen_wready) begin
        w_t w;
        w.data = seen_wdata;
        w.strb = seen_wstrb;
        w.last = seen_wlast;
        w_queue.push_back(w);
        wr_beats++;
      end
      if (b_active && seen_bready) begin
        b_queue.pop_front();
        b_active = 1'b0;
      end
      if (r_active && seen_rready) begin
        reads[r_index].sent++;
        rd_beats++;
        if (reads[r_index].err) rd_errors++;
        r_keep = -1;
        if (reads[r_index].sent == reads[r_index].beats) begin
          reads.delete(r_index);
        end else if ($urandom_range(99, 0) >= r_switch_pct) begin
          r_keep = r_index;
        end
        r_active = 1'b0;
      end
    endfunction

    // Apply whole bursts once all their beats are in
    function void complete_writes();
      while (aw_queue.size() > 0 && w_queue.size() >= aw_queue[0].beats) begin
        aw_t aw;
        b_t  b;
        aw = aw_queue.pop_front();
        b.id = aw.id;
        b.err = in_error_range(aw.addr, aw.beats, 1'b0) || ($urandom_range(99, 0) < wr_error_pct);
        b.due = cycle + pick_latency(wr_latency_min, wr_latency_max);
        if (b.err) begin
          wr_errors++;
          wr_error_log.push_back(aw.addr);
        end
        for (int i = 0; i < aw.beats; i++) begin
          w_t w;
          w = w_queue.pop_front();
          if (w.last != (i == aw.beats - 1)) begin
            $error("%s: WLAST on beat %0d of a %0d-beat burst", name, i, aw.beats);
          end
          if (!b.err) write_beat(aw.addr + longint'(i) * MEM_STRB_W, w.data, w.strb);
        end
        b_queue.push_back(b);
      end
    endfunction

    // Drive readies, the next response and the next read beat
    function void drive();
      int candidates[$];
      vif.arready <= ($urandom_range(99, 0) < ar_ready_pct);
      vif.awready <= ($urandom_range(99, 0) < aw_ready_pct);
      vif.wready  <= ($urandom_range(99, 0) < w_ready_pct);

      if (!b_active && b_queue.size() > 0 && b_queue[0].due <= cycle) b_active = 1'b1;
      vif.bvalid <= b_active;
      if (b_active) begin
        vif.bid   <= b_queue[0].id;
        vif.bresp <= b_queue[0].err ? RESP_SLVERR : RESP_OKAY;
      end

      // Stay on the current burst, or pick a random one among the oldest of each ID that are due
      if (!r_active && r_keep >= 0) begin
        r_index  = r_keep;
        r_active = 1'b1;
      end else if (!r_active && $urandom_range(99, 0) >= r_gap_pct) begin
        bit seen[logic [MEM_ID_W-1:0]];
        foreach (reads[i]) begin
          if (!seen.exists(reads[i].id)) begin
            seen[reads[i].id] = 1'b1;
            if (reads[i].due <= cycle) candidates.push_back(i);
          end
        end
        if (candidates.size() > 0) begin
          r_index  = candidates[$urandom_range(candidates.size()-1, 0)];
          r_active = 1'b1;
        end
      end
      vif.rvalid <= r_active;
      if (r_active) begin
        rd_burst_t burst;
        burst = reads[r_index];
        vif.rid   <= burst.id;
        vif.rdata <= read_beat(burst.addr + longint'(burst.sent) * MEM_STRB_W);
        vif.rresp <= burst.err ? RESP_SLVERR : RESP_OKAY;
        vif.rlast <= (burst.sent + 1 == burst.beats);
      end
    endfunction

  endclass

endpackage
