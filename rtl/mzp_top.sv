// Monzonite-PP top level

module mzp_top #(
    parameter int unsigned BUILD = mzp_pkg::MZP_BUILD_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    // Line receive
    input  logic                            line_rx_tvalid,
    output logic                            line_rx_tready,
    input  logic [mzp_pkg::LINE_DATA_W-1:0] line_rx_tdata,
    input  logic [mzp_pkg::LINE_KEEP_W-1:0] line_rx_tkeep,
    input  logic                            line_rx_tlast,
    input  logic [       mzp_pkg::IF_W-1:0] line_rx_tid,
    input  logic                            line_rx_tuser,

    // Line transmit
    output logic                            line_tx_tvalid,
    input  logic                            line_tx_tready,
    output logic [mzp_pkg::LINE_DATA_W-1:0] line_tx_tdata,
    output logic [mzp_pkg::LINE_KEEP_W-1:0] line_tx_tkeep,
    output logic                            line_tx_tlast,
    output logic [       mzp_pkg::IF_W-1:0] line_tx_tid,
    output logic                            line_tx_tuser,

    // Processor receive
    input  logic                            proc_rx_tvalid,
    output logic                            proc_rx_tready,
    input  logic [mzp_pkg::PROC_DATA_W-1:0] proc_rx_tdata,
    input  logic [mzp_pkg::PROC_KEEP_W-1:0] proc_rx_tkeep,
    input  logic                            proc_rx_tlast,
    input  logic                            proc_rx_tuser,

    // Processor transmit
    output logic                            proc_tx_tvalid,
    input  logic                            proc_tx_tready,
    output logic [mzp_pkg::PROC_DATA_W-1:0] proc_tx_tdata,
    output logic [mzp_pkg::PROC_KEEP_W-1:0] proc_tx_tkeep,
    output logic                            proc_tx_tlast,
    output logic                            proc_tx_tuser,

    // Fabric receive
    input  logic                            fab_rx_valid,
    input  logic [ mzp_pkg::CELL_HDR_W-1:0] fab_rx_hdr,
    input  logic [mzp_pkg::CELL_DATA_W-1:0] fab_rx_data,
    output logic                            fab_rx_credit,

    // Fabric transmit
    output logic                            fab_tx_valid,
    output logic [ mzp_pkg::CELL_HDR_W-1:0] fab_tx_hdr,
    output logic [mzp_pkg::CELL_DATA_W-1:0] fab_tx_data,
    input  logic                            fab_tx_credit_valid,
    input  logic [     mzp_pkg::PORT_W-1:0] fab_tx_credit_dst,
    output logic                            fab_link_up,

    // DRAM channel 0
    output logic [  mzp_pkg::MEM_ID_W-1:0] mem0_awid,
    output logic [mzp_pkg::MEM_ADDR_W-1:0] mem0_awaddr,
    output logic [                    7:0] mem0_awlen,
    output logic [                    2:0] mem0_awsize,
    output logic [                    1:0] mem0_awburst,
    output logic                           mem0_awvalid,
    input  logic                           mem0_awready,
    output logic [mzp_pkg::MEM_DATA_W-1:0] mem0_wdata,
    output logic [mzp_pkg::MEM_STRB_W-1:0] mem0_wstrb,
    output logic                           mem0_wlast,
    output logic                           mem0_wvalid,
    input  logic                           mem0_wready,
    input  logic [  mzp_pkg::MEM_ID_W-1:0] mem0_bid,
    input  logic [                    1:0] mem0_bresp,
    input  logic                           mem0_bvalid,
    output logic                           mem0_bready,
    output logic [  mzp_pkg::MEM_ID_W-1:0] mem0_arid,
    output logic [mzp_pkg::MEM_ADDR_W-1:0] mem0_araddr,
    output logic [                    7:0] mem0_arlen,
    output logic [                    2:0] mem0_arsize,
    output logic [                    1:0] mem0_arburst,
    output logic                           mem0_arvalid,
    input  logic                           mem0_arready,
    input  logic [  mzp_pkg::MEM_ID_W-1:0] mem0_rid,
    input  logic [mzp_pkg::MEM_DATA_W-1:0] mem0_rdata,
    input  logic [                    1:0] mem0_rresp,
    input  logic                           mem0_rlast,
    input  logic                           mem0_rvalid,
    output logic                           mem0_rready,

    // DRAM channel 1
    output logic [  mzp_pkg::MEM_ID_W-1:0] mem1_awid,
    output logic [mzp_pkg::MEM_ADDR_W-1:0] mem1_awaddr,
    output logic [                    7:0] mem1_awlen,
    output logic [                    2:0] mem1_awsize,
    output logic [                    1:0] mem1_awburst,
    output logic                           mem1_awvalid,
    input  logic                           mem1_awready,
    output logic [mzp_pkg::MEM_DATA_W-1:0] mem1_wdata,
    output logic [mzp_pkg::MEM_STRB_W-1:0] mem1_wstrb,
    output logic                           mem1_wlast,
    output logic                           mem1_wvalid,
    input  logic                           mem1_wready,
    input  logic [  mzp_pkg::MEM_ID_W-1:0] mem1_bid,
    input  logic [                    1:0] mem1_bresp,
    input  logic                           mem1_bvalid,
    output logic                           mem1_bready,
    output logic [  mzp_pkg::MEM_ID_W-1:0] mem1_arid,
    output logic [mzp_pkg::MEM_ADDR_W-1:0] mem1_araddr,
    output logic [                    7:0] mem1_arlen,
    output logic [                    2:0] mem1_arsize,
    output logic [                    1:0] mem1_arburst,
    output logic                           mem1_arvalid,
    input  logic                           mem1_arready,
    input  logic [  mzp_pkg::MEM_ID_W-1:0] mem1_rid,
    input  logic [mzp_pkg::MEM_DATA_W-1:0] mem1_rdata,
    input  logic [                    1:0] mem1_rresp,
    input  logic                           mem1_rlast,
    input  logic                           mem1_rvalid,
    output logic                           mem1_rready,

    // Control
    input  logic [mzp_pkg::CSR_ADDR_W-1:0] csr_awaddr,
    input  logic                           csr_awvalid,
    output logic                           csr_awready,
    input  logic [mzp_pkg::CSR_DATA_W-1:0] csr_wdata,
    input  logic [                    3:0] csr_wstrb,
    input  logic                           csr_wvalid,
    output logic                           csr_wready,
    output logic [                    1:0] csr_bresp,
    output logic                           csr_bvalid,
    input  logic                           csr_bready,
    input  logic [mzp_pkg::CSR_ADDR_W-1:0] csr_araddr,
    input  logic                           csr_arvalid,
    output logic                           csr_arready,
    output logic [mzp_pkg::CSR_DATA_W-1:0] csr_rdata,
    output logic [                    1:0] csr_rresp,
    output logic                           csr_rvalid,
    input  logic                           csr_rready,
    output logic                           irq
);

  import mzp_pkg::*;
  import mzp_stats_pkg::*;

  localparam mzp_cfg_t CFG = mzp_cfg_preset(BUILD);

  // Units that report initialization to the control block
  localparam int unsigned INIT_CTRL = 0;
  localparam int unsigned INIT_REASM = 1;
  localparam int unsigned INIT_BUFMGR = 2;
  localparam int unsigned INIT_MEMPORT = 3;
  localparam int unsigned INIT_ROUTE = 4;
  localparam int unsigned INIT_RESOLVE = 5;
  localparam int unsigned INIT_QM = 6;
  localparam int unsigned INIT_LINESCHED = 7;
  localparam int unsigned INIT_FABSCHED = 8;
  localparam int unsigned INIT_OSEG = 9;
  localparam int unsigned INIT_STATS = 10;
  localparam int unsigned INIT_EXACT = 11;
  localparam int unsigned INIT_GFILTER = 12;
  localparam int unsigned NUM_INIT_UNITS = 13;

  // Table owners
  localparam logic [NUM_TBL_OWN-1:0] TBL_OWNERS = (1 << TBL_OWN_ROUTE) | (1 << TBL_OWN_QM) |
      (1 << TBL_OWN_EXACT) | (1 << TBL_OWN_GFILTER) | (1 << TBL_OWN_RESOLVE) |
      (1 << TBL_OWN_SCHED) | (1 << TBL_OWN_FABSCHED);

  // RAMs per unit
  localparam int unsigned REASM_RAMS = 8;
  localparam int unsigned BUFMGR_RAMS = 5;
  localparam int unsigned MEMPORT_RAMS = 2;
  localparam int unsigned ROUTE_RAMS = 9;
  localparam int unsigned EXACT_RAMS = 6;
  localparam int unsigned GFILTER_RAMS = 6;
  localparam int unsigned RESOLVE_RAMS = 4;
  localparam int unsigned QM_RAMS = 6;
  localparam int unsigned LINESCHED_RAMS = 8;
  localparam int unsigned FABSCHED_RAMS = 4;
  localparam int unsigned OSEG_RAMS = 4;
  localparam int unsigned STATS_RAMS = mzp_stats_pkg::STAT_BANKS;

  localparam int unsigned NUM_CHANNELS = 2;
  localparam int unsigned NUM_PORTS = CFG.num_fab_ports;
  localparam int unsigned NUM_VOQ = CFG.num_fab_ports * CFG.num_classes;

  logic sys_rst_n;
  logic run;
  mzp_ram_ctl_t ram_ctl;
  mzp_ram_err_t [NUM_RAM_IDS-1:0] ram_err;
  mzp_csr_req_t csr_req;
  mzp_csr_rsp_t unit_csr_rsp;
  logic [NUM_INIT_UNITS-1:0] unit_init_done;
  logic [NUM_IRQ-1:0] unit_irq_evt;

  logic [NUM_TBL_OWN-1:0] tbl_req_valid;
  logic [NUM_TBL_OWN-1:0] tbl_req_ready;
  mzp_tbl_req_t tbl_req;
  logic [NUM_TBL_OWN-1:0] tbl_rsp_valid;
  mzp_tbl_rsp_t [NUM_TBL_OWN-1:0] tbl_rsp;
  logic [NUM_TBL_OWN-1:0] tbl_barrier_req;
  logic [NUM_TBL_OWN-1:0] tbl_barrier_done;

  // Statistics updates from the port taps
  logic [mzp_stats_pkg::NUM_TAPS-1:0] stat_valid;
  mzp_stats_pkg::mzp_stat_upd_t [mzp_stats_pkg::NUM_TAPS-1:0] stat_upd;
  mzp_stat_evt_t [mzp_stats_pkg::NUM_EVT-1:0] stat_evt;
  mzp_stat_evt_t [mzp_reasm_pkg::NUM_REASONS-1:0] reasm_stat_drop;
  mzp_stat_evt_t reasm_stat_overflow;
  mzp_stat_evt_t [mzp_resolve_pkg::NUM_OUTCOMES-1:0] resolve_stat_outcome;
  mzp_stat_evt_t [3:0] qm_stat_discard;
  mzp_stat_evt_t [7:0] qm_stat_admit;
  mzp_stat_evt_t qm_stat_pushout;
  mzp_stat_evt_t qm_stat_desc_err;
  mzp_stat_evt_t qm_stat_link_err;
  mzp_stat_evt_t qm_stat_leak_desc;
  mzp_stat_evt_t qm_stat_leak_chunk;
  mzp_stat_evt_t qm_stat_drop_broken;
  mzp_stat_evt_t bufmgr_stat_leak;
  mzp_stat_evt_t bufmgr_stat_ring_wr_err;
  mzp_stat_evt_t bufmgr_stat_ring_rd_err;
  mzp_stat_evt_t bufmgr_stat_underflow;
  mzp_stat_evt_t [1:0] memport_stat_rd_err;
  mzp_stat_evt_t [1:0] memport_stat_wr_err;
  mzp_stat_evt_t linesched_stat_excess;
  mzp_stat_evt_t fabsched_stat_ctrl_lost;
  mzp_stat_evt_t oseg_stat_line_err;
  mzp_stat_evt_t oseg_stat_proc_err;
  mzp_stat_evt_t oseg_stat_fab_err;
  mzp_stat_evt_t oseg_stat_park_lost;

  // Per-unit register responses and events
  mzp_csr_rsp_t ctrl_csr_rsp;
  mzp_csr_rsp_t reasm_csr_rsp;
  mzp_csr_rsp_t bufmgr_csr_rsp;
  mzp_csr_rsp_t memport_csr_rsp;
  mzp_csr_rsp_t route_csr_rsp;
  mzp_csr_rsp_t exact_csr_rsp;
  mzp_csr_rsp_t gfilter_csr_rsp;
  mzp_csr_rsp_t resolve_csr_rsp;
  mzp_csr_rsp_t qm_csr_rsp;
  mzp_csr_rsp_t linesched_csr_rsp;
  mzp_csr_rsp_t fabsched_csr_rsp;
  mzp_csr_rsp_t oseg_csr_rsp;
  mzp_csr_rsp_t stats_csr_rsp;
  logic [NUM_IRQ-1:0] reasm_irq_evt;
  logic [NUM_IRQ-1:0] bufmgr_irq_evt;
  logic [NUM_IRQ-1:0] memport_irq_evt;
  logic [NUM_IRQ-1:0] route_irq_evt;
  logic [NUM_IRQ-1:0] exact_irq_evt;
  logic [NUM_IRQ-1:0] gfilter_irq_evt;
  logic [NUM_IRQ-1:0] resolve_irq_evt;
  logic [NUM_IRQ-1:0] qm_irq_evt;
  logic [NUM_IRQ-1:0] linesched_irq_evt;
  logic [NUM_IRQ-1:0] fabsched_irq_evt;
  logic [NUM_IRQ-1:0] oseg_irq_evt;
  logic [NUM_IRQ-1:0] stats_irq_evt;

  // Per-unit RAM error reports
  mzp_ram_err_t reasm_ram_err[REASM_RAMS];
  mzp_ram_err_t bufmgr_ram_err[BUFMGR_RAMS];
  mzp_ram_err_t memport_ram_err[MEMPORT_RAMS];
  mzp_ram_err_t [ROUTE_RAMS-1:0] route_ram_err;
  mzp_ram_err_t [EXACT_RAMS-1:0] exact_ram_err;
  mzp_ram_err_t [GFILTER_RAMS-1:0] gfilter_ram_err;
  mzp_ram_err_t [RESOLVE_RAMS-1:0] resolve_ram_err;
  mzp_ram_err_t [QM_RAMS-1:0] qm_ram_err;
  mzp_ram_err_t [LINESCHED_RAMS-1:0] linesched_ram_err;
  mzp_ram_err_t [FABSCHED_RAMS-1:0] fabsched_ram_err;
  mzp_ram_err_t [OSEG_RAMS-1:0] oseg_ram_err;
  mzp_ram_err_t [STATS_RAMS-1:0] stats_ram_err;

  // Allocation and releases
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
  mzp_buf_status_t buf_status;

  // Chunk writes and their responses
  logic reasm_wr_valid[NUM_CHANNELS];
  logic reasm_wr_ready[NUM_CHANNELS];
  mzp_chunk_wr_t chunk_wr[NUM_CHANNELS];
  logic reasm_wr_rsp_valid[NUM_CHANNELS];
  logic [NUM_CHANNELS-1:0] chunk_wr_valid;
  logic [NUM_CHANNELS-1:0] chunk_wr_ready;
  logic [NUM_CHANNELS-1:0] chunk_wr_rsp_valid;
  mzp_wr_rsp_t chunk_wr_rsp[NUM_CHANNELS];

  // Free-list ring traffic
  logic ring_wr_valid;
  logic ring_wr_ready;
  mzp_ring_wr_t ring_wr;
  logic [NUM_CHANNELS-1:0] ring_wr_rsp_valid;
  mzp_wr_rsp_t ring_wr_rsp[NUM_CHANNELS];
  logic ring_rd_valid;
  logic ring_rd_ready;
  mzp_ring_rd_t ring_rd;
  logic ring_data_valid;
  mzp_ring_data_t ring_data;

  // Chunk reads and link reads of output segmentation
  logic [NUM_RD_SRC-1:0] chunk_rd_valid;
  logic [NUM_RD_SRC-1:0] chunk_rd_ready;
  mzp_chunk_rd_t chunk_rd[NUM_RD_SRC];
  logic [NUM_RD_SRC-1:0] rd_data_valid;
  logic [NUM_RD_SRC-1:0] rd_data_ready;
  mzp_rd_data_t rd_data[NUM_RD_SRC];
  logic link_rd_valid;
  logic link_rd_ready;
  mzp_link_rd_t link_rd;
  logic link_rsp_valid;
  mzp_link_rsp_t link_rsp;

  // Header path
  logic hdr_rec_valid;
  logic hdr_rec_ready;
  mzp_hdr_rec_t hdr_rec;
  logic route_req_valid;
  logic route_req_ready;
  mzp_route_req_t route_req;
  logic route_rsp_valid;
  logic route_rsp_ready;
  mzp_route_rsp_t route_rsp;
  logic exact_req_valid;
  logic exact_req_ready;
  mzp_exact_req_t exact_req;
  logic exact_rsp_valid;
  logic exact_rsp_ready;
  mzp_exact_rsp_t exact_rsp;
  logic gf_req_valid;
  logic gf_req_ready;
  mzp_gf_req_t gf_req;
  logic gf_rsp_valid;
  logic gf_rsp_ready;
  mzp_gf_rsp_t gf_rsp;
  logic enq_valid;
  logic enq_ready;
  mzp_enq_t enq;
  logic proc_credit_valid;
  logic proc_credit_ready;
  logic [PQ_W-1:0] proc_credit_queue;
  logic [3:0] proc_credit_count;

  // Queue events and dequeues
  logic line_evt_valid;
  logic line_evt_ready;
  mzp_qevent_t line_evt;
  logic line_deq_valid;
  logic line_deq_ready;
  mzp_deq_req_t line_deq;
  logic line_rsp_valid;
  mzp_deq_rsp_t line_rsp;
  logic fab_evt_valid;
  logic fab_evt_ready;
  mzp_qevent_t fab_evt;
  logic [mzp_qm_pkg::QM_BACKLOG_LANES-1:0] voq_backlog_valid;
  logic [mzp_qm_pkg::QM_BACKLOG_LANES-1:0][$clog2(NUM_VOQ)-1:0] voq_backlog_voq;
  logic [mzp_qm_pkg::QM_BACKLOG_LANES-1:0][mzp_qm_pkg::QM_BACKLOG_W-1:0] voq_backlog_bytes;
  logic fab_deq_valid;
  logic fab_deq_ready;
  mzp_deq_req_t fab_deq;
  logic fab_rsp_valid;
  mzp_deq_rsp_t fab_rsp;

  // Segmentation commands
  logic line_cmd_valid;
  logic line_cmd_ready;
  mzp_seg_cmd_t line_cmd;
  logic proc_cmd_valid;
  logic proc_cmd_ready;
  mzp_seg_cmd_t proc_cmd;
  logic fab_cmd_valid;
  logic fab_cmd_ready;
  mzp_seg_cmd_t fab_cmd;
  logic [NUM_PORTS-1:0] dst_credit_ok;
  logic [NUM_PORTS-1:0] ctrl_credit_ok;
  logic ctrl_keep;
  logic [NUM_VOQ-1:0] voq_parked;

  // Control cells of the rate exchange
  logic ctrl_cell_valid;
  logic [CELL_HDR_W-1:0] ctrl_cell_hdr;
  logic [CELL_DATA_W-1:0] ctrl_cell_data;
  logic fab_ctrl_valid;
  logic fab_ctrl_ready;
  logic [CELL_HDR_W-1:0] fab_ctrl_hdr;
  logic [CELL_DATA_W-1:0] fab_ctrl_data;

  // Reset
  mzp_rst_sync u_rst_sync (
      .clk        (clk),
      .rst_n_async(rst_n),
      .rst_n      (sys_rst_n)
  );

  // Control
  mzp_ctrl #(
      .CFG           (CFG),
      .NUM_INIT_UNITS(NUM_INIT_UNITS),
      .TBL_OWNERS    (TBL_OWNERS)
  ) u_ctrl (
      .clk             (clk),
      .rst_n           (sys_rst_n),
      .run             (run),
      .ram_ctl         (ram_ctl),
      .ram_err         (ram_err),
      .init_done       (unit_init_done[INIT_CTRL]),
      .csr_req         (csr_req),
      .csr_rsp         (ctrl_csr_rsp),
      .unit_init_done  (unit_init_done),
      .unit_csr_rsp    (unit_csr_rsp),
      .unit_irq_evt    (unit_irq_evt),
      .irq             (irq),
      .csr_awaddr      (csr_awaddr),
      .csr_awvalid     (csr_awvalid),
      .csr_awready     (csr_awready),
      .csr_wdata       (csr_wdata),
      .csr_wstrb       (csr_wstrb),
      .csr_wvalid      (csr_wvalid),
      .csr_wready      (csr_wready),
      .csr_bresp       (csr_bresp),
      .csr_bvalid      (csr_bvalid),
      .csr_bready      (csr_bready),
      .csr_araddr      (csr_araddr),
      .csr_arvalid     (csr_arvalid),
      .csr_arready     (csr_arready),
      .csr_rdata       (csr_rdata),
      .csr_rresp       (csr_rresp),
      .csr_rvalid      (csr_rvalid),
      .csr_rready      (csr_rready),
      .tbl_req_valid   (tbl_req_valid),
      .tbl_req_ready   (tbl_req_ready),
      .tbl_req         (tbl_req),
      .tbl_rsp_valid   (tbl_rsp_valid),
      .tbl_rsp         (tbl_rsp),
      .tbl_barrier_req (tbl_barrier_req),
      .tbl_barrier_done(tbl_barrier_done)
  );

  // Count the traffic at the ports
  mzp_stats_tap u_tap (
      .clk           (clk),
      .rst_n         (sys_rst_n),
      .line_rx_tvalid(line_rx_tvalid),
      .line_rx_tready(line_rx_tready),
      .line_rx_tkeep (line_rx_tkeep),
      .line_rx_tlast (line_rx_tlast),
      .line_rx_tid   (line_rx_tid),
      .line_tx_tvalid(line_tx_tvalid),
      .line_tx_tready(line_tx_tready),
      .line_tx_tkeep (line_tx_tkeep),
      .line_tx_tlast (line_tx_tlast),
      .line_tx_tid   (line_tx_tid),
      .fab_rx_valid  (fab_rx_valid),
      .fab_rx_hdr    (fab_rx_hdr),
      .fab_tx_valid  (fab_tx_valid),
      .fab_tx_hdr    (fab_tx_hdr),
      .proc_rx_tvalid(proc_rx_tvalid),
      .proc_rx_tready(proc_rx_tready),
      .proc_rx_tkeep (proc_rx_tkeep),
      .proc_rx_tlast (proc_rx_tlast),
      .proc_tx_tvalid(proc_tx_tvalid),
      .proc_tx_tready(proc_tx_tready),
      .proc_tx_tkeep (proc_tx_tkeep),
      .proc_tx_tlast (proc_tx_tlast),
      .upd_valid     (stat_valid),
      .upd           (stat_upd)
  );

  // Statistics
  mzp_stats u_stats (
      .clk      (clk),
      .rst_n    (sys_rst_n),
      .run      (run),
      .ram_ctl  (ram_ctl),
      .ram_err  (stats_ram_err),
      .init_done(unit_init_done[INIT_STATS]),
      .csr_req  (csr_req),
      .csr_rsp  (stats_csr_rsp),
      .irq_evt  (stats_irq_evt),
      .upd_valid(stat_valid),
      .upd      (stat_upd),
      .evt      (stat_evt)
  );

  // Place the units' events in the counter map
  always_comb begin
    stat_evt = '0;
    for (int r = 1; r < mzp_reasm_pkg::NUM_REASONS; r++) begin
      stat_evt[EVT_REASM_ABORT+r-1] = reasm_stat_drop[r];
    end
    stat_evt[EVT_REASM_FAB_OVERFLOW] = reasm_stat_overflow;
    stat_evt[EVT_RESOLVE_NOROUTE] = resolve_stat_outcome[mzp_resolve_pkg::OUT_DROP_NOROUTE];
    stat_evt[EVT_RESOLVE_ROUTE] = resolve_stat_outcome[mzp_resolve_pkg::OUT_DROP_ROUTE];
    stat_evt[EVT_RESOLVE_EXCEPTION] = resolve_stat_outcome[mzp_resolve_pkg::OUT_DROP_EXC];
    stat_evt[EVT_RESOLVE_CMD] = resolve_stat_outcome[mzp_resolve_pkg::OUT_DROP_CMD];
    stat_evt[EVT_RESOLVE_ACTION] = resolve_stat_outcome[mzp_resolve_pkg::OUT_DROP_ACT];
    stat_evt[EVT_RESOLVE_RECORD_ERR] = resolve_stat_outcome[mzp_resolve_pkg::OUT_REC_ERR];
    stat_evt[EVT_RESOLVE_GROUP_ERR] = resolve_stat_outcome[mzp_resolve_pkg::OUT_GROUP_ERR];
    stat_evt[EVT_RESOLVE_LIST_ERR] = resolve_stat_outcome[mzp_resolve_pkg::OUT_LIST_ERR];
    stat_evt[EVT_RESOLVE_MON_SKIP] = resolve_stat_outcome[mzp_resolve_pkg::OUT_MON_SKIP];
    for (int k = 0; k < 4; k++) stat_evt[EVT_QM_QLIMIT+k] = qm_stat_discard[k];
    for (int c = 0; c < 8; c++) stat_evt[EVT_QM_ADMIT_CLASS+c] = qm_stat_admit[c];
    stat_evt[EVT_QM_PUSHOUT] = qm_stat_pushout;
    stat_evt[EVT_QM_DESC_ERR] = qm_stat_desc_err;
    stat_evt[EVT_QM_LINK_ERR] = qm_stat_link_err;
    stat_evt[EVT_QM_LEAK_DESC] = qm_stat_leak_desc;
    stat_evt[EVT_QM_LEAK_CHUNK] = qm_stat_leak_chunk;
    stat_evt[EVT_QM_BROKEN] = qm_stat_drop_broken;
    stat_evt[EVT_BUF_LEAKED] = bufmgr_stat_leak;
    stat_evt[EVT_BUF_RING_WR_ERR] = bufmgr_stat_ring_wr_err;
    stat_evt[EVT_BUF_RING_RD_ERR] = bufmgr_stat_ring_rd_err;
    stat_evt[EVT_BUF_UNDERFLOW] = bufmgr_stat_underflow;
    for (int c = 0; c < 2; c++) begin
      stat_evt[EVT_MEM_RD_ERR+c] = memport_stat_rd_err[c];
      stat_evt[EVT_MEM_WR_ERR+c] = memport_stat_wr_err[c];
    end
    stat_evt[EVT_LINE_EXCESS_CREDIT] = linesched_stat_excess;
    stat_evt[EVT_FAB_CTRL_LOST] = fabsched_stat_ctrl_lost;
    stat_evt[EVT_OSEG_LINE_ERR] = oseg_stat_line_err;
    stat_evt[EVT_OSEG_PROC_ERR] = oseg_stat_proc_err;
    stat_evt[EVT_OSEG_FAB_ERR] = oseg_stat_fab_err;
    stat_evt[EVT_OSEG_PARK_LOST] = oseg_stat_park_lost;
  end

  // Gather the units' responses and events
  assign unit_csr_rsp = ctrl_csr_rsp | reasm_csr_rsp | bufmgr_csr_rsp | memport_csr_rsp |
      route_csr_rsp | exact_csr_rsp | gfilter_csr_rsp | resolve_csr_rsp | qm_csr_rsp |
      linesched_csr_rsp | fabsched_csr_rsp | oseg_csr_rsp | stats_csr_rsp;
  assign unit_irq_evt = reasm_irq_evt | bufmgr_irq_evt | memport_irq_evt | route_irq_evt |
      exact_irq_evt | gfilter_irq_evt | resolve_irq_evt | qm_irq_evt | linesched_irq_evt |
      fabsched_irq_evt | oseg_irq_evt | stats_irq_evt;

  always_comb begin
    ram_err = '0;
    for (int i = 0; i < REASM_RAMS; i++) ram_err[RAMID_REASM_BASE+i] = reasm_ram_err[i];
    for (int i = 0; i < BUFMGR_RAMS; i++) ram_err[RAMID_BUFMGR_BASE+i] = bufmgr_ram_err[i];
    for (int i = 0; i < MEMPORT_RAMS; i++) ram_err[RAMID_MEMPORT_BASE+i] = memport_ram_err[i];
    for (int i = 0; i < ROUTE_RAMS; i++) ram_err[RAMID_ROUTE_BASE+i] = route_ram_err[i];
    for (int i = 0; i < EXACT_RAMS; i++) ram_err[RAMID_EXACT_BASE+i] = exact_ram_err[i];
    for (int i = 0; i < GFILTER_RAMS; i++) ram_err[RAMID_GFILTER_BASE+i] = gfilter_ram_err[i];
    for (int i = 0; i < RESOLVE_RAMS; i++) ram_err[RAMID_RESOLVE_BASE+i] = resolve_ram_err[i];
    for (int i = 0; i < QM_RAMS; i++) ram_err[RAMID_QM_BASE+i] = qm_ram_err[i];
    for (int i = 0; i < LINESCHED_RAMS - 2; i++) begin
      ram_err[RAMID_LINESCHED_BASE+i] = linesched_ram_err[i];
    end
    ram_err[RAMID_LINESCHED_EXT_BASE] = linesched_ram_err[LINESCHED_RAMS-2];
    ram_err[RAMID_LINESCHED_EXT_BASE+1] = linesched_ram_err[LINESCHED_RAMS-1];
    ram_err[RAMID_FABSCHED_BASE] = fabsched_ram_err[0];
    for (int i = 1; i < FABSCHED_RAMS; i++) begin
      ram_err[RAMID_FABSCHED_EXT_BASE+i-1] = fabsched_ram_err[i];
    end
    for (int i = 0; i < OSEG_RAMS; i++) ram_err[RAMID_OSEG_BASE+i] = oseg_ram_err[i];
    for (int i = 0; i < STATS_RAMS; i++) ram_err[RAMID_STATS_BASE+i] = stats_ram_err[i];
  end

  // Reassembly
  mzp_reasm #(
      .CFG(CFG)
  ) u_reasm (
      .clk            (clk),
      .rst_n          (sys_rst_n),
      .run            (run),
      .ram_ctl        (ram_ctl),
      .ram_err        (reasm_ram_err),
      .init_done      (unit_init_done[INIT_REASM]),
      .csr_req        (csr_req),
      .csr_rsp        (reasm_csr_rsp),
      .irq_evt        (reasm_irq_evt),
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
      .rel_valid      (rel_valid[REL_REASM]),
      .rel_ready      (rel_ready[REL_REASM]),
      .rel            (rel[REL_REASM]),
      .chunk_wr_valid (reasm_wr_valid),
      .chunk_wr_ready (reasm_wr_ready),
      .chunk_wr       (chunk_wr),
      .wr_rsp_valid   (reasm_wr_rsp_valid),
      .wr_rsp         (chunk_wr_rsp),
      .hdr_rec_valid  (hdr_rec_valid),
      .hdr_rec_ready  (hdr_rec_ready),
      .hdr_rec        (hdr_rec),
      .stat_drop      (reasm_stat_drop),
      .stat_overflow  (reasm_stat_overflow)
  );

  // Pass chunk writes between the array ports of the two units
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      chunk_wr_valid[c] = reasm_wr_valid[c];
      reasm_wr_ready[c] = chunk_wr_ready[c];
      reasm_wr_rsp_valid[c] = chunk_wr_rsp_valid[c];
    end
  end

  // Buffer manager
  mzp_bufmgr #(
      .CFG(CFG)
  ) u_bufmgr (
      .clk              (clk),
      .rst_n            (sys_rst_n),
      .run              (run),
      .ram_ctl          (ram_ctl),
      .ram_err          (bufmgr_ram_err),
      .init_done        (unit_init_done[INIT_BUFMGR]),
      .csr_req          (csr_req),
      .csr_rsp          (bufmgr_csr_rsp),
      .irq_evt          (bufmgr_irq_evt),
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
      .stat_leak        (bufmgr_stat_leak),
      .stat_ring_wr_err (bufmgr_stat_ring_wr_err),
      .stat_ring_rd_err (bufmgr_stat_ring_rd_err),
      .stat_underflow   (bufmgr_stat_underflow)
  );

  // Memory port
  mzp_memport #(
      .CFG(CFG)
  ) u_memport (
      .clk               (clk),
      .rst_n             (sys_rst_n),
      .run               (run),
      .ram_ctl           (ram_ctl),
      .ram_err           (memport_ram_err),
      .init_done         (unit_init_done[INIT_MEMPORT]),
      .csr_req           (csr_req),
      .csr_rsp           (memport_csr_rsp),
      .irq_evt           (memport_irq_evt),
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
      .mem0_awid         (mem0_awid),
      .mem0_awaddr       (mem0_awaddr),
      .mem0_awlen        (mem0_awlen),
      .mem0_awsize       (mem0_awsize),
      .mem0_awburst      (mem0_awburst),
      .mem0_awvalid      (mem0_awvalid),
      .mem0_awready      (mem0_awready),
      .mem0_wdata        (mem0_wdata),
      .mem0_wstrb        (mem0_wstrb),
      .mem0_wlast        (mem0_wlast),
      .mem0_wvalid       (mem0_wvalid),
      .mem0_wready       (mem0_wready),
      .mem0_bid          (mem0_bid),
      .mem0_bresp        (mem0_bresp),
      .mem0_bvalid       (mem0_bvalid),
      .mem0_bready       (mem0_bready),
      .mem0_arid         (mem0_arid),
      .mem0_araddr       (mem0_araddr),
      .mem0_arlen        (mem0_arlen),
      .mem0_arsize       (mem0_arsize),
      .mem0_arburst      (mem0_arburst),
      .mem0_arvalid      (mem0_arvalid),
      .mem0_arready      (mem0_arready),
      .mem0_rid          (mem0_rid),
      .mem0_rdata        (mem0_rdata),
      .mem0_rresp        (mem0_rresp),
      .mem0_rlast        (mem0_rlast),
      .mem0_rvalid       (mem0_rvalid),
      .mem0_rready       (mem0_rready),
      .mem1_awid         (mem1_awid),
      .mem1_awaddr       (mem1_awaddr),
      .mem1_awlen        (mem1_awlen),
      .mem1_awsize       (mem1_awsize),
      .mem1_awburst      (mem1_awburst),
      .mem1_awvalid      (mem1_awvalid),
      .mem1_awready      (mem1_awready),
      .mem1_wdata        (mem1_wdata),
      .mem1_wstrb        (mem1_wstrb),
      .mem1_wlast        (mem1_wlast),
      .mem1_wvalid       (mem1_wvalid),
      .mem1_wready       (mem1_wready),
      .mem1_bid          (mem1_bid),
      .mem1_bresp        (mem1_bresp),
      .mem1_bvalid       (mem1_bvalid),
      .mem1_bready       (mem1_bready),
      .mem1_arid         (mem1_arid),
      .mem1_araddr       (mem1_araddr),
      .mem1_arlen        (mem1_arlen),
      .mem1_arsize       (mem1_arsize),
      .mem1_arburst      (mem1_arburst),
      .mem1_arvalid      (mem1_arvalid),
      .mem1_arready      (mem1_arready),
      .mem1_rid          (mem1_rid),
      .mem1_rdata        (mem1_rdata),
      .mem1_rresp        (mem1_rresp),
      .mem1_rlast        (mem1_rlast),
      .mem1_rvalid       (mem1_rvalid),
      .mem1_rready       (mem1_rready),
      .stat_rd_err       (memport_stat_rd_err),
      .stat_wr_err       (memport_stat_wr_err)
  );

  // Resolution
  mzp_resolve #(
      .CFG(CFG)
  ) u_resolve (
      .clk              (clk),
      .rst_n            (sys_rst_n),
      .run              (run),
      .ram_ctl          (ram_ctl),
      .ram_err          (resolve_ram_err),
      .init_done        (unit_init_done[INIT_RESOLVE]),
      .csr_req          (csr_req),
      .csr_rsp          (resolve_csr_rsp),
      .irq_evt          (resolve_irq_evt),
      .tbl_req_valid    (tbl_req_valid[TBL_OWN_RESOLVE]),
      .tbl_req_ready    (tbl_req_ready[TBL_OWN_RESOLVE]),
      .tbl_req          (tbl_req),
      .tbl_rsp_valid    (tbl_rsp_valid[TBL_OWN_RESOLVE]),
      .tbl_rsp          (tbl_rsp[TBL_OWN_RESOLVE]),
      .tbl_barrier_req  (tbl_barrier_req[TBL_OWN_RESOLVE]),
      .tbl_barrier_done (tbl_barrier_done[TBL_OWN_RESOLVE]),
      .hdr_rec_valid    (hdr_rec_valid),
      .hdr_rec_ready    (hdr_rec_ready),
      .hdr_rec          (hdr_rec),
      .route_req_valid  (route_req_valid),
      .route_req_ready  (route_req_ready),
      .route_req        (route_req),
      .route_rsp_valid  (route_rsp_valid),
      .route_rsp_ready  (route_rsp_ready),
      .route_rsp        (route_rsp),
      .exact_req_valid  (exact_req_valid),
      .exact_req_ready  (exact_req_ready),
      .exact_req        (exact_req),
      .exact_rsp_valid  (exact_rsp_valid),
      .exact_rsp_ready  (exact_rsp_ready),
      .exact_rsp        (exact_rsp),
      .gf_req_valid     (gf_req_valid),
      .gf_req_ready     (gf_req_ready),
      .gf_req           (gf_req),
      .gf_rsp_valid     (gf_rsp_valid),
      .gf_rsp_ready     (gf_rsp_ready),
      .gf_rsp           (gf_rsp),
      .count_wr_valid   (count_wr_valid),
      .count_wr_ready   (count_wr_ready),
      .count_wr         (count_wr),
      .enq_valid        (enq_valid),
      .enq_ready        (enq_ready),
      .enq              (enq),
      .rel_valid        (rel_valid[REL_RESOLVE]),
      .rel_ready        (rel_ready[REL_RESOLVE]),
      .rel              (rel[REL_RESOLVE]),
      .proc_credit_valid(proc_credit_valid),
      .proc_credit_ready(proc_credit_ready),
      .proc_credit_queue(proc_credit_queue),
      .proc_credit_count(proc_credit_count),
      .stat_outcome     (resolve_stat_outcome)
  );

  // Route lookup
  mzp_route #(
      .CFG(CFG)
  ) u_route (
      .clk             (clk),
      .rst_n           (sys_rst_n),
      .run             (run),
      .ram_ctl         (ram_ctl),
      .ram_err         (route_ram_err),
      .init_done       (unit_init_done[INIT_ROUTE]),
      .csr_req         (csr_req),
      .csr_rsp         (route_csr_rsp),
      .irq_evt         (route_irq_evt),
      .tbl_req_valid   (tbl_req_valid[TBL_OWN_ROUTE]),
      .tbl_req_ready   (tbl_req_ready[TBL_OWN_ROUTE]),
      .tbl_req         (tbl_req),
      .tbl_rsp_valid   (tbl_rsp_valid[TBL_OWN_ROUTE]),
      .tbl_rsp         (tbl_rsp[TBL_OWN_ROUTE]),
      .tbl_barrier_req (tbl_barrier_req[TBL_OWN_ROUTE]),
      .tbl_barrier_done(tbl_barrier_done[TBL_OWN_ROUTE]),
      .req_valid       (route_req_valid),
      .req_ready       (route_req_ready),
      .req             (route_req),
      .rsp_valid       (route_rsp_valid),
      .rsp_ready       (route_rsp_ready),
      .rsp             (route_rsp)
  );

  // Exact match
  mzp_exact #(
      .CFG(CFG)
  ) u_exact (
      .clk             (clk),
      .rst_n           (sys_rst_n),
      .run             (run),
      .ram_ctl         (ram_ctl),
      .ram_err         (exact_ram_err),
      .init_done       (unit_init_done[INIT_EXACT]),
      .csr_req         (csr_req),
      .csr_rsp         (exact_csr_rsp),
      .irq_evt         (exact_irq_evt),
      .tbl_req_valid   (tbl_req_valid[TBL_OWN_EXACT]),
      .tbl_req_ready   (tbl_req_ready[TBL_OWN_EXACT]),
      .tbl_req         (tbl_req),
      .tbl_rsp_valid   (tbl_rsp_valid[TBL_OWN_EXACT]),
      .tbl_rsp         (tbl_rsp[TBL_OWN_EXACT]),
      .tbl_barrier_req (tbl_barrier_req[TBL_OWN_EXACT]),
      .tbl_barrier_done(tbl_barrier_done[TBL_OWN_EXACT]),
      .req_valid       (exact_req_valid),
      .req_ready       (exact_req_ready),
      .req             (exact_req),
      .rsp_valid       (exact_rsp_valid),
      .rsp_ready       (exact_rsp_ready),
      .rsp             (exact_rsp)
  );

  // General filter
  mzp_gfilter #(
      .CFG(CFG)
  ) u_gfilter (
      .clk             (clk),
      .rst_n           (sys_rst_n),
      .run             (run),
      .ram_ctl         (ram_ctl),
      .ram_err         (gfilter_ram_err),
      .init_done       (unit_init_done[INIT_GFILTER]),
      .csr_req         (csr_req),
      .csr_rsp         (gfilter_csr_rsp),
      .irq_evt         (gfilter_irq_evt),
      .tbl_req_valid   (tbl_req_valid[TBL_OWN_GFILTER]),
      .tbl_req_ready   (tbl_req_ready[TBL_OWN_GFILTER]),
      .tbl_req         (tbl_req),
      .tbl_rsp_valid   (tbl_rsp_valid[TBL_OWN_GFILTER]),
      .tbl_rsp         (tbl_rsp[TBL_OWN_GFILTER]),
      .tbl_barrier_req (tbl_barrier_req[TBL_OWN_GFILTER]),
      .tbl_barrier_done(tbl_barrier_done[TBL_OWN_GFILTER]),
      .req_valid       (gf_req_valid),
      .req_ready       (gf_req_ready),
      .req             (gf_req),
      .rsp_valid       (gf_rsp_valid),
      .rsp_ready       (gf_rsp_ready),
      .rsp             (gf_rsp)
  );

  // Queue manager
  mzp_qm #(
      .CFG(CFG)
  ) u_qm (
      .clk             (clk),
      .rst_n           (sys_rst_n),
      .run             (run),
      .ram_ctl         (ram_ctl),
      .ram_err         (qm_ram_err),
      .init_done       (unit_init_done[INIT_QM]),
      .csr_req         (csr_req),
      .csr_rsp         (qm_csr_rsp),
      .irq_evt         (qm_irq_evt),
      .tbl_req_valid   (tbl_req_valid[TBL_OWN_QM]),
      .tbl_req_ready   (tbl_req_ready[TBL_OWN_QM]),
      .tbl_req         (tbl_req),
      .tbl_rsp_valid   (tbl_rsp_valid[TBL_OWN_QM]),
      .tbl_rsp         (tbl_rsp[TBL_OWN_QM]),
      .tbl_barrier_req (tbl_barrier_req[TBL_OWN_QM]),
      .tbl_barrier_done(tbl_barrier_done[TBL_OWN_QM]),
      .buf_status      (buf_status),
      .enq_valid       (enq_valid),
      .enq_ready       (enq_ready),
      .enq             (enq),
      .line_deq_valid  (line_deq_valid),
      .line_deq_ready  (line_deq_ready),
      .line_deq        (line_deq),
      .line_rsp_valid  (line_rsp_valid),
      .line_rsp        (line_rsp),
      .line_evt_valid  (line_evt_valid),
      .line_evt_ready  (line_evt_ready),
      .line_evt        (line_evt),
      .fab_deq_valid   (fab_deq_valid),
      .fab_deq_ready   (fab_deq_ready),
      .fab_deq         (fab_deq),
      .fab_rsp_valid   (fab_rsp_valid),
      .fab_rsp         (fab_rsp),
      .fab_evt_valid   (fab_evt_valid),
      .fab_evt_ready   (fab_evt_ready),
      .fab_evt         (fab_evt),
      .backlog_valid   (voq_backlog_valid),
      .backlog_voq     (voq_backlog_voq),
      .backlog_bytes   (voq_backlog_bytes),
      .rel_valid       (rel_valid[REL_QM]),
      .rel_ready       (rel_ready[REL_QM]),
      .rel             (rel[REL_QM]),
      .stat_discard    (qm_stat_discard),
      .stat_admit      (qm_stat_admit),
      .stat_pushout    (qm_stat_pushout),
      .stat_desc_err   (qm_stat_desc_err),
      .stat_link_err   (qm_stat_link_err),
      .stat_leak_desc  (qm_stat_leak_desc),
      .stat_leak_chunk (qm_stat_leak_chunk),
      .stat_drop_broken(qm_stat_drop_broken)
  );

  // Line scheduler
  mzp_linesched #(
      .CFG(CFG)
  ) u_linesched (
      .clk              (clk),
      .rst_n            (sys_rst_n),
      .run              (run),
      .ram_ctl          (ram_ctl),
      .ram_err          (linesched_ram_err),
      .init_done        (unit_init_done[INIT_LINESCHED]),
      .csr_req          (csr_req),
      .csr_rsp          (linesched_csr_rsp),
      .irq_evt          (linesched_irq_evt),
      .tbl_req_valid    (tbl_req_valid[TBL_OWN_SCHED]),
      .tbl_req_ready    (tbl_req_ready[TBL_OWN_SCHED]),
      .tbl_req          (tbl_req),
      .tbl_rsp_valid    (tbl_rsp_valid[TBL_OWN_SCHED]),
      .tbl_rsp          (tbl_rsp[TBL_OWN_SCHED]),
      .tbl_barrier_req  (tbl_barrier_req[TBL_OWN_SCHED]),
      .tbl_barrier_done (tbl_barrier_done[TBL_OWN_SCHED]),
      .evt_valid        (line_evt_valid),
      .evt_ready        (line_evt_ready),
      .evt              (line_evt),
      .deq_valid        (line_deq_valid),
      .deq_ready        (line_deq_ready),
      .deq              (line_deq),
      .rsp_valid        (line_rsp_valid),
      .rsp              (line_rsp),
      .line_cmd_valid   (line_cmd_valid),
      .line_cmd_ready   (line_cmd_ready),
      .line_cmd         (line_cmd),
      .proc_cmd_valid   (proc_cmd_valid),
      .proc_cmd_ready   (proc_cmd_ready),
      .proc_cmd         (proc_cmd),
      .proc_credit_valid(proc_credit_valid),
      .proc_credit_ready(proc_credit_ready),
      .proc_credit_queue(proc_credit_queue),
      .proc_credit_count(proc_credit_count),
      .stat_excess      (linesched_stat_excess)
  );

  // Fabric scheduler
  mzp_fabsched #(
      .CFG(CFG)
  ) u_fabsched (
      .clk           (clk),
      .rst_n         (sys_rst_n),
      .run           (run),
      .ram_ctl       (ram_ctl),
      .ram_err       (fabsched_ram_err),
      .init_done     (unit_init_done[INIT_FABSCHED]),
      .csr_req       (csr_req),
      .csr_rsp       (fabsched_csr_rsp),
      .irq_evt       (fabsched_irq_evt),
      .tbl_req_valid   (tbl_req_valid[TBL_OWN_FABSCHED]),
      .tbl_req_ready   (tbl_req_ready[TBL_OWN_FABSCHED]),
      .tbl_req         (tbl_req),
      .tbl_rsp_valid   (tbl_rsp_valid[TBL_OWN_FABSCHED]),
      .tbl_rsp         (tbl_rsp[TBL_OWN_FABSCHED]),
      .tbl_barrier_req (tbl_barrier_req[TBL_OWN_FABSCHED]),
      .tbl_barrier_done(tbl_barrier_done[TBL_OWN_FABSCHED]),
      .evt_valid     (fab_evt_valid),
      .evt_ready     (fab_evt_ready),
      .evt           (fab_evt),
      .deq_valid     (fab_deq_valid),
      .deq_ready     (fab_deq_ready),
      .deq           (fab_deq),
      .rsp_valid     (fab_rsp_valid),
      .rsp           (fab_rsp),
      .cmd_valid     (fab_cmd_valid),
      .cmd_ready     (fab_cmd_ready),
      .cmd           (fab_cmd),
      .dst_credit_ok (dst_credit_ok),
      .voq_parked    (voq_parked),
      .ctrl_keep     (ctrl_keep),
      .ctrl_credit_ok(ctrl_credit_ok),
      .backlog_valid (voq_backlog_valid),
      .backlog_voq   (voq_backlog_voq),
      .backlog_bytes (voq_backlog_bytes),
      .ctrl_rx_valid (ctrl_cell_valid),
      .ctrl_rx_hdr   (ctrl_cell_hdr),
      .ctrl_rx_data  (ctrl_cell_data),
      .ctrl_tx_valid (fab_ctrl_valid),
      .ctrl_tx_ready (fab_ctrl_ready),
      .ctrl_tx_hdr   (fab_ctrl_hdr),
      .ctrl_tx_data  (fab_ctrl_data),
      .stat_ctrl_lost(fabsched_stat_ctrl_lost)
  );

  // Output segmentation
  mzp_oseg #(
      .CFG(CFG)
  ) u_oseg (
      .clk                (clk),
      .rst_n              (sys_rst_n),
      .run                (run),
      .ram_ctl            (ram_ctl),
      .ram_err            (oseg_ram_err),
      .init_done          (unit_init_done[INIT_OSEG]),
      .csr_req            (csr_req),
      .csr_rsp            (oseg_csr_rsp),
      .irq_evt            (oseg_irq_evt),
      .line_cmd_valid     (line_cmd_valid),
      .line_cmd_ready     (line_cmd_ready),
      .line_cmd           (line_cmd),
      .proc_cmd_valid     (proc_cmd_valid),
      .proc_cmd_ready     (proc_cmd_ready),
      .proc_cmd           (proc_cmd),
      .fab_cmd_valid      (fab_cmd_valid),
      .fab_cmd_ready      (fab_cmd_ready),
      .fab_cmd            (fab_cmd),
      .dst_credit_ok      (dst_credit_ok),
      .ctrl_credit_ok     (ctrl_credit_ok),
      .ctrl_keep          (ctrl_keep),
      .voq_parked         (voq_parked),
      .fab_ctrl_valid     (fab_ctrl_valid),
      .fab_ctrl_ready     (fab_ctrl_ready),
      .fab_ctrl_hdr       (fab_ctrl_hdr),
      .fab_ctrl_data      (fab_ctrl_data),
      .link_rd_valid      (link_rd_valid),
      .link_rd_ready      (link_rd_ready),
      .link_rd            (link_rd),
      .link_rsp_valid     (link_rsp_valid),
      .link_rsp           (link_rsp),
      .chunk_rd_valid     (chunk_rd_valid),
      .chunk_rd_ready     (chunk_rd_ready),
      .chunk_rd           (chunk_rd),
      .rd_data_valid      (rd_data_valid),
      .rd_data_ready      (rd_data_ready),
      .rd_data            (rd_data),
      .rel_valid          (rel_valid[REL_OSEG]),
      .rel_ready          (rel_ready[REL_OSEG]),
      .rel                (rel[REL_OSEG]),
      .line_tx_tvalid     (line_tx_tvalid),
      .line_tx_tready     (line_tx_tready),
      .line_tx_tdata      (line_tx_tdata),
      .line_tx_tkeep      (line_tx_tkeep),
      .line_tx_tlast      (line_tx_tlast),
      .line_tx_tid        (line_tx_tid),
      .line_tx_tuser      (line_tx_tuser),
      .proc_tx_tvalid     (proc_tx_tvalid),
      .proc_tx_tready     (proc_tx_tready),
      .proc_tx_tdata      (proc_tx_tdata),
      .proc_tx_tkeep      (proc_tx_tkeep),
      .proc_tx_tlast      (proc_tx_tlast),
      .proc_tx_tuser      (proc_tx_tuser),
      .fab_tx_valid       (fab_tx_valid),
      .fab_tx_hdr         (fab_tx_hdr),
      .fab_tx_data        (fab_tx_data),
      .fab_tx_credit_valid(fab_tx_credit_valid),
      .fab_tx_credit_dst  (fab_tx_credit_dst),
      .stat_line_err      (oseg_stat_line_err),
      .stat_proc_err      (oseg_stat_proc_err),
      .stat_fab_err       (oseg_stat_fab_err),
      .stat_park_lost     (oseg_stat_park_lost)
  );

  assign fab_link_up = run;

  // Assertions
  a_inputs_closed_in_init :
  assert property (@(posedge clk) !run |-> !line_rx_tready && !proc_rx_tready && !fab_rx_credit);
  a_dram_idle_in_init :
  assert property (@(posedge clk)
      !run |-> !mem0_awvalid && !mem0_wvalid && !mem0_arvalid &&
               !mem1_awvalid && !mem1_wvalid && !mem1_arvalid);

endmodule
