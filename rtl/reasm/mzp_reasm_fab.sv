// Fabric receive FIFO and stream contexts

module mzp_reasm_fab #(
    parameter mzp_pkg::mzp_cfg_t CFG = mzp_pkg::MZP_CFG_DEFAULT,
    parameter int unsigned POOL_DEPTH = 4,
    parameter int unsigned WR_DEPTH = 4,
    parameter int unsigned FIN_DEPTH = 4,
    parameter int unsigned REQ_DEPTH = 4,
    parameter int unsigned REL_DEPTH = 4,
    parameter int unsigned RAM_ID_STATE = 0,
    parameter int unsigned RAM_ID_AUX = 1,
    parameter int unsigned RAM_ID_FIFO = 2,
    localparam int unsigned NUM_CTX = CFG.num_fab_ports * 8,
    localparam int unsigned AW = $clog2(NUM_CTX)
) (
    input logic clk,
    input logic rst_n,
    input logic run,
    input logic [mzp_pkg::TS_W-1:0] now,
    input logic [mzp_pkg::TS_W-1:0] timeout,

    // Cells from the fabric
    input  logic                            fab_rx_valid,
    input  logic [ mzp_pkg::CELL_HDR_W-1:0] fab_rx_hdr,
    input  logic [mzp_pkg::CELL_DATA_W-1:0] fab_rx_data,
    output logic                            fab_rx_credit,
    output logic                            overflow,

    // Control cells for the fabric scheduler
    output logic                            ctrl_cell_valid,
    output logic [ mzp_pkg::CELL_HDR_W-1:0] ctrl_cell_hdr,
    output logic [mzp_pkg::CELL_DATA_W-1:0] ctrl_cell_data,

    // First-chunk pool
    output logic                    pool_want,
    output logic                    pool_refused,
    input  logic                    pool_req_sent,
    input  logic                    pool_rsp_valid,
    input  mzp_pkg::mzp_alloc_rsp_t pool_rsp,

    // Next-chunk requests and their results
    output logic                                                      areq_valid,
    input  logic                                                      areq_ready,
    output mzp_reasm_pkg::mzp_reasm_areq_t                            areq,
    input  logic                                                      slot_wr,
    input  logic                           [mzp_reasm_pkg::CTX_W-1:0] slot_wr_ctx,
    input  mzp_reasm_pkg::mzp_reasm_slot_t                            slot_wr_data,

    // Chunk writes, finished packets and releases
    output logic                                                     wr_valid,
    input  logic                                                     wr_ready,
    output mzp_reasm_pkg::mzp_reasm_wr_t                             wr,
    output logic                                                     wr_valid1,
    input  logic                                                     wr_ready1,
    output mzp_reasm_pkg::mzp_reasm_wr_t                             wr1,
    output logic                         [mzp_reasm_pkg::MARK_W-1:0] wr_popped,

    // Beat 0 of a committed packet, which follows the packet's writes
    input  logic                                                      beat0_push,
    input  mzp_reasm_pkg::mzp_reasm_wr_t                              beat0_wr,
    output logic                                                      beat0_room,
    output logic                                                      fin_valid,
    input  logic                                                      fin_ready,
    output mzp_reasm_pkg::mzp_reasm_fin_t                             fin,
    output logic                          [mzp_reasm_pkg::MARK_W-1:0] fin_head_mark,
    output logic                                                      rel_valid,
    input  logic                                                      rel_ready,
    output mzp_pkg::mzp_release_t                                     rel,

    // Failed writes
    input logic                          [1:0] err_valid,
    input mzp_reasm_pkg::mzp_reasm_tag_t       err_tag  [2],

    // Time-out checks from the scan, and context activity for it
    input  logic                                      tmo_valid,
    input  logic                             [AW-1:0] tmo_ctx,
    output logic                                      tmo_done,
    output logic                                      shadow_wr,
    output logic                             [AW-1:0] shadow_ctx,
    output mzp_reasm_pkg::mzp_reasm_shadow_t          shadow,

    // Drop events, the open packet and a packet starting in the cell
    output logic                             [                      1:0] drop_valid,
    output mzp_reasm_pkg::mzp_reasm_reason_e                             drop_reason[2],
    output logic                             [mzp_reasm_pkg::DLEN_W-1:0] drop_bytes [2],

    input  mzp_pkg::mzp_ram_ctl_t ram_ctl,
    output mzp_pkg::mzp_ram_err_t ram_err  [3],
    output logic                  init_done
);

  import mzp_pkg::*;
  import mzp_reasm_pkg::*;

  localparam int unsigned NUM_STG = 3;
  localparam int unsigned NUM_HDR = 9;
  localparam int unsigned SLOT_BITS = SLOT_BYTES * 8;
  localparam int unsigned WCW = $clog2(WR_DEPTH + 1);
  localparam int unsigned NCW = $clog2(FIN_DEPTH + 1);
  localparam int unsigned RCW = $clog2(REQ_DEPTH + 1);
  localparam int unsigned LCW = $clog2(REL_DEPTH + 1);

  typedef mzp_reasm_fab_st_t state_t;

  // ---------------------------------------------------------------------------
  // Receive FIFO and issue stage

  logic issue;
  logic [AW-1:0] issue_ctx;
  logic ctrl_take;
  logic stall;
  logic s1_done;
  logic s1_valid;
  logic s1_tmo;
  logic [AW-1:0] s1_ctx;
  mzp_cell_hdr_t s1_hdr;
  logic [CELL_DATA_W-1:0] fifo_rdata;
  logic fifo_uncorr;
  logic fifo_init_done;

  mzp_reasm_cellq #(
      .DEPTH  (CFG.fab_rx_fifo_cells),
      .NUM_CTX(NUM_CTX),
      .RAM_ID (RAM_ID_FIFO)
  ) u_cellq (
      .clk            (clk),
      .rst_n          (rst_n),
      .run            (run),
      .fab_rx_valid   (fab_rx_valid),
      .fab_rx_hdr     (fab_rx_hdr),
      .fab_rx_data    (fab_rx_data),
      .fab_rx_credit  (fab_rx_credit),
      .overflow       (overflow),
      .tmo_valid      (tmo_valid),
      .tmo_ctx        (tmo_ctx),
      .tmo_done       (tmo_done),
      .issue          (issue),
      .issue_ctx      (issue_ctx),
      .s1_valid       (s1_valid),
      .s1_tmo         (s1_tmo),
      .s1_ctx         (s1_ctx),
      .s1_hdr         (s1_hdr),
      .stall          (stall),
      .s1_done        (s1_done),
      .ctrl_take      (ctrl_take),
      .ctrl_cell_valid(ctrl_cell_valid),
      .ctrl_cell_hdr  (ctrl_cell_hdr),
      .ctrl_cell_data (ctrl_cell_data),
      .rdata          (fifo_rdata),
      .uncorr         (fifo_uncorr),
      .ram_ctl        (ram_ctl),
      .ram_err        (ram_err[2]),
      .init_done      (fifo_init_done)
  );

  // ---------------------------------------------------------------------------
  // Context RAMs

  logic st_wr;
  state_t st_wdata;
  logic ctx_rvalid;
  state_t st_rdata;
  logic st_uncorr;
  mzp_reasm_slot_t slot_rdata;
  logic slot_uncorr;
  logic [NUM_STG-1:0] stg_wr;
  logic [NUM_STG-1:0][SLOT_BITS-1:0] stg_wdata;
  logic [NUM_STG-1:0][SLOT_BITS-1:0] stg_rdata;
  logic [NUM_STG-1:0] stg_uncorr;
  logic [NUM_HDR-1:0] hdr_wr;
  logic [NUM_HDR-1:0][SLOT_BITS-1:0] hdr_wdata;
  logic [NUM_HDR-1:0][SLOT_BITS-1:0] hdr_rdata;
  logic [NUM_HDR-1:0] hdr_uncorr;
  logic ctx_init_done;

  mzp_reasm_ctxram #(
      .state_t     (state_t),
      .NUM_CTX     (NUM_CTX),
      .NUM_STG     (NUM_STG),
      .NUM_HDR     (NUM_HDR),
      .HAS_BANK0   (1'b1),
      .RAM_ID_STATE(RAM_ID_STATE),
      .RAM_ID_AUX  (RAM_ID_AUX)
  ) u_ctx (
      .clk         (clk),
      .rst_n       (rst_n),
      .rd_en       (issue),
      .rd_ctx      (issue_ctx),
      .wr_ctx_valid(s1_valid),
      .wr_ctx      (s1_ctx),
      .st_wr       (st_wr),
      .st_wdata    (st_wdata),
      .stg_wr      (stg_wr),
      .stg_wdata   (stg_wdata),
      .hdr_wr      (hdr_wr),
      .hdr_wdata   (hdr_wdata),
      .slot_wr     (slot_wr),
      .slot_wr_ctx (slot_wr_ctx),
      .slot_wr_data(slot_wr_data),
      .rvalid      (ctx_rvalid),
      .st          (st_rdata),
      .st_uncorr   (st_uncorr),
      .slot        (slot_rdata),
      .slot_uncorr (slot_uncorr),
      .stg         (stg_rdata),
      .stg_uncorr  (stg_uncorr),
      .hdr         (hdr_rdata),
      .hdr_uncorr  (hdr_uncorr),
      .ram_ctl     (ram_ctl),
      .ram_err     (ram_err[0:1]),
      .init_done   (ctx_init_done)
  );

  assign init_done = ctx_init_done && fifo_init_done;

  // ---------------------------------------------------------------------------
  // Output queues

  logic pool_pop;
  logic pool_out_valid;
  mzp_chunk_t pool_head;
  logic wr_push0;
  logic wr_push1;
  mzp_reasm_wr_t wr_data0;
  mzp_reasm_wr_t wr_data1;
  logic [WCW-1:0] wr_space;
  logic [MARK_W-1:0] wr_pushed;
  logic fin_push0;
  logic fin_push1;
  mzp_reasm_fin_t fin_data0;
  mzp_reasm_fin_t fin_data1;
  logic [MARK_W-1:0] fin_mark0;
  logic [MARK_W-1:0] fin_mark1;
  logic [NCW-1:0] fin_space;
  logic rel_push;
  mzp_reasm_rel_t rel_data;
  logic [LCW-1:0] rel_space;
  logic areq_push;
  mzp_reasm_areq_t areq_data;
  logic [RCW-1:0] areq_space;

  mzp_reasm_outq #(
      .POOL_DEPTH(POOL_DEPTH),
      .WR_DEPTH  (WR_DEPTH),
      .FIN_DEPTH (FIN_DEPTH),
      .REQ_DEPTH (REQ_DEPTH),
      .REL_DEPTH (REL_DEPTH)
  ) u_outq (
      .clk           (clk),
      .rst_n         (rst_n),
      .run           (run),
      .pool_want     (pool_want),
      .pool_req_sent (pool_req_sent),
      .pool_rsp_valid(pool_rsp_valid),
      .pool_rsp      (pool_rsp),
      .pool_pop      (pool_pop),
      .pool_out_valid(pool_out_valid),
      .pool_head     (pool_head),
      .pool_refused  (pool_refused),
      .wr_push0      (wr_push0),
      .wr_data0      (wr_data0),
      .wr_push1      (wr_push1),
      .wr_data1      (wr_data1),
      .wr_push2      (beat0_push),
      .wr_data2      (beat0_wr),
      .wr_space      (wr_space),
      .wr_pushed     (wr_pushed),
      .wr_popped     (wr_popped),
      .wr_valid      (wr_valid),
      .wr_ready      (wr_ready),
      .wr            (wr),
      .wr_valid1     (wr_valid1),
      .wr_ready1     (wr_ready1),
      .wr1           (wr1),
      .fin_push0     (fin_push0),
      .fin_data0     (fin_data0),
      .fin_mark0     (fin_mark0),
      .fin_push1     (fin_push1),
      .fin_data1     (fin_data1),
      .fin_mark1     (fin_mark1),
      .fin_space     (fin_space),
      .fin_valid     (fin_valid),
      .fin_ready     (fin_ready),
      .fin           (fin),
      .fin_mark      (fin_head_mark),
      .err_valid     (err_valid),
      .err_tag       (err_tag),
      .rel_push      (rel_push),
      .rel_data      (rel_data),
      .rel_space     (rel_space),
      .rel_valid     (rel_valid),
      .rel_ready     (rel_ready),
      .rel           (rel),
      .areq_push     (areq_push),
      .areq_data     (areq_data),
      .areq_space    (areq_space),
      .areq_valid    (areq_valid),
      .areq_ready    (areq_ready),
      .areq          (areq)
  );

  // Leave room for the cell stage's own two writes beside a beat 0
  assign beat0_room = (32'(wr_space) >= 3);

  // ---------------------------------------------------------------------------
  // Cell stage

  mzp_reasm_fab_cell #(
      .CFG      (CFG),
      .WR_DEPTH (WR_DEPTH),
      .FIN_DEPTH(FIN_DEPTH),
      .REQ_DEPTH(REQ_DEPTH),
      .REL_DEPTH(REL_DEPTH)
  ) u_cell (
      .clk           (clk),
      .rst_n         (rst_n),
      .now           (now),
      .timeout       (timeout),
      .s1_valid      (s1_valid),
      .s1_tmo        (s1_tmo),
      .s1_ctx        (s1_ctx),
      .s1_hdr        (s1_hdr),
      .cd            (fifo_rdata),
      .fifo_uncorr   (fifo_uncorr),
      .ctx_rvalid    (ctx_rvalid),
      .st            (st_rdata),
      .st_uncorr     (st_uncorr),
      .slot_rdata    (slot_rdata),
      .slot_uncorr   (slot_uncorr),
      .stg_rdata     (stg_rdata),
      .stg_uncorr    (stg_uncorr),
      .hdr_rdata     (hdr_rdata),
      .hdr_uncorr    (hdr_uncorr),
      .stall         (stall),
      .s1_done       (s1_done),
      .ctrl_take     (ctrl_take),
      .st_wr         (st_wr),
      .st_wdata      (st_wdata),
      .stg_wr        (stg_wr),
      .stg_wdata     (stg_wdata),
      .hdr_wr        (hdr_wr),
      .hdr_wdata     (hdr_wdata),
      .shadow_wr     (shadow_wr),
      .shadow_ctx    (shadow_ctx),
      .shadow        (shadow),
      .pool_out_valid(pool_out_valid),
      .pool_head     (pool_head),
      .pool_refused  (pool_refused),
      .pool_pop      (pool_pop),
      .wr_space      (wr_space),
      .fin_space     (fin_space),
      .rel_space     (rel_space),
      .areq_space    (areq_space),
      .wr_pushed     (wr_pushed),
      .wr_push0      (wr_push0),
      .wr_data0      (wr_data0),
      .wr_push1      (wr_push1),
      .wr_data1      (wr_data1),
      .fin_push0     (fin_push0),
      .fin_data0     (fin_data0),
      .fin_mark0     (fin_mark0),
      .fin_push1     (fin_push1),
      .fin_data1     (fin_data1),
      .fin_mark1     (fin_mark1),
      .rel_push      (rel_push),
      .rel_data      (rel_data),
      .areq_push     (areq_push),
      .areq_data     (areq_data),
      .err_valid     (err_valid),
      .err_tag       (err_tag),
      .drop_valid    (drop_valid),
      .drop_reason   (drop_reason),
      .drop_bytes    (drop_bytes)
  );

endmodule
