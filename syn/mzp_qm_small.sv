// Queue manager at the reduced layout size

module mzp_qm_small
  import mzp_pkg::*;
#(
    localparam mzp_cfg_t CFG = mzp_cfg_preset(MZP_BUILD_SMALL),
    localparam int unsigned NUM_RAMS = 6,
    localparam int unsigned VOQ_W = $clog2(CFG.num_fab_ports * 8)
) (
    input  logic                        clk,
    input  logic                        rst_n,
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

    // Buffer status for admission
    input mzp_buf_status_t buf_status,

    // Enqueue from resolution
    input  logic     enq_valid,
    output logic     enq_ready,
    input  mzp_enq_t enq,

    // Line scheduler
    input  logic         line_deq_valid,
    output logic         line_deq_ready,
    input  mzp_deq_req_t line_deq,
    output logic         line_rsp_valid,
    output mzp_deq_rsp_t line_rsp,
    output logic         line_evt_valid,
    input  logic         line_evt_ready,
    output mzp_qevent_t  line_evt,

    // Fabric scheduler
    input  logic         fab_deq_valid,
    output logic         fab_deq_ready,
    input  mzp_deq_req_t fab_deq,
    output logic         fab_rsp_valid,
    output mzp_deq_rsp_t fab_rsp,
    output logic         fab_evt_valid,
    input  logic         fab_evt_ready,
    output mzp_qevent_t  fab_evt,

    // Releases of discarded and dropped packets
    output logic         rel_valid,
    input  logic         rel_ready,
    output mzp_release_t rel,

    // Byte backlog of the VOQs
    output logic [mzp_qm_pkg::QM_BACKLOG_LANES-1:0]                               backlog_valid,
    output logic [mzp_qm_pkg::QM_BACKLOG_LANES-1:0][                   VOQ_W-1:0] backlog_voq,
    output logic [mzp_qm_pkg::QM_BACKLOG_LANES-1:0][mzp_qm_pkg::QM_BACKLOG_W-1:0] backlog_bytes
);

  logic unit_rst_n;

  // Synchronize the reset as the top does, so that layout times the reset tree of the unit
  mzp_rst_sync u_rst_sync (
      .clk        (clk),
      .rst_n_async(rst_n),
      .rst_n      (unit_rst_n)
  );

  mzp_qm #(
      .CFG(CFG)
  ) u_qm (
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
      .rel_valid       (rel_valid),
      .rel_ready       (rel_ready),
      .rel             (rel),
      .backlog_valid   (backlog_valid),
      .backlog_voq     (backlog_voq),
      .backlog_bytes   (backlog_bytes)
  );

endmodule
