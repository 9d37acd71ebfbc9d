// Fabric scheduler at the reduced layout size

module mzp_fabsched_small
  import mzp_pkg::*;
#(
    localparam mzp_cfg_t    CFG       = mzp_cfg_preset(MZP_BUILD_SMALL),
    localparam int unsigned NUM_RAMS  = 4,
    localparam int unsigned NUM_PORTS = CFG.num_fab_ports,
    localparam int unsigned NUM_VOQ   = CFG.num_fab_ports * 8,
    localparam int unsigned VOQ_IDX_W = $clog2(NUM_VOQ)
) (
    input logic clk,
    input logic rst_n,

    input  logic                        run,
    input  mzp_ram_ctl_t                ram_ctl,
    output mzp_ram_err_t [NUM_RAMS-1:0] ram_err,
    output logic                        init_done,
    input  mzp_csr_req_t                csr_req,
    output mzp_csr_rsp_t                csr_rsp,
    output logic         [ NUM_IRQ-1:0] irq_evt,

    // Table window
    input  logic         tbl_req_valid,
    output logic         tbl_req_ready,
    input  mzp_tbl_req_t tbl_req,
    output logic         tbl_rsp_valid,
    output mzp_tbl_rsp_t tbl_rsp,
    input  logic         tbl_barrier_req,
    output logic         tbl_barrier_done,

    // VOQ events from the queue manager
    input  logic        evt_valid,
    output logic        evt_ready,
    input  mzp_qevent_t evt,

    // Dequeue requests and their responses
    output logic         deq_valid,
    input  logic         deq_ready,
    output mzp_deq_req_t deq,
    input  logic         rsp_valid,
    input  mzp_deq_rsp_t rsp,

    // Output segmentation, fabric stream
    output logic                         cmd_valid,
    input  logic                         cmd_ready,
    output mzp_seg_cmd_t                 cmd,
    input  logic         [NUM_PORTS-1:0] dst_credit_ok,
    input  logic         [  NUM_VOQ-1:0] voq_parked,

    // Byte backlog of a VOQ after a change, lane 1 newer than lane 0
    input logic [mzp_fabsched_pkg::FAB_BACKLOG_LANES-1:0] backlog_valid,
    input logic [mzp_fabsched_pkg::FAB_BACKLOG_LANES-1:0][VOQ_IDX_W-1:0] backlog_voq,
    input logic [mzp_fabsched_pkg::FAB_BACKLOG_LANES-1:0][mzp_fabsched_pkg::FAB_BACKLOG_W-1:0] backlog_bytes,

    // Control cells from reassembly and to output segmentation, which keeps one credit per
    // destination for them while the exchange runs (ctrl_keep) and takes one when
    // ctrl_credit_ok is high
    output logic                   ctrl_keep,
    input  logic [  NUM_PORTS-1:0] ctrl_credit_ok,
    input  logic                   ctrl_rx_valid,
    input  logic [ CELL_HDR_W-1:0] ctrl_rx_hdr,
    input  logic [CELL_DATA_W-1:0] ctrl_rx_data,
    output logic                   ctrl_tx_valid,
    input  logic                   ctrl_tx_ready,
    output logic [ CELL_HDR_W-1:0] ctrl_tx_hdr,
    output logic [CELL_DATA_W-1:0] ctrl_tx_data,

    // Statistics event: control cells replaced before they were sent
    output mzp_stat_evt_t stat_ctrl_lost
);

  logic unit_rst_n;

  // Synchronize the reset as the top does, so that layout times the reset tree of the unit
  mzp_rst_sync u_rst_sync (
      .clk        (clk),
      .rst_n_async(rst_n),
      .rst_n      (unit_rst_n)
  );

  mzp_fabsched #(
      .CFG(CFG)
  ) u_fabsched (
      .clk             (clk),
      .rst_n           (unit_rst_n),
      .run             (run),
      .ram_ctl         (ram_ctl),
      .ram_err         (ram_err),
      .init_done       (init_done),
      .csr_req         (csr_req),
      .csr_rsp         (csr_rsp),
      .irq_evt         (irq_evt),
      .tbl_req_valid   (tbl_req_valid),
      .tbl_req_ready   (tbl_req_ready),
      .tbl_req         (tbl_req),
      .tbl_rsp_valid   (tbl_rsp_valid),
      .tbl_rsp         (tbl_rsp),
      .tbl_barrier_req (tbl_barrier_req),
      .tbl_barrier_done(tbl_barrier_done),
      .evt_valid       (evt_valid),
      .evt_ready       (evt_ready),
      .evt             (evt),
      .deq_valid       (deq_valid),
      .deq_ready       (deq_ready),
      .deq             (deq),
      .rsp_valid       (rsp_valid),
      .rsp             (rsp),
      .cmd_valid       (cmd_valid),
      .cmd_ready       (cmd_ready),
      .cmd             (cmd),
      .dst_credit_ok   (dst_credit_ok),
      .voq_parked      (voq_parked),
      .backlog_valid   (backlog_valid),
      .backlog_voq     (backlog_voq),
      .backlog_bytes   (backlog_bytes),
      .ctrl_keep       (ctrl_keep),
      .ctrl_credit_ok  (ctrl_credit_ok),
      .ctrl_rx_valid   (ctrl_rx_valid),
      .ctrl_rx_hdr     (ctrl_rx_hdr),
      .ctrl_rx_data    (ctrl_rx_data),
      .ctrl_tx_valid   (ctrl_tx_valid),
      .ctrl_tx_ready   (ctrl_tx_ready),
      .ctrl_tx_hdr     (ctrl_tx_hdr),
      .ctrl_tx_data    (ctrl_tx_data),
      .stat_ctrl_lost  (stat_ctrl_lost)
  );

endmodule
