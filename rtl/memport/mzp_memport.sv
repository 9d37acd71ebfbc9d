// Memory port

module mzp_memport #(
    parameter mzp_pkg::mzp_cfg_t CFG = mzp_pkg::MZP_CFG_DEFAULT,
    parameter type CHUNK_WR_T = mzp_pkg::mzp_chunk_wr_t,
    parameter type RING_WR_T = mzp_pkg::mzp_ring_wr_t,
    parameter type WR_RSP_T = mzp_pkg::mzp_wr_rsp_t,
    parameter type RING_RD_T = mzp_pkg::mzp_ring_rd_t,
    parameter type RING_DATA_T = mzp_pkg::mzp_ring_data_t,
    parameter type CHUNK_RD_T = mzp_pkg::mzp_chunk_rd_t,
    parameter type RD_DATA_T = mzp_pkg::mzp_rd_data_t,
    parameter type CSR_REQ_T = mzp_pkg::mzp_csr_req_t,
    parameter type CSR_RSP_T = mzp_pkg::mzp_csr_rsp_t,
    parameter int unsigned RAM_ID_BASE = mzp_pkg::RAMID_MEMPORT_BASE,
    localparam int unsigned NUM_RAMS = 2,
    localparam int unsigned NUM_CHANNELS = 2,
    localparam int unsigned NUM_STREAMS = mzp_pkg::NUM_RD_SRC,
    localparam int unsigned ID_W = mzp_pkg::MEM_ID_W,
    localparam int unsigned ADDR_W = mzp_pkg::MEM_ADDR_W,
    localparam int unsigned DATA_W = mzp_pkg::MEM_DATA_W,
    localparam int unsigned STRB_W = mzp_pkg::MEM_STRB_W
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         run,
    input  mzp_pkg::mzp_ram_ctl_t                        ram_ctl,
    output mzp_pkg::mzp_ram_err_t                        ram_err  [NUM_RAMS],
    output logic                                         init_done,
    input  CSR_REQ_T                                     csr_req,
    output CSR_RSP_T                                     csr_rsp,
    output logic                  [mzp_pkg::NUM_IRQ-1:0] irq_evt,

    // Chunk writes from reassembly and their responses, one port per channel
    input  logic      [NUM_CHANNELS-1:0] chunk_wr_valid,
    output logic      [NUM_CHANNELS-1:0] chunk_wr_ready,
    input  CHUNK_WR_T                    chunk_wr          [NUM_CHANNELS],
    output logic      [NUM_CHANNELS-1:0] chunk_wr_rsp_valid,
    output WR_RSP_T                      chunk_wr_rsp      [NUM_CHANNELS],

    // Ring writes from the buffer manager and their responses per channel
    input  logic                        ring_wr_valid,
    output logic                        ring_wr_ready,
    input  RING_WR_T                    ring_wr,
    output logic     [NUM_CHANNELS-1:0] ring_wr_rsp_valid,
    output WR_RSP_T                     ring_wr_rsp      [NUM_CHANNELS],

    // Ring reads from the buffer manager
    input  logic       ring_rd_valid,
    output logic       ring_rd_ready,
    input  RING_RD_T   ring_rd,
    output logic       ring_data_valid,
    output RING_DATA_T ring_data,

    // Chunk reads from output segmentation, indexed by RD_LINE, RD_FABRIC and RD_PROC
    input  logic      [NUM_STREAMS-1:0] chunk_rd_valid,
    output logic      [NUM_STREAMS-1:0] chunk_rd_ready,
    input  CHUNK_RD_T                   chunk_rd      [NUM_STREAMS],
    output logic      [NUM_STREAMS-1:0] rd_data_valid,
    input  logic      [NUM_STREAMS-1:0] rd_data_ready,
    output RD_DATA_T                    rd_data       [NUM_STREAMS],

    // DRAM channel 0
    output logic [  ID_W-1:0] mem0_awid,
    output logic [ADDR_W-1:0] mem0_awaddr,
    output logic [       7:0] mem0_awlen,
    output logic [       2:0] mem0_awsize,
    output logic [       1:0] mem0_awburst,
    output logic              mem0_awvalid,
    input  logic              mem0_awready,
    output logic [DATA_W-1:0] mem0_wdata,
    output logic [STRB_W-1:0] mem0_wstrb,
    output logic              mem0_wlast,
    output logic              mem0_wvalid,
    input  logic              mem0_wready,
    input  logic [  ID_W-1:0] mem0_bid,
    input  logic [       1:0] mem0_bresp,
    input  logic              mem0_bvalid,
    output logic              mem0_bready,
    output logic [  ID_W-1:0] mem0_arid,
    output logic [ADDR_W-1:0] mem0_araddr,
    output logic [       7:0] mem0_arlen,
    output logic [       2:0] mem0_arsize,
    output logic [       1:0] mem0_arburst,
    output logic              mem0_arvalid,
    input  logic              mem0_arready,
    input  logic [  ID_W-1:0] mem0_rid,
    input  logic [DATA_W-1:0] mem0_rdata,
    input  logic [       1:0] mem0_rresp,
    input  logic              mem0_rlast,
    input  logic              mem0_rvalid,
    output logic              mem0_rready,

    // DRAM channel 1
    output logic [  ID_W-1:0] mem1_awid,
    output logic [ADDR_W-1:0] mem1_awaddr,
    output logic [       7:0] mem1_awlen,
    output logic [       2:0] mem1_awsize,
    output logic [       1:0] mem1_awburst,
    output logic              mem1_awvalid,
    input  logic              mem1_awready,
    output logic [DATA_W-1:0] mem1_wdata,
    output logic [STRB_W-1:0] mem1_wstrb,
    output logic              mem1_wlast,
    output logic              mem1_wvalid,
    input  logic              mem1_wready,
    input  logic [  ID_W-1:0] mem1_bid,
    input  logic [       1:0] mem1_bresp,
    input  logic              mem1_bvalid,
    output logic              mem1_bready,
    output logic [  ID_W-1:0] mem1_arid,
    output logic [ADDR_W-1:0] mem1_araddr,
    output logic [       7:0] mem1_arlen,
    output logic [       2:0] mem1_arsize,
    output logic [       1:0] mem1_arburst,
    output logic              mem1_arvalid,
    input  logic              mem1_arready,
    input  logic [  ID_W-1:0] mem1_rid,
    input  logic [DATA_W-1:0] mem1_rdata,
    input  logic [       1:0] mem1_rresp,
    input  logic              mem1_rlast,
    input  logic              mem1_rvalid,
    output logic              mem1_rready,

    // Statistics events: read beats and write responses with an error, per channel
    output mzp_pkg::mzp_stat_evt_t [1:0] stat_rd_err,
    output mzp_pkg::mzp_stat_evt_t [1:0] stat_wr_err
);

  import mzp_pkg::*;

  localparam int unsigned SLOT_W = $clog2(CFG.rob_beats);
  localparam int unsigned SHARE_W = $clog2(CFG.rob_beats) + 1;
  localparam int unsigned BATCH_W = 5;
  localparam int unsigned RING_SLOTS = 2;

  // Settings
  logic [NUM_CHANNELS-1:0][ADDR_W-1:0] chunk_base;
  logic [NUM_CHANNELS-1:0][ADDR_W-1:0] ring_base;
  logic [BATCH_W-1:0] rd_batch;
  logic [BATCH_W-1:0] wr_batch;
  logic [NUM_STREAMS-1:0][SHARE_W-1:0] share;
  logic share_pending;
  logic share_bad;
  logic [NUM_STREAMS-1:0][SLOT_W-1:0] region_first;
  logic [NUM_STREAMS-1:0][SLOT_W-1:0] region_last;

  // Write side per channel
  logic [NUM_CHANNELS-1:0] chan_chunk_wr_valid;
  logic [NUM_CHANNELS-1:0] chan_chunk_wr_ready;
  logic [NUM_CHANNELS-1:0][ADDR_W-1:0] chan_chunk_wr_addr;
  logic [NUM_CHANNELS-1:0] chan_ring_wr_valid;
  logic [NUM_CHANNELS-1:0] chan_ring_wr_ready;
  logic [NUM_CHANNELS-1:0][ADDR_W-1:0] chan_ring_wr_addr;
  logic [NUM_CHANNELS-1:0] chunk_wr_done;
  logic [NUM_CHANNELS-1:0] ring_wr_done;
  logic [NUM_CHANNELS-1:0] wr_done_err;

  // Read acceptance
  logic [NUM_STREAMS-1:0][1:0] request_len;
  logic [NUM_STREAMS-1:0] land_ok;
  logic [NUM_STREAMS-1:0][SLOT_W-1:0] land_slot;
  logic [NUM_CHANNELS-1:0][1:0] grant_index;
  logic [NUM_CHANNELS-1:0] accept;
  logic [NUM_CHANNELS-1:0] chan_rd_ready;
  logic [NUM_CHANNELS-1:0][ADDR_W-1:0] chan_rd_addr;
  logic [NUM_CHANNELS-1:0][1:0] chan_rd_len;
  logic [NUM_CHANNELS-1:0] chan_rd_ring;
  logic [NUM_CHANNELS-1:0][1:0] chan_rd_stream;
  logic [NUM_CHANNELS-1:0][SLOT_W-1:0] chan_rd_slot;
  logic [NUM_CHANNELS-1:0] reserve_valid;

  // Returned beats
  logic [NUM_CHANNELS-1:0] beat_valid;
  logic [NUM_CHANNELS-1:0] beat_ring;
  logic [NUM_CHANNELS-1:0][SLOT_W-1:0] beat_slot;
  logic [NUM_CHANNELS-1:0][DATA_W-1:0] beat_data;
  logic [NUM_CHANNELS-1:0] beat_err;
  logic [NUM_CHANNELS-1:0] rob_beat_valid;
  logic [NUM_CHANNELS-1:0] beat_ready;

  // Ring landing slots per channel
  logic [NUM_CHANNELS-1:0] ring_tail;
  logic [NUM_CHANNELS-1:0][1:0] ring_used;
  logic [NUM_CHANNELS-1:0] ring_take;

  // Reorder buffer outputs
  logic [NUM_STREAMS-1:0][DATA_W-1:0] out_data;
  logic [NUM_STREAMS-1:0] out_err;
  logic [NUM_STREAMS-1:0] out_last;

  // Counter events
  logic [NUM_CHANNELS-1:0] rd_beat_evt;
  logic [NUM_CHANNELS-1:0] rd_err_evt;
  logic [NUM_CHANNELS-1:0] wr_beat_evt;
  logic [NUM_CHANNELS-1:0] wr_err_evt;

  // AXI4 signals per channel
  logic [NUM_CHANNELS-1:0][ID_W-1:0] awid;
  logic [NUM_CHANNELS-1:0][ADDR_W-1:0] awaddr;
  logic [NUM_CHANNELS-1:0][7:0] awlen;
  logic [NUM_CHANNELS-1:0][2:0] awsize;
  logic [NUM_CHANNELS-1:0][1:0] awburst;
  logic [NUM_CHANNELS-1:0] awvalid;
  logic [NUM_CHANNELS-1:0] awready;
  logic [NUM_CHANNELS-1:0][DATA_W-1:0] wdata;
  logic [NUM_CHANNELS-1:0][STRB_W-1:0] wstrb;
  logic [NUM_CHANNELS-1:0] wlast;
  logic [NUM_CHANNELS-1:0] wvalid;
  logic [NUM_CHANNELS-1:0] wready;
  logic [NUM_CHANNELS-1:0][ID_W-1:0] bid;
  logic [NUM_CHANNELS-1:0][1:0] bresp;
  logic [NUM_CHANNELS-1:0] bvalid;
  logic [NUM_CHANNELS-1:0] bready;
  logic [NUM_CHANNELS-1:0][ID_W-1:0] arid;
  logic [NUM_CHANNELS-1:0][ADDR_W-1:0] araddr;
  logic [NUM_CHANNELS-1:0][7:0] arlen;
  logic [NUM_CHANNELS-1:0][2:0] arsize;
  logic [NUM_CHANNELS-1:0][1:0] arburst;
  logic [NUM_CHANNELS-1:0] arvalid;
  logic [NUM_CHANNELS-1:0] arready;
  logic [NUM_CHANNELS-1:0][ID_W-1:0] rid;
  logic [NUM_CHANNELS-1:0][DATA_W-1:0] rdata;
  logic [NUM_CHANNELS-1:0][1:0] rresp;
  logic [NUM_CHANNELS-1:0] rlast;
  logic [NUM_CHANNELS-1:0] rvalid;
  logic [NUM_CHANNELS-1:0] rready;

  mzp_memport_regs #(
      .CFG      (CFG),
      .CSR_REQ_T(CSR_REQ_T),
      .CSR_RSP_T(CSR_RSP_T)
  ) u_regs (
      .clk          (clk),
      .rst_n        (rst_n),
      .csr_req      (csr_req),
      .csr_rsp      (csr_rsp),
      .chunk_base   (chunk_base),
      .ring_base    (ring_base),
      .rd_batch     (rd_batch),
      .wr_batch     (wr_batch),
      .share        (share),
      .share_pending(share_pending),
      .share_bad    (share_bad),
      .rd_beat_evt  (rd_beat_evt),
      .wr_beat_evt  (wr_beat_evt)
  );

  // Route chunk writes by port and ring writes by their channel
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      chan_chunk_wr_valid[c] = chunk_wr_valid[c];
      chan_chunk_wr_addr[c] = chunk_base[c] +
          ADDR_W'({chunk_wr[c].chunk[CHUNK_W-1:1], chunk_wr[c].beat, 6'h00});
      chan_ring_wr_valid[c] = ring_wr_valid && (ring_wr.chan == 1'(c));
      chan_ring_wr_addr[c] = ring_base[c] + ADDR_W'({ring_wr.ring_beat, 6'h00});
    end
  end

  assign chunk_wr_ready = chan_chunk_wr_ready;
  assign ring_wr_ready  = chan_ring_wr_ready[ring_wr.chan];

  // Answer writes per channel
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      chunk_wr_rsp_valid[c] = chunk_wr_done[c];
      chunk_wr_rsp[c] = '0;
      chunk_wr_rsp[c].chan = 1'(c);
      chunk_wr_rsp[c].err = chunk_wr_done[c] && wr_done_err[c];
      ring_wr_rsp_valid[c] = ring_wr_done[c];
      ring_wr_rsp[c] = '0;
      ring_wr_rsp[c].chan = 1'(c);
      ring_wr_rsp[c].err = ring_wr_done[c] && wr_done_err[c];
    end
  end

  mzp_memport_accept #(
      .CHUNK_RD_T(CHUNK_RD_T),
      .RING_RD_T (RING_RD_T),
      .SLOT_W    (SLOT_W),
      .RING_SLOTS(RING_SLOTS)
  ) u_accept (
      .clk           (clk),
      .rst_n         (rst_n),
      .run           (run),
      .chunk_base    (chunk_base),
      .ring_base     (ring_base),
      .chunk_rd_valid(chunk_rd_valid),
      .chunk_rd_ready(chunk_rd_ready),
      .chunk_rd      (chunk_rd),
      .ring_rd_valid (ring_rd_valid),
      .ring_rd_ready (ring_rd_ready),
      .ring_rd       (ring_rd),
      .request_len   (request_len),
      .land_ok       (land_ok),
      .land_slot     (land_slot),
      .ring_used     (ring_used),
      .ring_tail     (ring_tail),
      .reserve_valid (reserve_valid),
      .grant_index   (grant_index),
      .accept        (accept),
      .chan_rd_ready (chan_rd_ready),
      .chan_rd_addr  (chan_rd_addr),
      .chan_rd_len   (chan_rd_len),
      .chan_rd_ring  (chan_rd_ring),
      .chan_rd_stream(chan_rd_stream),
      .chan_rd_slot  (chan_rd_slot)
  );

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_chan
    mzp_memport_chan #(
        .CFG    (CFG),
        .SLOT_W (SLOT_W),
        .BATCH_W(BATCH_W)
    ) u_chan (
        .clk           (clk),
        .rst_n         (rst_n),
        .run           (run),
        .rd_batch      (rd_batch),
        .wr_batch      (wr_batch),
        .region_first  (region_first),
        .region_last   (region_last),
        .chunk_wr_valid(chan_chunk_wr_valid[c]),
        .chunk_wr_ready(chan_chunk_wr_ready[c]),
        .chunk_wr_addr (chan_chunk_wr_addr[c]),
        .chunk_wr_data (chunk_wr[c].data),
        .chunk_wr_strb (chunk_wr[c].strb),
        .ring_wr_valid (chan_ring_wr_valid[c]),
        .ring_wr_ready (chan_ring_wr_ready[c]),
        .ring_wr_addr  (chan_ring_wr_addr[c]),
        .ring_wr_data  (ring_wr.data),
        .chunk_wr_done (chunk_wr_done[c]),
        .ring_wr_done  (ring_wr_done[c]),
        .wr_done_err   (wr_done_err[c]),
        .rd_valid      (accept[c]),
        .rd_ready      (chan_rd_ready[c]),
        .rd_addr       (chan_rd_addr[c]),
        .rd_len        (chan_rd_len[c]),
        .rd_ring       (chan_rd_ring[c]),
        .rd_stream     (chan_rd_stream[c]),
        .rd_slot       (chan_rd_slot[c]),
        .beat_ready    (beat_ready[c]),
        .beat_valid    (beat_valid[c]),
        .beat_ring     (beat_ring[c]),
        .beat_slot     (beat_slot[c]),
        .beat_data     (beat_data[c]),
        .beat_err      (beat_err[c]),
        .wr_beat_evt   (wr_beat_evt[c]),
        .wr_err_evt    (wr_err_evt[c]),
        .rd_beat_evt   (rd_beat_evt[c]),
        .rd_err_evt    (rd_err_evt[c]),
        .awid          (awid[c]),
        .awaddr        (awaddr[c]),
        .awlen         (awlen[c]),
        .awsize        (awsize[c]),
        .awburst       (awburst[c]),
        .awvalid       (awvalid[c]),
        .awready       (awready[c]),
        .wdata         (wdata[c]),
        .wstrb         (wstrb[c]),
        .wlast         (wlast[c]),
        .wvalid        (wvalid[c]),
        .wready        (wready[c]),
        .bid           (bid[c]),
        .bresp         (bresp[c]),
        .bvalid        (bvalid[c]),
        .bready        (bready[c]),
        .arid          (arid[c]),
        .araddr        (araddr[c]),
        .arlen         (arlen[c]),
        .arsize        (arsize[c]),
        .arburst       (arburst[c]),
        .arvalid       (arvalid[c]),
        .arready       (arready[c]),
        .rid           (rid[c]),
        .rdata         (rdata[c]),
        .rresp         (rresp[c]),
        .rlast         (rlast[c]),
        .rvalid        (rvalid[c]),
        .rready        (rready[c])
    );
  end

  assign rob_beat_valid = beat_valid & ~beat_ring;

  mzp_memport_rob #(
      .CFG        (CFG),
      .RAM_ID_BASE(RAM_ID_BASE)
  ) u_rob (
      .clk           (clk),
      .rst_n         (rst_n),
      .ram_ctl       (ram_ctl),
      .ram_err       (ram_err),
      .init_done     (init_done),
      .share         (share),
      .share_pending (share_pending),
      .share_bad     (share_bad),
      .region_first  (region_first),
      .region_last   (region_last),
      .request_len   (request_len),
      .land_ok       (land_ok),
      .land_slot     (land_slot),
      .reserve_valid (reserve_valid),
      .reserve_stream(grant_index),
      .reserve_len   (chan_rd_len),
      .beat_ready    (beat_ready),
      .beat_valid    (rob_beat_valid),
      .beat_slot     (beat_slot),
      .beat_data     (beat_data),
      .beat_err      (beat_err),
      .out_valid     (rd_data_valid),
      .out_ready     (rd_data_ready),
      .out_data      (out_data),
      .out_err       (out_err),
      .out_last      (out_last)
  );

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      rd_data[s] = '0;
      rd_data[s].data = out_data[s];
      rd_data[s].err = out_err[s];
      rd_data[s].last = out_last[s];
    end
  end

  // Land fill reads apart from the reorder buffer
  assign ring_take = accept & chan_rd_ring;

  mzp_memport_ring #(
      .RING_DATA_T(RING_DATA_T),
      .SLOT_W     (SLOT_W),
      .RING_SLOTS (RING_SLOTS)
  ) u_ring (
      .clk            (clk),
      .rst_n          (rst_n),
      .take           (ring_take),
      .ring_used      (ring_used),
      .ring_tail      (ring_tail),
      .beat_valid     (beat_valid),
      .beat_ring      (beat_ring),
      .beat_slot      (beat_slot),
      .beat_data      (beat_data),
      .beat_err       (beat_err),
      .ring_data_valid(ring_data_valid),
      .ring_data      (ring_data)
  );

  // Raise the memory error event on any error response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_evt <= '0;
    end else begin
      irq_evt <= '0;
      irq_evt[IRQ_MEM_ERR] <= |{rd_err_evt, wr_err_evt};
    end
  end

  // Connect channel 0
  assign mem0_awid = awid[0];
  assign mem0_awaddr = awaddr[0];
  assign mem0_awlen = awlen[0];
  assign mem0_awsize = awsize[0];
  assign mem0_awburst = awburst[0];
  assign mem0_awvalid = awvalid[0];
  assign awready[0] = mem0_awready;
  assign mem0_wdata = wdata[0];
  assign mem0_wstrb = wstrb[0];
  assign mem0_wlast = wlast[0];
  assign mem0_wvalid = wvalid[0];
  assign wready[0] = mem0_wready;
  assign bid[0] = mem0_bid;
  assign bresp[0] = mem0_bresp;
  assign bvalid[0] = mem0_bvalid;
  assign mem0_bready = bready[0];
  assign mem0_arid = arid[0];
  assign mem0_araddr = araddr[0];
  assign mem0_arlen = arlen[0];
  assign mem0_arsize = arsize[0];
  assign mem0_arburst = arburst[0];
  assign mem0_arvalid = arvalid[0];
  assign arready[0] = mem0_arready;
  assign rid[0] = mem0_rid;
  assign rdata[0] = mem0_rdata;
  assign rresp[0] = mem0_rresp;
  assign rlast[0] = mem0_rlast;
  assign rvalid[0] = mem0_rvalid;
  assign mem0_rready = rready[0];

  // Connect channel 1
  assign mem1_awid = awid[1];
  assign mem1_awaddr = awaddr[1];
  assign mem1_awlen = awlen[1];
  assign mem1_awsize = awsize[1];
  assign mem1_awburst = awburst[1];
  assign mem1_awvalid = awvalid[1];
  assign awready[1] = mem1_awready;
  assign mem1_wdata = wdata[1];
  assign mem1_wstrb = wstrb[1];
  assign mem1_wlast = wlast[1];
  assign mem1_wvalid = wvalid[1];
  assign wready[1] = mem1_wready;
  assign bid[1] = mem1_bid;
  assign bresp[1] = mem1_bresp;
  assign bvalid[1] = mem1_bvalid;
  assign mem1_bready = bready[1];
  assign mem1_arid = arid[1];
  assign mem1_araddr = araddr[1];
  assign mem1_arlen = arlen[1];
  assign mem1_arsize = arsize[1];
  assign mem1_arburst = arburst[1];
  assign mem1_arvalid = arvalid[1];
  assign arready[1] = mem1_arready;
  assign rid[1] = mem1_rid;
  assign rdata[1] = mem1_rdata;
  assign rresp[1] = mem1_rresp;
  assign rlast[1] = mem1_rlast;
  assign rvalid[1] = mem1_rvalid;
  assign mem1_rready = rready[1];

  // Report the error responses to the statistics
  always_comb begin
    stat_rd_err = '0;
    stat_wr_err = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      stat_rd_err[c].packets = mzp_pkg::STAT_EVT_PKTS_W'(rd_err_evt[c]);
      stat_wr_err[c].packets = mzp_pkg::STAT_EVT_PKTS_W'(wr_err_evt[c]);
    end
  end

  // Assertions

  // Keep these copies outside the loop, because Verilator takes $stable of a signal declared
  // inside a generate loop from the wrong iteration.
  CHUNK_RD_T [NUM_STREAMS-1:0] request_held;
  RD_DATA_T  [NUM_STREAMS-1:0] response_held;

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_assert_stream
    assign request_held[s]  = chunk_rd[s];
    assign response_held[s] = rd_data[s];
    a_rd_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        chunk_rd_valid[s] && !chunk_rd_ready[s] |=> chunk_rd_valid[s] && $stable(
        request_held[s]
    ));
    a_rd_beats :
    assert property (@(posedge clk) disable iff (!rst_n)
        chunk_rd_valid[s] |-> chunk_rd[s].first_beat <= chunk_rd[s].last_beat);
    a_data_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_data_valid[s] && !rd_data_ready[s] |=> rd_data_valid[s] && $stable(
        response_held[s]
    ));
    a_rd_held :
    assert property (@(posedge clk) disable iff (!rst_n) !run |-> !chunk_rd_ready[s]);
  end
  a_ring_wr_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      ring_wr_valid && !ring_wr_ready |=> ring_wr_valid && $stable(
      ring_wr
  ));
  a_ring_rd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      ring_rd_valid && !ring_rd_ready |=> ring_rd_valid && $stable(
      ring_rd
  ));
  a_held_in_stop :
  assert property (@(posedge clk) disable iff (!rst_n)
      !run |-> chunk_wr_ready == '0 && !ring_wr_ready && !ring_rd_ready);

  CHUNK_WR_T [NUM_CHANNELS-1:0] write_held;

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_assert_chan
    assign write_held[c] = chunk_wr[c];
    a_chunk_wr_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        chunk_wr_valid[c] && !chunk_wr_ready[c] |=> chunk_wr_valid[c] && $stable(
        write_held[c]
    ));
    a_chunk_wr_channel :
    assert property (@(posedge clk) disable iff (!rst_n)
        chunk_wr_valid[c] |-> chunk_wr[c].chunk[0] == 1'(c))
    else $error("mzp_memport: chunk %0d written on the port of channel %0d", chunk_wr[c].chunk, c);
  end

endmodule
