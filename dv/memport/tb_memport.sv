// Memory port testbench

module tb_memport;

  import mzp_pkg::*;
  import mzp_axi_mem_pkg::*;

  localparam mzp_cfg_t CFG = MZP_CFG_DEFAULT;
  localparam int NUM_CH = 2;
  localparam int NUM_ST = NUM_RD_SRC;
  localparam int MAX_POOL_CHUNKS = 512;
  localparam int POOL_RING = 12;
  localparam int RING_KEY = 65536;
  localparam int WATCHDOG = 4000;
  localparam logic [15:0] CSR_BASE = 16'h3000;
  localparam int REG_CHUNK_BASE0 = 'h000;
  localparam int REG_RING_BASE0 = 'h008;
  localparam int REG_BATCH = 'h010;
  localparam int REG_SHARE_LINE = 'h014;
  localparam int REG_STATUS = 'h020;
  localparam int REG_RD_BEATS0 = 'h040;
  localparam int REG_WR_BEATS0 = 'h048;
  localparam int REG_RD_ERRORS0 = 'h050;

  typedef logic [MEM_DATA_W-1:0] beat_t;

  typedef struct {
    beat_t data;
    bit err;
    bit last;
    int key;
  } exp_beat_t;

  typedef struct {
    bit err;
    int key;
  } exp_wr_t;

  typedef struct {
    beat_t data;
    bit err;
    int key;
  } exp_ring_t;

  // Clock, reset and the device
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  // Error responses as the statistics events count them
  mzp_stat_evt_t [1:0] stat_rd_err;
  mzp_stat_evt_t [1:0] stat_wr_err;
  longint unsigned stat_rd_errors[2];
  longint unsigned stat_wr_errors[2];

  always @(posedge clk) begin
    if (!rst_n) begin
      stat_rd_errors = '{0, 0};
      stat_wr_errors = '{0, 0};
    end else begin
      for (int c = 0; c < 2; c++) begin
        stat_rd_errors[c] += stat_rd_err[c].packets;
        stat_wr_errors[c] += stat_wr_err[c].packets;
      end
    end
  end
  logic run = 1'b0;
  always #5 clk = ~clk;

  mzp_ram_ctl_t ram_ctl;
  mzp_ram_err_t ram_err[2];
  logic init_done;
  mzp_csr_req_t csr_req;
  mzp_csr_rsp_t csr_rsp;
  logic [NUM_IRQ-1:0] irq_evt;

  logic [NUM_CH-1:0] chunk_wr_valid;
  logic [NUM_CH-1:0] chunk_wr_ready;
  mzp_chunk_wr_t chunk_wr[NUM_CH];
  logic [1:0] chunk_wr_rsp_valid;
  mzp_wr_rsp_t chunk_wr_rsp[2];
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
  logic [NUM_ST-1:0] chunk_rd_valid;
  logic [NUM_ST-1:0] chunk_rd_ready;
  mzp_chunk_rd_t chunk_rd[NUM_ST];
  logic [NUM_ST-1:0] rd_data_valid;
  logic [NUM_ST-1:0] rd_data_ready;
  mzp_rd_data_t rd_data[NUM_ST];

  mzp_axi_if axi0 (
      .clk  (clk),
      .rst_n(rst_n)
  );
  mzp_axi_if axi1 (
      .clk  (clk),
      .rst_n(rst_n)
  );

  mzp_memport #(
      .CFG(CFG)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .run               (run),
      .ram_ctl           (ram_ctl),
      .ram_err           (ram_err),
      .init_done         (init_done),
      .csr_req           (csr_req),
      .csr_rsp           (csr_rsp),
      .irq_evt           (irq_evt),
      .chunk_wr_valid    (chunk_wr_valid),
      .chunk_wr_ready    (chunk_wr_ready),
      .chunk_wr          (chunk_wr),
      .chunk_wr_rsp_valid(chunk_wr_rsp_valid),
      .chunk_wr_rsp      (chunk_wr_rsp),
      .ring_wr_valid     (ring_wr_valid),
      .ring_wr_ready     (ring_wr_ready),
      .ring_wr           (ring_wr),
      .ring_wr_rsp_valid (ring_wr_rsp_valid),
      .ring_wr_rsp       (ring_wr_rsp),
      .ring_rd_valid     (ring_rd_valid),
      .ring_rd_ready     (ring_rd_ready),
      .ring_rd           (ring_rd),
      .ring_data_valid   (ring_data_valid),
      .ring_data         (ring_data),
      .chunk_rd_valid    (chunk_rd_valid),
      .chunk_rd_ready    (chunk_rd_ready),
      .chunk_rd          (chunk_rd),
      .rd_data_valid     (rd_data_valid),
      .rd_data_ready     (rd_data_ready),
      .rd_data           (rd_data),
      .mem0_awid         (axi0.awid),
      .mem0_awaddr       (axi0.awaddr),
      .mem0_awlen        (axi0.awlen),
      .mem0_awsize       (axi0.awsize),
      .mem0_awburst      (axi0.awburst),
      .mem0_awvalid      (axi0.awvalid),
      .mem0_awready      (axi0.awready),
      .mem0_wdata        (axi0.wdata),
      .mem0_wstrb        (axi0.wstrb),
      .mem0_wlast        (axi0.wlast),
      .mem0_wvalid       (axi0.wvalid),
      .mem0_wready       (axi0.wready),
      .mem0_bid          (axi0.bid),
      .mem0_bresp        (axi0.bresp),
      .mem0_bvalid       (axi0.bvalid),
      .mem0_bready       (axi0.bready),
      .mem0_arid         (axi0.arid),
      .mem0_araddr       (axi0.araddr),
      .mem0_arlen        (axi0.arlen),
      .mem0_arsize       (axi0.arsize),
      .mem0_arburst      (axi0.arburst),
      .mem0_arvalid      (axi0.arvalid),
      .mem0_arready      (axi0.arready),
      .mem0_rid          (axi0.rid),
      .mem0_rdata        (axi0.rdata),
      .mem0_rresp        (axi0.rresp),
      .mem0_rlast        (axi0.rlast),
      .mem0_rvalid       (axi0.rvalid),
      .mem0_rready       (axi0.rready),
      .mem1_awid         (axi1.awid),
      .mem1_awaddr       (axi1.awaddr),
      .mem1_awlen        (axi1.awlen),
      .mem1_awsize       (axi1.awsize),
      .mem1_awburst      (axi1.awburst),
      .mem1_awvalid      (axi1.awvalid),
      .mem1_awready      (axi1.awready),
      .mem1_wdata        (axi1.wdata),
      .mem1_wstrb        (axi1.wstrb),
      .mem1_wlast        (axi1.wlast),
      .mem1_wvalid       (axi1.wvalid),
      .mem1_wready       (axi1.wready),
      .mem1_bid          (axi1.bid),
      .mem1_bresp        (axi1.bresp),
      .mem1_bvalid       (axi1.bvalid),
      .mem1_bready       (axi1.bready),
      .mem1_arid         (axi1.arid),
      .mem1_araddr       (axi1.araddr),
      .mem1_arlen        (axi1.arlen),
      .mem1_arsize       (axi1.arsize),
      .mem1_arburst      (axi1.arburst),
      .mem1_arvalid      (axi1.arvalid),
      .mem1_arready      (axi1.arready),
      .mem1_rid          (axi1.rid),
      .mem1_rdata        (axi1.rdata),
      .mem1_rresp        (axi1.rresp),
      .mem1_rlast        (axi1.rlast),
      .mem1_rvalid       (axi1.rvalid),
      .mem1_rready       (axi1.rready),
      .stat_rd_err       (stat_rd_err),
      .stat_wr_err       (stat_wr_err)
  );

  // Device outputs as they stand before each rising edge
  logic [NUM_CH-1:0] seen_chunk_wr_ready;
  logic seen_ring_wr_ready;
  logic seen_ring_rd_ready;
  logic [NUM_ST-1:0] seen_chunk_rd_ready;
  logic [1:0] seen_chunk_wr_rsp_valid;
  mzp_wr_rsp_t seen_chunk_wr_rsp[2];
  logic [1:0] seen_ring_wr_rsp_valid;
  mzp_wr_rsp_t seen_ring_wr_rsp[2];
  logic seen_ring_data_valid;
  mzp_ring_data_t seen_ring_data;
  logic [NUM_ST-1:0] seen_rd_data_valid;
  mzp_rd_data_t seen_rd_data[NUM_ST];
  logic [NUM_IRQ-1:0] seen_irq_evt;
  logic seen_axi0_arvalid;
  logic seen_axi0_awvalid;
  logic seen_axi1_arvalid;
  logic seen_axi1_awvalid;

  // Take the device outputs at the falling edge, where nothing races the clock
  task automatic take_snapshot();
    seen_chunk_wr_ready = chunk_wr_ready;
    seen_ring_wr_ready = ring_wr_ready;
    seen_ring_rd_ready = ring_rd_ready;
    seen_chunk_rd_ready = chunk_rd_ready;
    seen_chunk_wr_rsp_valid = chunk_wr_rsp_valid;
    seen_chunk_wr_rsp = chunk_wr_rsp;
    seen_ring_wr_rsp_valid = ring_wr_rsp_valid;
    seen_ring_wr_rsp = ring_wr_rsp;
    seen_ring_data_valid = ring_data_valid;
    seen_ring_data = ring_data;
    seen_rd_data_valid = rd_data_valid;
    seen_rd_data = rd_data;
    seen_irq_evt = irq_evt;
    seen_axi0_arvalid = axi0.arvalid;
    seen_axi0_awvalid = axi0.awvalid;
    seen_axi1_arvalid = axi1.arvalid;
    seen_axi1_awvalid = axi1.awvalid;
  endtask

  // Wait for the next rising edge with the outputs it samples
  task automatic next_edge();
    @(negedge clk);
    take_snapshot();
    tick();
  endtask

  // Drive a little after the rising edge, so that no input changes with the clock
  task automatic tick();
    @(posedge clk);
    #1;
  endtask

  // Bench state
  mzp_axi_mem mem[NUM_CH];
  string test_name;
  int unsigned errors;
  longint unsigned cycle;
  longint unsigned last_progress;

  longint unsigned chunk_base[NUM_CH];
  longint unsigned ring_base[NUM_CH];
  int unsigned share[NUM_ST];
  int chunk_pool[$];
  int pool_chunks = 48;
  bit whole_chunks;
  bit chain_order;
  int last_parity[NUM_ST];
  int stream_channel[NUM_ST] = '{-1, -1, -1};
  int ring_pool[NUM_CH][$];
  bit bad_key[int];
  int wr_pending[int];
  int rd_pending[int];
  beat_t model[longint unsigned];

  exp_beat_t exp_rd[NUM_ST][$];
  exp_wr_t exp_chunk_rsp[NUM_CH][$];
  exp_wr_t exp_ring_rsp[NUM_CH][$];
  exp_ring_t exp_ring[NUM_CH][$];
  int unsigned stream_held[NUM_ST];
  int unsigned stream_held_chan[NUM_ST][NUM_CH];
  int unsigned stream_requests[NUM_ST];

  // Requesters whose request was taken at this edge can present the next one at once
  bit [NUM_CH-1:0] chunk_wr_taken;
  bit ring_wr_taken;
  bit ring_rd_taken;
  bit [NUM_ST-1:0] chunk_rd_taken;

  int ring_wr_key;
  int ring_rd_key;
  int chunk_rd_key[NUM_ST];

  // Traffic knobs
  int unsigned pct_chunk_wr[NUM_CH];
  int unsigned pct_ring_wr;
  int unsigned pct_ring_rd;
  int unsigned pct_chunk_rd[NUM_ST];
  int unsigned pct_ready[NUM_ST];
  bit generate_traffic;

  // Results
  int unsigned done_reads[NUM_ST];
  int unsigned done_chunk_wr;
  int unsigned both_chunk_wr;
  int unsigned taken_chunk_wr[NUM_CH];
  real port_rate[NUM_CH];
  real both_rate;
  int unsigned done_ring_wr;
  int unsigned done_ring_rd;
  int unsigned exp_rd_beats[NUM_CH];
  int unsigned exp_rd_errors[NUM_CH];
  int unsigned exp_wr_beats[NUM_CH];
  int unsigned exp_wr_errors[NUM_CH];
  int unsigned irq_count;
  int unsigned exp_irq_min;

  // Addresses as the buffer layout defines them
  function automatic longint unsigned chunk_addr(int chunk, int beat);
    return chunk_base[chunk%2] + longint'(chunk / 2) * 256 + longint'(beat) * 64;
  endfunction

  function automatic longint unsigned ring_addr(int ch, int ring_beat);
    return ring_base[ch] + longint'(ring_beat) * 64;
  endfunction

  function automatic longint unsigned model_key(int ch, longint unsigned addr);
    return (longint'(ch) << 40) | addr;
  endfunction

  function automatic int ring_key(int ch, int ring_beat);
    return RING_KEY + ch * 32768 + ring_beat;
  endfunction

  function automatic beat_t random_beat();
    beat_t data;
    for (int i = 0; i < MEM_DATA_W / 32; i++) data[32*i+:32] = $urandom;
    return data;
  endfunction

  function automatic beat_t model_read(int ch, longint unsigned addr);
    longint unsigned key;
    key = model_key(ch, addr);
    return model.exists(key) ? model[key] : '0;
  endfunction

  function automatic void model_write(int ch, longint unsigned addr, beat_t data,
                                      logic [MEM_STRB_W-1:0] strb);
    beat_t old;
    old = model_read(ch, addr);
    for (int i = 0; i < MEM_STRB_W; i++) begin
      if (strb[i]) old[8*i+:8] = data[8*i+:8];
    end
    model[model_key(ch, addr)] = old;
  endfunction

  function automatic void fail(string message);
    errors++;
    $error("FAIL %s: %s", test_name, message);
  endfunction

  // Register access
  logic csr_error;

  task automatic csr_write(int offset, logic [31:0] data);
    tick();
    csr_req.valid <= 1'b1;
    csr_req.we <= 1'b1;
    csr_req.addr <= CSR_BASE + 16'(offset);
    csr_req.wdata <= data;
    tick();
    csr_req <= '0;
    for (int i = 0; i < 20 && !csr_rsp.ack; i++) tick();
    if (!csr_rsp.ack) fail($sformatf("no answer to the write of 0x%03x", offset));
    csr_error = csr_rsp.err;
  endtask

  task automatic csr_read(int offset, output logic [31:0] data);
    tick();
    csr_req.valid <= 1'b1;
    csr_req.we <= 1'b0;
    csr_req.addr <= CSR_BASE + 16'(offset);
    csr_req.wdata <= '0;
    tick();
    csr_req <= '0;
    for (int i = 0; i < 20 && !csr_rsp.ack; i++) tick();
    if (!csr_rsp.ack) fail($sformatf("no answer to the read of 0x%03x", offset));
    data = csr_rsp.rdata;
    csr_error = csr_rsp.err;
  endtask

  // Pick the pools, the bases and the failing locations
  task automatic setup_layout(int unsigned bad_pct);
    chunk_pool.delete();
    chunk_pool.push_back(0);
    chunk_pool.push_back(1);
    chunk_pool.push_back(65534);
    chunk_pool.push_back(65535);
    while (chunk_pool.size() < pool_chunks) begin
      int c;
      c = $urandom_range(65535, 0);
      if (!(c inside {chunk_pool})) chunk_pool.push_back(c);
    end
    for (int ch = 0; ch < NUM_CH; ch++) begin
      ring_pool[ch].delete();
      ring_pool[ch].push_back(0);
      ring_pool[ch].push_back(32767);
      while (ring_pool[ch].size() < POOL_RING) begin
        int rb;
        rb = $urandom_range(32767, 0);
        if (!(rb inside {ring_pool[ch]})) ring_pool[ch].push_back(rb);
      end
      chunk_base[ch] = longint'($urandom_range(255, 1)) << 24 |
          longint'($urandom_range(255, 0)) << 8;
      ring_base[ch] = (chunk_base[ch] + 64'h0100_0000) | longint'($urandom_range(1023, 0)) << 6;
    end
    bad_key.delete();
    foreach (chunk_pool[i]) begin
      if ($urandom_range(99, 0) < bad_pct && i >= 4) bad_key[chunk_pool[i]] = 1'b1;
    end
    for (int ch = 0; ch < NUM_CH; ch++) begin
      for (int i = 0; i < ring_pool[ch].size(); i++) begin
        if ($urandom_range(99, 0) < bad_pct && i >= 2)
          bad_key[ring_key(ch, ring_pool[ch][i])] = 1'b1;
      end
    end
  endtask

  // Tell the DRAM models which locations fail
  task automatic setup_errors();
    for (int ch = 0; ch < NUM_CH; ch++) mem[ch].error_ranges.delete();
    foreach (chunk_pool[i]) begin
      int c;
      c = chunk_pool[i];
      if (bad_key.exists(c)) begin
        mem[c%2].add_error_range(chunk_addr(c, 0), chunk_addr(c, 3) + 63, 1'b1, 1'b1);
      end
    end
    for (int ch = 0; ch < NUM_CH; ch++) begin
      for (int i = 0; i < ring_pool[ch].size(); i++) begin
        int rb;
        rb = ring_pool[ch][i];
        if (bad_key.exists(ring_key(ch, rb))) begin
          mem[ch].add_error_range(ring_addr(ch, rb), ring_addr(ch, rb) + 63, 1'b1, 1'b1);
        end
      end
    end
  endtask

  // Fill the pool locations with random data through the backdoor
  task automatic preload();
    model.delete();
    foreach (chunk_pool[i]) begin
      for (int b = 0; b < 4; b++) begin
        beat_t data;
        data = random_beat();
        mem[chunk_pool[i]%2].write_beat(chunk_addr(chunk_pool[i], b), data, '1);
        model[model_key(chunk_pool[i]%2, chunk_addr(chunk_pool[i], b))] = data;
      end
    end
    for (int ch = 0; ch < NUM_CH; ch++) begin
      for (int i = 0; i < ring_pool[ch].size(); i++) begin
        beat_t data;
        data = random_beat();
        mem[ch].write_beat(ring_addr(ch, ring_pool[ch][i]), data, '1);
        model[model_key(ch, ring_addr(ch, ring_pool[ch][i]))] = data;
      end
    end
  endtask

  // Take the DRAM contents as the truth after a reset cut writes short
  task automatic resync_model();
    foreach (chunk_pool[i]) begin
      for (int b = 0; b < 4; b++) begin
        model[model_key(chunk_pool[i]%2, chunk_addr(chunk_pool[i], b))] =
            mem[chunk_pool[i]%2].read_beat(chunk_addr(chunk_pool[i], b));
      end
    end
    for (int ch = 0; ch < NUM_CH; ch++) begin
      for (int i = 0; i < ring_pool[ch].size(); i++) begin
        model[model_key(ch, ring_addr(ch, ring_pool[ch][i]))] =
            mem[ch].read_beat(ring_addr(ch, ring_pool[ch][i]));
      end
    end
  endtask

  task automatic clear_expectations();
    for (int s = 0; s < NUM_ST; s++) begin
      exp_rd[s].delete();
      stream_held[s] = 0;
      stream_requests[s] = 0;
      for (int ch = 0; ch < NUM_CH; ch++) stream_held_chan[s][ch] = 0;
    end
    for (int ch = 0; ch < NUM_CH; ch++) begin
      exp_chunk_rsp[ch].delete();
      exp_ring_rsp[ch].delete();
      exp_ring[ch].delete();
      exp_rd_beats[ch]  = 0;
      exp_rd_errors[ch] = 0;
      exp_wr_beats[ch]  = 0;
      exp_wr_errors[ch] = 0;
    end
    wr_pending.delete();
    rd_pending.delete();
    irq_count   = 0;
    exp_irq_min = 0;
  endtask

  function automatic int pending(ref int table_[int], input int key);
    return table_.exists(key) ? table_[key] : 0;
  endfunction

  // Reset, initialize the RAMs, program the registers and start
  task automatic start_device();
    rst_n <= 1'b0;
    run <= 1'b0;
    ram_ctl <= '0;
    csr_req <= '0;
    repeat (4) tick();
    rst_n <= 1'b1;
    tick();
    ram_ctl.init_start <= 1'b1;
    tick();
    ram_ctl.init_start <= 1'b0;
    while (!init_done) tick();
    $display("[tb] RAMs initialized at cycle %0d", cycle);
    check_reset_values();
    for (int ch = 0; ch < NUM_CH; ch++) begin
      csr_write(REG_CHUNK_BASE0 + 4 * ch, 32'(chunk_base[ch]));
      csr_write(REG_RING_BASE0 + 4 * ch, 32'(ring_base[ch]));
    end
    if (test_name == "memport_throughput") begin
      csr_write(REG_BATCH, 32'h0000_1010);
    end else begin
      csr_write(REG_BATCH, {19'h0, 5'($urandom_range(16, 1)), 3'h0, 5'($urandom_range(16, 1))});
    end
    for (int s = 0; s < NUM_ST; s++) csr_write(REG_SHARE_LINE + 4 * s, 32'(share[s]));
    check_registers();
    repeat (4) tick();
    run <= 1'b1;
  endtask

  // Reset values, an address no register decodes, and a write to a counter
  task automatic check_reset_values();
    logic [31:0] value;
    csr_read(REG_BATCH, value);
    if (value != 32'h0000_1010) fail($sformatf("BATCH resets to 0x%08x", value));
    csr_read(REG_SHARE_LINE, value);
    if (value != 96) fail($sformatf("SHARE_LINE resets to %0d", value));
    csr_read(REG_SHARE_LINE + 4, value);
    if (value != 96) fail($sformatf("SHARE_FABRIC resets to %0d", value));
    csr_read(REG_SHARE_LINE + 8, value);
    if (value != 64) fail($sformatf("SHARE_PROC resets to %0d", value));
    csr_read(REG_STATUS, value);
    if (value != 0) fail($sformatf("STATUS reads 0x%08x after reset", value));
    csr_read(REG_CHUNK_BASE0, value);
    if (value != 0 || csr_error) fail("CHUNK_BASE0 does not reset to zero");
    csr_read('h0FC, value);
    if (!csr_error || value != 0) fail("a read of an undecoded address did not fail");
    csr_write('h0FC, 32'hFFFF_FFFF);
    if (!csr_error) fail("a write to an undecoded address did not fail");
    csr_write(REG_RD_BEATS0, 32'hFFFF_FFFF);
    if (csr_error) fail("a write to a counter failed");
    csr_read(REG_RD_BEATS0, value);
    if (value != 0) fail("a write changed RD_BEATS0");
  endtask

  task automatic check_registers();
    logic [31:0] value;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      csr_read(REG_CHUNK_BASE0 + 4 * ch, value);
      if (value != 32'(chunk_base[ch])) fail($sformatf("CHUNK_BASE%0d reads 0x%08x", ch, value));
      csr_read(REG_RING_BASE0 + 4 * ch, value);
      if (value != 32'(ring_base[ch])) fail($sformatf("RING_BASE%0d reads 0x%08x", ch, value));
    end
    csr_read(REG_STATUS, value);
    if (value[1]) fail("STATUS shows bad shares");
  endtask

  // Choose a new request for every idle requester
  task automatic choose_requests();
    // Drive each chunk write port on its own, with chunks of its channel only
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if ((!chunk_wr_valid[ch] || chunk_wr_taken[ch]) && $urandom_range(
              99, 0
          ) < pct_chunk_wr[ch]) begin
        int c;
        c = chunk_pool[$urandom_range(pool_chunks-1, 0)];
        while (c % 2 != ch) c = chunk_pool[$urandom_range(pool_chunks-1, 0)];
        if (pending(rd_pending, c) == 0) begin
          mzp_chunk_wr_t request;
          request.chunk = 16'(c);
          request.beat  = 2'($urandom_range(3, 0));
          request.data  = random_beat();
          request.strb  = '1;
          if ($urandom_range(99, 0) < 30) begin
            for (int i = 0; i < MEM_STRB_W / 32; i++) request.strb[32*i+:32] = $urandom;
          end
          wr_pending[c] = pending(wr_pending, c) + 1;
          chunk_wr[ch] <= request;
          chunk_wr_valid[ch] <= 1'b1;
        end
      end
    end

    if ((!ring_wr_valid || ring_wr_taken) && $urandom_range(99, 0) < pct_ring_wr) begin
      int ch;
      int rb;
      ch = $urandom_range(1, 0);
      rb = ring_pool[ch][$urandom_range(POOL_RING-1, 0)];
      if (pending(rd_pending, ring_key(ch, rb)) == 0) begin
        mzp_ring_wr_t request;
        request.chan = 1'(ch);
        request.ring_beat = 15'(rb);
        request.data = random_beat();
        wr_pending[ring_key(ch, rb)] = pending(wr_pending, ring_key(ch, rb)) + 1;
        ring_wr_key = ring_key(ch, rb);
        ring_wr <= request;
        ring_wr_valid <= 1'b1;
      end
    end

    if ((!ring_rd_valid || ring_rd_taken) && $urandom_range(99, 0) < pct_ring_rd) begin
      int ch;
      int rb;
      ch = $urandom_range(1, 0);
      rb = ring_pool[ch][$urandom_range(POOL_RING-1, 0)];
      if (pending(wr_pending, ring_key(ch, rb)) == 0) begin
        mzp_ring_rd_t request;
        request.chan = 1'(ch);
        request.ring_beat = 15'(rb);
        rd_pending[ring_key(ch, rb)] = pending(rd_pending, ring_key(ch, rb)) + 1;
        ring_rd_key = ring_key(ch, rb);
        ring_rd <= request;
        ring_rd_valid <= 1'b1;
      end
    end

    for (int s = 0; s < NUM_ST; s++) begin
      if ((!chunk_rd_valid[s] || chunk_rd_taken[s]) && $urandom_range(
              99, 0
          ) < pct_chunk_rd[s]) begin
        int c;
        c = chunk_pool[$urandom_range(pool_chunks-1, 0)];
        // Walk chains the way segmentation does, alternating channels
        if (chain_order) begin
          while (c % 2 == last_parity[s]) c = chunk_pool[$urandom_range(pool_chunks-1, 0)];
          last_parity[s] = c % 2;
        end
        while (stream_channel[s] >= 0 && c % 2 != stream_channel[s]) begin
          c = chunk_pool[$urandom_range(pool_chunks-1, 0)];
        end
        if (pending(wr_pending, c) == 0) begin
          mzp_chunk_rd_t request;
          request.chunk = 16'(c);
          request.first_beat = whole_chunks ? 2'd0 : 2'($urandom_range(3, 0));
          request.last_beat = whole_chunks ? 2'd3 : 2'($urandom_range(3, int'(request.first_beat)));
          rd_pending[c] = pending(rd_pending, c) + 1;
          chunk_rd_key[s] = c;
          chunk_rd[s] <= request;
          chunk_rd_valid[s] <= 1'b1;
        end
      end
    end
  endtask

  // Drop every held request after a reset
  task automatic drop_requests();
    chunk_wr_valid <= '0;
    ring_wr_valid  <= 1'b0;
    ring_rd_valid  <= 1'b0;
    chunk_rd_valid <= '0;
    rd_data_ready  <= '0;
  endtask

  // Record what the accepted requests must produce
  task automatic take_accepted();
    chunk_wr_taken = '0;
    ring_wr_taken  = 1'b0;
    ring_rd_taken  = 1'b0;
    chunk_rd_taken = '0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (chunk_wr_valid[ch] && seen_chunk_wr_ready[ch]) begin
        exp_wr_t expect_;
        expect_.err = bad_key.exists(int'(chunk_wr[ch].chunk));
        expect_.key = int'(chunk_wr[ch].chunk);
        if (!expect_.err) begin
          model_write(ch, chunk_addr(int'(chunk_wr[ch].chunk), int'(chunk_wr[ch].beat)),
                      chunk_wr[ch].data, chunk_wr[ch].strb);
        end
        exp_chunk_rsp[ch].push_back(expect_);
        exp_wr_beats[ch]++;
        if (expect_.err) exp_wr_errors[ch]++;
        chunk_wr_valid[ch] <= 1'b0;
        chunk_wr_taken[ch] = 1'b1;
        taken_chunk_wr[ch]++;
      end
    end
    if (chunk_wr_taken == '1) both_chunk_wr++;

    if (ring_wr_valid && seen_ring_wr_ready) begin
      int ch;
      exp_wr_t expect_;
      ch = int'(ring_wr.chan);
      expect_.key = ring_key(ch, int'(ring_wr.ring_beat));
      expect_.err = bad_key.exists(expect_.key);
      if (!expect_.err) model_write(ch, ring_addr(ch, int'(ring_wr.ring_beat)), ring_wr.data, '1);
      exp_ring_rsp[ch].push_back(expect_);
      exp_wr_beats[ch]++;
      if (expect_.err) exp_wr_errors[ch]++;
      ring_wr_valid <= 1'b0;
      ring_wr_taken = 1'b1;
    end

    if (ring_rd_valid && seen_ring_rd_ready) begin
      int ch;
      exp_ring_t expect_;
      ch = int'(ring_rd.chan);
      expect_.key = ring_key(ch, int'(ring_rd.ring_beat));
      expect_.err = bad_key.exists(expect_.key);
      expect_.data = model_read(ch, ring_addr(ch, int'(ring_rd.ring_beat)));
      exp_ring[ch].push_back(expect_);
      exp_rd_beats[ch]++;
      if (expect_.err) exp_rd_errors[ch]++;
      ring_rd_valid <= 1'b0;
      ring_rd_taken = 1'b1;
    end

    for (int s = 0; s < NUM_ST; s++) begin
      if (chunk_rd_valid[s] && seen_chunk_rd_ready[s]) begin
        int c;
        int ch;
        c  = int'(chunk_rd[s].chunk);
        ch = c % 2;
        for (int b = int'(chunk_rd[s].first_beat); b <= int'(chunk_rd[s].last_beat); b++) begin
          exp_beat_t expect_;
          expect_.data = model_read(ch, chunk_addr(c, b));
          expect_.err  = bad_key.exists(c);
          expect_.last = (b == int'(chunk_rd[s].last_beat));
          expect_.key  = c;
          exp_rd[s].push_back(expect_);
          exp_rd_beats[ch]++;
          if (expect_.err) exp_rd_errors[ch]++;
          stream_held[s]++;
          stream_held_chan[s][ch]++;
        end
        // Landing space is reserved at acceptance
        if (stream_held[s] > share[s]) begin
          fail($sformatf(
               "stream %0d holds %0d beats over its share of %0d", s, stream_held[s], share[s]));
        end
        stream_requests[s]++;
        chunk_rd_valid[s] <= 1'b0;
        chunk_rd_taken[s] = 1'b1;
      end
    end
  endtask

  // Check everything the device returned at this edge
  task automatic check_returns();
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (seen_chunk_wr_rsp_valid[ch]) begin
        if (exp_chunk_rsp[ch].size() == 0) begin
          fail($sformatf("chunk write response on channel %0d with none expected", ch));
        end else begin
          exp_wr_t expect_;
          expect_ = exp_chunk_rsp[ch].pop_front();
          if (seen_chunk_wr_rsp[ch].err !== expect_.err || seen_chunk_wr_rsp[ch].chan !== 1'(ch)) begin
            fail($sformatf(
                 "chunk write response on channel %0d: err %0b, expected %0b",
                 ch,
                 seen_chunk_wr_rsp[ch].err,
                 expect_.err
                 ));
          end
          wr_pending[expect_.key]--;
          done_chunk_wr++;
          last_progress = cycle;
        end
      end
      if (seen_ring_wr_rsp_valid[ch]) begin
        if (exp_ring_rsp[ch].size() == 0) begin
          fail($sformatf("ring write response on channel %0d with none expected", ch));
        end else begin
          exp_wr_t expect_;
          expect_ = exp_ring_rsp[ch].pop_front();
          if (seen_ring_wr_rsp[ch].err !== expect_.err || seen_ring_wr_rsp[ch].chan !== 1'(ch)) begin
            fail($sformatf(
                 "ring write response on channel %0d: err %0b, expected %0b",
                 ch,
                 seen_ring_wr_rsp[ch].err,
                 expect_.err
                 ));
          end
          wr_pending[expect_.key]--;
          done_ring_wr++;
          last_progress = cycle;
        end
      end
    end

    if (seen_ring_data_valid) begin
      int ch;
      ch = int'(seen_ring_data.chan);
      if (exp_ring[ch].size() == 0) begin
        fail($sformatf("ring data on channel %0d with no read outstanding", ch));
      end else begin
        exp_ring_t expect_;
        expect_ = exp_ring[ch].pop_front();
        if (seen_ring_data.err !== expect_.err) begin
          fail(
              $sformatf(
              "ring data on channel %0d: err %0b, expected %0b", ch, seen_ring_data.err, expect_.err
              ));
        end else if (!expect_.err && seen_ring_data.data !== expect_.data) begin
          fail($sformatf("ring data on channel %0d differs from memory", ch));
        end
        rd_pending[expect_.key]--;
        done_ring_rd++;
        last_progress = cycle;
      end
    end

    for (int s = 0; s < NUM_ST; s++) begin
      if (seen_rd_data_valid[s] && rd_data_ready[s]) begin
        if (exp_rd[s].size() == 0) begin
          fail($sformatf("stream %0d returned a beat with no read outstanding", s));
        end else begin
          exp_beat_t expect_;
          expect_ = exp_rd[s].pop_front();
          stream_held[s]--;
          stream_held_chan[s][expect_.key%2]--;
          if (seen_rd_data[s].err !== expect_.err || seen_rd_data[s].last !== expect_.last) begin
            fail($sformatf(
                 "stream %0d beat: err %0b last %0b, expected err %0b last %0b",
                 s,
                 seen_rd_data[s].err,
                 seen_rd_data[s].last,
                 expect_.err,
                 expect_.last
                 ));
          end else if (!expect_.err && seen_rd_data[s].data !== expect_.data) begin
            fail($sformatf("stream %0d beat of chunk %0d out of order or wrong", s, expect_.key));
          end
          if (expect_.last) begin
            stream_requests[s]--;
            rd_pending[expect_.key]--;
            done_reads[s]++;
          end
          last_progress = cycle;
        end
      end
    end

    if (seen_irq_evt[IRQ_MEM_ERR]) irq_count++;
  endtask

  // Nothing may be taken while the port is stopped
  task automatic check_stopped();
    if (!run && (seen_chunk_wr_ready != '0 || seen_ring_wr_ready || seen_ring_rd_ready || seen_chunk_rd_ready != '0)) begin
      fail("a request was taken while run was low");
    end
    if (!run && (seen_axi0_arvalid || seen_axi0_awvalid || seen_axi1_arvalid || seen_axi1_awvalid)) begin
      fail("a DRAM request was issued while run was low");
    end
  endtask

  function automatic bit all_returned();
    for (int s = 0; s < NUM_ST; s++) if (exp_rd[s].size() != 0) return 1'b0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (exp_chunk_rsp[ch].size() != 0 || exp_ring_rsp[ch].size() != 0) return 1'b0;
      if (exp_ring[ch].size() != 0) return 1'b0;
    end
    return !(chunk_wr_valid != '0 || ring_wr_valid || ring_rd_valid || chunk_rd_valid != '0);
  endfunction

  // Run the traffic loop for a number of cycles
  task automatic traffic(int unsigned cycles);
    last_progress = cycle;
    for (int unsigned i = 0; i < cycles; i++) begin
      next_edge();
      check_stopped();
      check_returns();
      take_accepted();
      if (generate_traffic && run) choose_requests();
      for (int s = 0; s < NUM_ST; s++) rd_data_ready[s] <= ($urandom_range(99, 0) < pct_ready[s]);
      if (cycle - last_progress > WATCHDOG && !all_returned()) begin
        fail($sformatf("no progress for %0d cycles", WATCHDOG));
        break;
      end
      if (i % 5000 == 4999) begin
        $display("[tb] cycle %0d: reads %0d/%0d/%0d, ring reads %0d, writes %0d chunk %0d ring",
                 cycle, done_reads[RD_LINE], done_reads[RD_FABRIC], done_reads[RD_PROC],
                 done_ring_rd, done_chunk_wr, done_ring_wr);
      end
    end
  endtask

  // Stop new requests and wait for every answer
  task automatic drain();
    generate_traffic = 1'b0;
    for (int s = 0; s < NUM_ST; s++) pct_ready[s] = 70;
    for (int i = 0; i < 40 && !all_returned(); i++) traffic(500);
    if (!all_returned()) fail("requests still outstanding after the drain");
    repeat (10) tick();
    $display("[tb] drained at cycle %0d", cycle);
  endtask

  // Compare counters and memory with the model
  task automatic final_checks();
    logic [31:0] value;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      csr_read(REG_RD_BEATS0 + 4 * ch, value);
      if (value != exp_rd_beats[ch])
        fail($sformatf("RD_BEATS%0d %0d, expected %0d", ch, value, exp_rd_beats[ch]));
      csr_read(REG_WR_BEATS0 + 4 * ch, value);
      if (value != exp_wr_beats[ch])
        fail($sformatf("WR_BEATS%0d %0d, expected %0d", ch, value, exp_wr_beats[ch]));
      if (stat_rd_errors[ch] != exp_rd_errors[ch])
        fail($sformatf(
             "%0d read error events on channel %0d, expected %0d",
             stat_rd_errors[ch],
             ch,
             exp_rd_errors[ch]
             ));
      if (stat_wr_errors[ch] != exp_wr_errors[ch])
        fail($sformatf(
             "%0d write error events on channel %0d, expected %0d",
             stat_wr_errors[ch],
             ch,
             exp_wr_errors[ch]
             ));
      csr_read(REG_RD_ERRORS0 + 4 * ch, value);
      if (!csr_error) fail($sformatf("the retired RD_ERRORS%0d still answers", ch));
      if (mem[ch].rd_beats != exp_rd_beats[ch])
        fail($sformatf(
             "channel %0d read %0d beats from DRAM, expected %0d",
             ch,
             mem[ch].rd_beats,
             exp_rd_beats[ch]
             ));
      if (mem[ch].wr_beats != exp_wr_beats[ch])
        fail($sformatf(
             "channel %0d wrote %0d beats to DRAM, expected %0d",
             ch,
             mem[ch].wr_beats,
             exp_wr_beats[ch]
             ));
    end
    if (irq_count < exp_irq_min) fail("no memory error event was raised");
    foreach (model[key]) begin
      int ch;
      longint unsigned addr;
      ch   = int'(key >> 40);
      addr = key & 64'hFF_FFFF_FFFF;
      if (mem[ch].read_beat(addr) !== model[key]) begin
        fail($sformatf("DRAM channel %0d at 0x%08x differs from the model", ch, addr));
      end
    end
    $display(
        "[tb] reads %0d/%0d/%0d, ring reads %0d, writes %0d chunk %0d ring, most reads in flight %0d and %0d",
        done_reads[RD_LINE], done_reads[RD_FABRIC], done_reads[RD_PROC], done_ring_rd,
        done_chunk_wr, done_ring_wr, mem[0].max_rd_outstanding, mem[1].max_rd_outstanding);
  endtask

  task automatic set_mix(int unsigned write_pct, int unsigned read_pct, int unsigned ready_pct);
    pct_chunk_wr = '{write_pct, write_pct};
    pct_ring_wr  = write_pct / 4;
    pct_ring_rd  = read_pct / 4;
    for (int s = 0; s < NUM_ST; s++) begin
      pct_chunk_rd[s] = read_pct;
      pct_ready[s] = ready_pct;
    end
    generate_traffic = 1'b1;
  endtask

  // Tests
  task automatic test_order();
    $display("[tb] random mix of every requester with consumer backpressure");
    set_mix(60, 60, 60);
    traffic(8000);
    $display("[tb] full read load with fast consumers");
    set_mix(20, 100, 95);
    traffic(6000);
    drain();
    for (int s = 0; s < NUM_ST; s++) begin
      if (done_reads[s] < 200)
        fail($sformatf("stream %0d finished only %0d reads", s, done_reads[s]));
    end
    $display("[tb] both chunk write ports taken in the same cycle %0d times", both_chunk_wr);
    if (both_chunk_wr < 20) fail("the two chunk write ports were rarely taken in the same cycle");
  endtask

  // A stalled stream must be refused only for want of landing space on its channel
  task automatic check_blocked(int s);
    int ch;
    int beats;
    if (!chunk_rd_valid[s]) begin
      fail($sformatf("stalled stream %0d has no request waiting", s));
    end else begin
      ch = int'(chunk_rd[s].chunk[0]);
      beats = int'(chunk_rd[s].last_beat) - int'(chunk_rd[s].first_beat) + 1;
      if (stream_held[s] + beats <= share[s]) begin
        fail(
            $sformatf(
            "stalled stream %0d refused with %0d of its %0d beats held", s, stream_held[s], share[s]
            ));
      end
      $display(
          "[tb] stalled stream %0d holds %0d and %0d beats in %0d requests, waits for %0d on channel %0d",
          s, stream_held_chan[s][0], stream_held_chan[s][1], stream_requests[s], beats, ch);
    end
  endtask

  task automatic test_stall();
    int unsigned earlier[NUM_ST];
    $display("[tb] line consumer stalled while the other streams run");
    set_mix(30, 80, 80);
    pct_ready[RD_LINE] = 0;
    traffic(500);
    earlier = done_reads;
    traffic(4000);
    if (done_reads[RD_LINE] != earlier[RD_LINE]) fail("the stalled line stream completed reads");
    if (done_reads[RD_FABRIC] - earlier[RD_FABRIC] < 300)
      fail($sformatf(
           "fabric completed only %0d reads beside the stall",
           done_reads[RD_FABRIC] - earlier[RD_FABRIC]
           ));
    if (done_reads[RD_PROC] - earlier[RD_PROC] < 300)
      fail($sformatf(
           "processor completed only %0d reads beside the stall",
           done_reads[RD_PROC] - earlier[RD_PROC]
           ));
    check_blocked(RD_LINE);
    $display("[tb] fabric stalled, line released");
    pct_ready[RD_LINE]   = 80;
    pct_ready[RD_FABRIC] = 0;
    traffic(2);
    earlier = done_reads;
    traffic(4000);
    if (done_reads[RD_FABRIC] != earlier[RD_FABRIC])
      fail("the stalled fabric stream completed reads");
    check_blocked(RD_FABRIC);
    if (done_reads[RD_LINE] - earlier[RD_LINE] < 300)
      fail("line did not recover beside the fabric stall");
    if (done_reads[RD_PROC] - earlier[RD_PROC] < 300)
      fail("processor stalled beside the fabric stall");
    drain();
  endtask

  task automatic test_errors();
    $display("[tb] error responses on reads and writes");
    set_mix(50, 60, 70);
    exp_irq_min = 1;
    traffic(12000);
    drain();
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (exp_rd_errors[ch] == 0 || exp_wr_errors[ch] == 0)
        fail($sformatf("channel %0d saw no read or no write error", ch));
    end
  endtask

  task automatic test_reset();
    for (int round = 0; round < 3; round++) begin
      int unsigned at;
      at = $urandom_range(3000, 500);
      $display("[tb] traffic, then reset after %0d cycles", at);
      set_mix(60, 70, 70);
      traffic(at);
      rst_n <= 1'b0;
      run   <= 1'b0;
      drop_requests();
      repeat (3) tick();
      clear_expectations();
      resync_model();
      for (int ch = 0; ch < NUM_CH; ch++) begin
        mem[ch].rd_beats = 0;
        mem[ch].wr_beats = 0;
      end
      // Hold requests on every port across the end of reset
      set_mix(100, 100, 100);
      choose_requests();
      rst_n <= 1'b1;
      tick();
      ram_ctl.init_start <= 1'b1;
      tick();
      ram_ctl.init_start <= 1'b0;
      while (!init_done) begin
        next_edge();
        check_stopped();
      end
      for (int ch = 0; ch < NUM_CH; ch++) begin
        csr_write(REG_CHUNK_BASE0 + 4 * ch, 32'(chunk_base[ch]));
        csr_write(REG_RING_BASE0 + 4 * ch, 32'(ring_base[ch]));
        next_edge();
        check_stopped();
      end
      // Start with requests already waiting, so the first cycle of run can take them
      run <= 1'b1;
      $display("[tb] restarted at cycle %0d", cycle);
    end
    set_mix(60, 70, 70);
    traffic(3000);
    drain();
  endtask

  // Measure DRAM beats per cycle over a window of steady traffic
  task automatic measure(string label, int unsigned cycles, output real read_rate,
                         output real write_rate);
    int unsigned rd_start[NUM_CH];
    int unsigned wr_start[NUM_CH];
    int unsigned port_start[NUM_CH];
    int unsigned both_start;
    traffic(1000);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      rd_start[ch]   = mem[ch].rd_beats;
      wr_start[ch]   = mem[ch].wr_beats;
      port_start[ch] = taken_chunk_wr[ch];
    end
    both_start = both_chunk_wr;
    traffic(cycles);
    read_rate  = 0.0;
    write_rate = 0.0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      read_rate += real'(mem[ch].rd_beats - rd_start[ch]) / real'(cycles);
      write_rate += real'(mem[ch].wr_beats - wr_start[ch]) / real'(cycles);
      port_rate[ch] = real'(taken_chunk_wr[ch] - port_start[ch]) / real'(cycles);
    end
    both_rate = real'(both_chunk_wr - both_start) / real'(cycles);
    $display("[tb] %s: %0.2f read and %0.2f write beats per cycle on both channels", label,
             read_rate, write_rate);
    if (write_rate > 0.0) begin
      $display(
          "[tb] %s: chunk write ports %0.2f and %0.2f beats per cycle, both in %0.0f%% of cycles",
          label, port_rate[0], port_rate[1], 100.0 * both_rate);
    end
  endtask

  task automatic test_throughput();
    real read_rate;
    real write_rate;
    real free_read;
    real free_write;
    whole_chunks = 1'b1;

    // One read beat per cycle on each channel, one stream per channel
    set_mix(0, 100, 100);
    pct_ring_rd = 0;
    pct_chunk_rd[RD_PROC] = 0;
    stream_channel[RD_LINE] = 0;
    stream_channel[RD_FABRIC] = 1;
    // A single stream holds at most its share of 96 beats, a little short of 60 cycles at one beat
    measure("line on channel 0, fabric on channel 1", 3000, read_rate, write_rate);
    if (read_rate < 1.8) fail($sformatf("reads reach only %0.2f beats per cycle", read_rate));
    stream_channel = '{-1, -1, -1};

    // One write beat per cycle on each channel from the two chunk write ports
    set_mix(100, 0, 100);
    pct_ring_wr = 0;
    measure("chunk writes on both ports", 3000, read_rate, write_rate);
    if (write_rate < 1.9) fail($sformatf("writes reach only %0.2f beats per cycle", write_rate));
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (port_rate[ch] < 0.95)
        fail($sformatf("chunk write port %0d takes only %0.2f beats per cycle", ch, port_rate[ch]));
    end
    if (both_rate < 0.9)
      fail($sformatf(
           "both chunk write ports were taken together in only %0.0f%% of cycles", 100.0 * both_rate
           ));

    // Ring writes share each channel with its chunk write port
    set_mix(100, 0, 100);
    pct_ring_wr = 100;
    measure("chunk writes on both ports with ring writes", 3000, read_rate, write_rate);
    if (write_rate < 1.9) fail($sformatf("writes reach only %0.2f beats per cycle", write_rate));
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (port_rate[ch] < 0.25)
        fail($sformatf(
             "chunk write port %0d takes only %0.2f beats per cycle beside ring writes",
             ch,
             port_rate[ch]
             ));
    end

    // Three streams walking chains, against two beats per cycle
    chain_order = 1'b1;
    set_mix(0, 100, 100);
    pct_ring_rd = 0;
    measure("three streams walking chains", 3000, read_rate, write_rate);
    if (read_rate < 1.0)
      fail($sformatf("three streams reach only %0.2f beats per cycle", read_rate));

    // Reads and writes together in batches of 16, against the 2.5 beats per cycle of the budget
    set_mix(100, 100, 100);
    pct_ring_wr = 100;
    pct_ring_rd = 0;
    measure("reads and writes together", 3000, read_rate, write_rate);
    if (read_rate < 1.0 || write_rate < 1.0 || read_rate + write_rate < 2.5) begin
      fail($sformatf(
           "reads and writes together reach only %0.2f and %0.2f beats per cycle",
           read_rate,
           write_rate
           ));
    end

    // The load of 64-byte packets at line rate both ways, half a write and a quarter of a read
    // request per cycle per channel, must pass as well against a DRAM that takes each of AR, AW
    // and W in only 80% of cycles
    whole_chunks = 1'b0;
    set_mix(50, 25, 100);
    pct_ring_wr = 0;
    pct_ring_rd = 0;
    pct_chunk_rd[RD_PROC] = 0;
    for (int pass = 0; pass < 2; pass++) begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        mem[ch].ar_ready_pct = (pass == 0) ? 100 : 80;
        mem[ch].aw_ready_pct = (pass == 0) ? 100 : 80;
        mem[ch].w_ready_pct  = (pass == 0) ? 100 : 80;
      end
      free_read  = read_rate;
      free_write = write_rate;
      measure((pass == 0) ? "line-rate load" : "line-rate load under DRAM backpressure", 4000,
              read_rate, write_rate);
    end
    // Read beats vary more between runs, with the random burst lengths and chunk choices
    if (read_rate < 0.90 * free_read || write_rate < 0.97 * free_write) begin
      fail($sformatf(
           "under DRAM backpressure reads and writes fall to %0.2f and %0.2f beats per cycle from %0.2f and %0.2f",
           read_rate,
           write_rate,
           free_read,
           free_write
           ));
    end
    drain();
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    int unsigned seed;
    cycle  = 0;
    errors = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "order";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    test_name = {"memport_", test_name};
    $display("[tb] %s starting", test_name);

    chunk_wr_valid = '0;
    ring_wr_valid  = 1'b0;
    ring_rd_valid  = 1'b0;
    chunk_rd_valid = '0;
    rd_data_ready  = '0;
    for (int ch = 0; ch < NUM_CH; ch++) chunk_wr[ch] = '0;
    ring_wr = '0;
    ring_rd = '0;
    for (int s = 0; s < NUM_ST; s++) chunk_rd[s] = '0;
    ram_ctl = '0;
    csr_req = '0;
    share[RD_LINE] = 96;
    share[RD_FABRIC] = 96;
    share[RD_PROC] = 64;
    clear_expectations();

    mem[0] = new(axi0, "mem0");
    mem[1] = new(axi1, "mem1");
    for (int ch = 0; ch < NUM_CH; ch++) begin
      mem[ch].rd_latency_min = 20;
      mem[ch].rd_latency_max = 60;
      mem[ch].ar_ready_pct = 75;
      mem[ch].aw_ready_pct = 75;
      mem[ch].w_ready_pct = 75;
      mem[ch].run();
    end

    if (test_name == "memport_throughput") begin
      // Run the channels at full speed over a pool large enough to keep reads and writes apart
      pool_chunks = MAX_POOL_CHUNKS;
      for (int ch = 0; ch < NUM_CH; ch++) begin
        mem[ch].ar_ready_pct = 100;
        mem[ch].aw_ready_pct = 100;
        mem[ch].w_ready_pct = 100;
        mem[ch].r_gap_pct = 0;
        mem[ch].r_switch_pct = 0;
      end
    end
    case (test_name)
      "memport_errors": setup_layout(30);
      "memport_throughput": setup_layout(0);
      default: setup_layout(6);
    endcase
    if (test_name == "memport_stall") begin
      share[RD_LINE]   = 64;
      share[RD_FABRIC] = 112;
      share[RD_PROC]   = 80;
    end
    setup_errors();
    preload();
    start_device();
    $display("[tb] running at cycle %0d", cycle);

    case (test_name)
      "memport_order": test_order();
      "memport_stall": test_stall();
      "memport_errors": test_errors();
      "memport_reset": test_reset();
      "memport_throughput": test_throughput();
      default: fail("unknown test");
    endcase
    final_checks();

    if (errors == 0) begin
      $display("PASS %s", test_name);
      $finish;
    end else begin
      $display("FAIL %s: %0d errors", test_name, errors);
      $fatal(1, "%s failed", test_name);
    end
  end

endmodule
