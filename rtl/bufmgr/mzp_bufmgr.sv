// Buffer manager

module mzp_bufmgr #(
    parameter mzp_pkg::mzp_cfg_t CFG = mzp_pkg::MZP_CFG_DEFAULT,
    parameter type ALLOC_REQ_T = mzp_pkg::mzp_alloc_req_t,
    parameter type ALLOC_RSP_T = mzp_pkg::mzp_alloc_rsp_t,
    parameter type COUNT_WR_T = mzp_pkg::mzp_count_wr_t,
    parameter type RELEASE_T = mzp_pkg::mzp_release_t,
    parameter type LINK_RD_T = mzp_pkg::mzp_link_rd_t,
    parameter type LINK_RSP_T = mzp_pkg::mzp_link_rsp_t,
    parameter type RING_WR_T = mzp_pkg::mzp_ring_wr_t,
    parameter type WR_RSP_T = mzp_pkg::mzp_wr_rsp_t,
    parameter type RING_RD_T = mzp_pkg::mzp_ring_rd_t,
    parameter type RING_DATA_T = mzp_pkg::mzp_ring_data_t,
    parameter type STATUS_T = mzp_pkg::mzp_buf_status_t,
    parameter int unsigned RAM_ID_BASE = mzp_pkg::RAMID_BUFMGR_BASE,
    localparam int unsigned NUM_RAMS = 5
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         run,
    input  mzp_pkg::mzp_ram_ctl_t                        ram_ctl,
    output mzp_pkg::mzp_ram_err_t                        ram_err  [NUM_RAMS],
    output logic                                         init_done,
    input  mzp_pkg::mzp_csr_req_t                        csr_req,
    output mzp_pkg::mzp_csr_rsp_t                        csr_rsp,
    output logic                  [mzp_pkg::NUM_IRQ-1:0] irq_evt,

    // Allocation
    input  logic       alloc_req_valid,
    output logic       alloc_req_ready,
    input  ALLOC_REQ_T alloc_req,
    output logic       alloc_rsp_valid,
    output ALLOC_RSP_T alloc_rsp,

    // Copy counts and releases
    input  logic                                 count_wr_valid,
    output logic                                 count_wr_ready,
    input  COUNT_WR_T                            count_wr,
    input  logic      [mzp_pkg::NUM_REL_SRC-1:0] rel_valid,
    output logic      [mzp_pkg::NUM_REL_SRC-1:0] rel_ready,
    input  RELEASE_T                             rel           [mzp_pkg::NUM_REL_SRC],

    // Link reads
    input  logic      link_rd_valid,
    output logic      link_rd_ready,
    input  LINK_RD_T  link_rd,
    output logic      link_rsp_valid,
    output LINK_RSP_T link_rsp,

    // Free-list rings through the memory port
    output logic             ring_wr_valid,
    input  logic             ring_wr_ready,
    output RING_WR_T         ring_wr,
    input  logic       [1:0] ring_wr_rsp_valid,
    input  WR_RSP_T          ring_wr_rsp      [2],
    output logic             ring_rd_valid,
    input  logic             ring_rd_ready,
    output RING_RD_T         ring_rd,
    input  logic             ring_data_valid,
    input  RING_DATA_T       ring_data,

    // Free chunks for admission
    output STATUS_T buf_status,

    // Statistics events: leaked chunks, ring write and read errors, releases of a zero count
    output mzp_pkg::mzp_stat_evt_t stat_leak,
    output mzp_pkg::mzp_stat_evt_t stat_ring_wr_err,
    output mzp_pkg::mzp_stat_evt_t stat_ring_rd_err,
    output mzp_pkg::mzp_stat_evt_t stat_underflow
);

  import mzp_pkg::*;

  localparam int unsigned FREE_W = CHUNK_W + 1;
  localparam int unsigned CACHE_W = $clog2(CFG.free_cache_depth + 3);
  localparam int unsigned THRESH_W = (CACHE_W > 10) ? CACHE_W : 10;
  localparam int unsigned RING_BEATS = CFG.num_chunks / 64;
  localparam int unsigned BEAT_W = $clog2(RING_BEATS);

  // RAM numbering inside the unit
  localparam int unsigned RAM_CACHE0 = 0;
  localparam int unsigned RAM_LINK0 = 2;
  localparam int unsigned RAM_COUNT = 4;

  logic [THRESH_W-1:0] fill_low;
  logic [THRESH_W-1:0] spill_high;
  logic [FREE_W-1:0] reserve[2];
  logic [3:0] spill_retry;

  logic [1:0] chan_init_done;
  logic link_init_done;
  logic count_init_done;
  mzp_ram_err_t link_ram_err[2];

  logic [1:0] take_valid;
  logic [1:0] take;
  mzp_chunk_t take_chunk[2];
  logic [1:0] ret_valid;
  logic [1:0] ret_ready;
  mzp_chunk_t ret_chunk[2];

  logic [1:0] spill_valid;
  logic [1:0] spill_ready;
  logic [BEAT_W-1:0] spill_beat[2];
  logic [MEM_DATA_W-1:0] spill_data[2];
  logic [1:0] fill_valid;
  logic [1:0] fill_ready;
  logic [BEAT_W-1:0] fill_beat[2];
  logic spill_pick;
  logic fill_pick;

  logic [FREE_W-1:0] free_count[2];
  logic [CACHE_W-1:0] cached[2];
  logic [FREE_W-1:0] ring_entries[2];
  logic [BEAT_W:0] bad_beats[2];
  logic [1:0] chan_leak;
  logic [6:0] chan_leak_amount[2];
  logic [1:0] spill_event;
  logic [1:0] fill_event;
  logic [1:0] wr_err_event;
  logic [1:0] rd_err_event;

  logic free_valid;
  logic free_ready;
  mzp_chunk_t free_head;
  mzp_nchunk_t free_nchunks;
  logic count_leak;
  mzp_nchunk_t count_leak_nchunks;
  logic walk_leak;
  logic [NCHUNK_W:0] walk_leak_nchunks;
  logic underflow_event;

  logic alloc_chan;
  logic alloc_refuse;
  logic alloc_fire;
  logic alloc_grant;
  logic [FREE_W-1:0] chained;
  logic [FREE_W-1:0] leaked;

  assign init_done = &chan_init_done && link_init_done && count_init_done;

  // Registers
  mzp_bufmgr_regs #(
      .CFG(CFG)
  ) u_regs (
      .clk         (clk),
      .rst_n       (rst_n),
      .csr_req     (csr_req),
      .csr_rsp     (csr_rsp),
      .fill_low    (fill_low),
      .spill_high  (spill_high),
      .reserve     (reserve),
      .spill_retry (spill_retry),
      .free_count  (free_count),
      .cached      (cached),
      .ring_entries(ring_entries),
      .bad_beats   (bad_beats),
      .chained     (chained),
      .leaked      (leaked),
      .spill_event (spill_event),
      .fill_event  (fill_event)
  );

  // Free lists of both channels
  for (genvar c = 0; c < 2; c++) begin : g_chan
    mzp_bufmgr_chan #(
        .CFG   (CFG),
        .CHAN  (c),
        .RAM_ID(RAM_ID_BASE + RAM_CACHE0 + c)
    ) u_chan (
        .clk            (clk),
        .rst_n          (rst_n),
        .run            (run),
        .ram_ctl        (ram_ctl),
        .ram_err        (ram_err[RAM_CACHE0+c]),
        .init_done      (chan_init_done[c]),
        .fill_low       (fill_low),
        .spill_high     (spill_high),
        .spill_retry    (spill_retry),
        .take_valid     (take_valid[c]),
        .take           (take[c]),
        .take_chunk     (take_chunk[c]),
        .ret_valid      (ret_valid[c]),
        .ret_ready      (ret_ready[c]),
        .ret_chunk      (ret_chunk[c]),
        .spill_valid    (spill_valid[c]),
        .spill_ready    (spill_ready[c]),
        .spill_beat     (spill_beat[c]),
        .spill_data     (spill_data[c]),
        .spill_rsp_valid(ring_wr_rsp_valid[c]),
        .spill_rsp_err  (ring_wr_rsp[c].err),
        .fill_valid     (fill_valid[c]),
        .fill_ready     (fill_ready[c]),
        .fill_beat      (fill_beat[c]),
        .fill_data_valid(ring_data_valid && (ring_data.chan == 1'(c))),
        .fill_data      (ring_data.data),
        .fill_data_err  (ring_data.err),
        .free_count     (free_count[c]),
        .cached         (cached[c]),
        .ring_entries   (ring_entries[c]),
        .bad_beats      (bad_beats[c]),
        .leak_event     (chan_leak[c]),
        .leak_amount    (chan_leak_amount[c]),
        .spill_event    (spill_event[c]),
        .fill_event     (fill_event[c]),
        .wr_err_event   (wr_err_event[c]),
        .rd_err_event   (rd_err_event[c])
    );
  end

  // Share the ring ports, holding a channel until its transfer is taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spill_pick <= 1'b0;
      fill_pick  <= 1'b0;
    end else begin
      if (!(ring_wr_valid && !ring_wr_ready)) begin
        spill_pick <= spill_valid[1] && (!spill_valid[0] || !spill_pick);
      end
      if (!(ring_rd_valid && !ring_rd_ready)) begin
        fill_pick <= fill_valid[1] && (!fill_valid[0] || !fill_pick);
      end
    end
  end

  assign ring_wr_valid  = spill_valid[spill_pick];
  assign spill_ready[0] = ring_wr_ready && !spill_pick;
  assign spill_ready[1] = ring_wr_ready && spill_pick;
  always_comb begin
    ring_wr = '0;
    ring_wr.chan = spill_pick;
    ring_wr.ring_beat = 15'(spill_beat[spill_pick]);
    ring_wr.data = spill_data[spill_pick];
  end

  assign ring_rd_valid = fill_valid[fill_pick];
  assign fill_ready[0] = ring_rd_ready && !fill_pick;
  assign fill_ready[1] = ring_rd_ready && fill_pick;
  always_comb begin
    ring_rd = '0;
    ring_rd.chan = fill_pick;
    ring_rd.ring_beat = 15'(fill_beat[fill_pick]);
  end

  // Allocation: a first chunk goes to the channel with more free chunks
  always_comb begin
    if (alloc_req.first) begin
      alloc_chan   = (free_count[1] > free_count[0]);
      alloc_refuse = (free_count[alloc_chan] <= reserve[alloc_chan]);
    end else begin
      alloc_chan   = !alloc_req.prev[0];
      alloc_refuse = (free_count[alloc_chan] == '0);
    end
  end

  assign alloc_grant = take_valid[alloc_chan] && !alloc_refuse;
  assign alloc_req_ready = run && init_done && (alloc_refuse || take_valid[alloc_chan]);
  assign alloc_fire = alloc_req_valid && alloc_req_ready;
  assign take[0] = alloc_fire && alloc_grant && !alloc_chan;
  assign take[1] = alloc_fire && alloc_grant && alloc_chan;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_rsp_valid <= 1'b0;
      alloc_rsp       <= '0;
    end else begin
      alloc_rsp_valid <= alloc_fire;
      if (alloc_fire) begin
        alloc_rsp.ok    <= alloc_grant;
        alloc_rsp.chunk <= alloc_grant ? take_chunk[alloc_chan] : '0;
      end
    end
  end

  // Copy counts and releases
  mzp_bufmgr_count #(
      .CFG       (CFG),
      .COUNT_WR_T(COUNT_WR_T),
      .RELEASE_T (RELEASE_T),
      .RAM_ID    (RAM_ID_BASE + RAM_COUNT)
  ) u_count (
      .clk            (clk),
      .rst_n          (rst_n),
      .run            (run),
      .ram_ctl        (ram_ctl),
      .ram_err        (ram_err[RAM_COUNT]),
      .init_done      (count_init_done),
      .count_wr_valid (count_wr_valid),
      .count_wr_ready (count_wr_ready),
      .count_wr       (count_wr),
      .rel_valid      (rel_valid),
      .rel_ready      (rel_ready),
      .rel            (rel),
      .free_valid     (free_valid),
      .free_ready     (free_ready),
      .free_head      (free_head),
      .free_nchunks   (free_nchunks),
      .leak_valid     (count_leak),
      .leak_nchunks   (count_leak_nchunks),
      .underflow_event(underflow_event)
  );

  // Link table and chain walk
  mzp_bufmgr_link #(
      .CFG       (CFG),
      .LINK_RD_T (LINK_RD_T),
      .LINK_RSP_T(LINK_RSP_T),
      .RAM_ID    (RAM_ID_BASE + RAM_LINK0)
  ) u_link (
      .clk           (clk),
      .rst_n         (rst_n),
      .run           (run),
      .ram_ctl       (ram_ctl),
      .ram_err       (link_ram_err),
      .init_done     (link_init_done),
      .link_wr       (alloc_fire && alloc_grant && !alloc_req.first),
      .link_wr_chunk (alloc_req.prev),
      .link_wr_next  (take_chunk[alloc_chan]),
      .link_rd_valid (link_rd_valid),
      .link_rd_ready (link_rd_ready),
      .link_rd       (link_rd),
      .link_rsp_valid(link_rsp_valid),
      .link_rsp      (link_rsp),
      .free_valid    (free_valid),
      .free_ready    (free_ready),
      .free_head     (free_head),
      .free_nchunks  (free_nchunks),
      .ret_valid     (ret_valid),
      .ret_ready     (ret_ready),
      .ret_chunk     (ret_chunk),
      .leak_valid    (walk_leak),
      .leak_nchunks  (walk_leak_nchunks)
  );

  assign ram_err[RAM_LINK0]   = link_ram_err[0];
  assign ram_err[RAM_LINK0+1] = link_ram_err[1];

  // Chained and leaked chunks
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chained <= '0;
      leaked  <= '0;
    end else begin
      chained <= chained + FREE_W'(take[0]) + FREE_W'(take[1])
          - FREE_W'(ret_valid[0] && ret_ready[0]) - FREE_W'(ret_valid[1] && ret_ready[1])
          - (count_leak ? FREE_W'(count_leak_nchunks) : '0)
          - (walk_leak ? FREE_W'(walk_leak_nchunks) : '0);
      leaked <= leaked
          + (count_leak ? FREE_W'(count_leak_nchunks) : '0)
          + (walk_leak ? FREE_W'(walk_leak_nchunks) : '0)
          + FREE_W'(chan_leak_amount[0]) + FREE_W'(chan_leak_amount[1]);
    end
  end

  // Report leaks and errors to the statistics
  always_comb begin
    stat_leak = '0;
    stat_ring_wr_err = '0;
    stat_ring_rd_err = '0;
    stat_underflow = '0;
    stat_leak.packets = STAT_EVT_PKTS_W'((count_leak ? FREE_W'(count_leak_nchunks) : '0)
        + (walk_leak ? FREE_W'(walk_leak_nchunks) : '0)
        + FREE_W'(chan_leak_amount[0]) + FREE_W'(chan_leak_amount[1]));
    stat_ring_wr_err.packets = STAT_EVT_PKTS_W'(wr_err_event[0]) + STAT_EVT_PKTS_W'(wr_err_event[1]);
    stat_ring_rd_err.packets = STAT_EVT_PKTS_W'(rd_err_event[0]) + STAT_EVT_PKTS_W'(rd_err_event[1]);
    stat_underflow.packets = STAT_EVT_PKTS_W'(underflow_event);
  end

  // Status and events
  always_comb begin
    buf_status = '0;
    buf_status.free_chan0 = free_count[0];
    buf_status.free_chan1 = free_count[1];
  end

  always_comb begin
    irq_evt = '0;
    irq_evt[IRQ_BUF_LEAK] = |chan_leak || count_leak || walk_leak;
    irq_evt[IRQ_MEM_ERR] = |wr_err_event || |rd_err_event;
  end

  // Assertions
  a_alloc_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      alloc_req_valid && !alloc_req_ready
  ) |-> alloc_req_valid && $stable(
      alloc_req
  ));
  a_no_ready_before_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      !run |-> !alloc_req_ready && !count_wr_ready && rel_ready == '0 && !link_rd_ready);
  a_ring_wr_stable :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      ring_wr_valid && !ring_wr_ready
  ) |-> ring_wr_valid && $stable(
      ring_wr
  ));
  a_ring_rd_stable :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      ring_rd_valid && !ring_rd_ready
  ) |-> ring_rd_valid && $stable(
      ring_rd
  ));
  a_chunk_conservation :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(free_count[0]) + 32'(free_count[1]) + 32'(chained) + 32'(leaked) == CFG.num_chunks)
  else
    $error(
        "mzp_bufmgr: free %0d + %0d, chained %0d, leaked %0d",
        free_count[0],
        free_count[1],
        chained,
        leaked
    );
  a_granted_chunk_channel :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_fire && alloc_grant |-> take_chunk[alloc_chan][0] == alloc_chan);

endmodule
