// Line scheduler at the reduced layout size

module mzp_linesched_small
  import mzp_pkg::*;
#(
    localparam mzp_cfg_t    CFG      = mzp_cfg_preset(MZP_BUILD_SMALL),
    localparam int unsigned NUM_RAMS = 8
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

    // Queue events from the queue manager
    input  logic        evt_valid,
    output logic        evt_ready,
    input  mzp_qevent_t evt,

    // Dequeue requests and their responses
    output logic         deq_valid,
    input  logic         deq_ready,
    output mzp_deq_req_t deq,
    input  logic         rsp_valid,
    input  mzp_deq_rsp_t rsp,

    // Output segmentation, line and processor streams
    output logic         line_cmd_valid,
    input  logic         line_cmd_ready,
    output mzp_seg_cmd_t line_cmd,
    output logic         proc_cmd_valid,
    input  logic         proc_cmd_ready,
    output mzp_seg_cmd_t proc_cmd,

    // Processor window credits from resolution
    input  logic            proc_credit_valid,
    output logic            proc_credit_ready,
    input  logic [PQ_W-1:0] proc_credit_queue,
    input  logic [     3:0] proc_credit_count,

    // Statistics event: window credits beyond the packets outstanding
    output mzp_stat_evt_t stat_excess
);

  logic unit_rst_n;

  // Synchronize the reset as the top does, so that layout times the reset tree of the unit
  mzp_rst_sync u_rst_sync (
      .clk        (clk),
      .rst_n_async(rst_n),
      .rst_n      (unit_rst_n)
  );

  mzp_linesched #(
      .CFG(CFG)
  ) u_linesched (
      .clk              (clk),
      .rst_n            (unit_rst_n),
      .run              (run),
      .ram_ctl          (ram_ctl),
      .ram_err          (ram_err),
      .init_done        (init_done),
      .csr_req          (csr_req),
      .csr_rsp          (csr_rsp),
      .irq_evt          (irq_evt),
      .tbl_req_valid    (tbl_req_valid),
      .tbl_req_ready    (tbl_req_ready),
      .tbl_req          (tbl_req),
      .tbl_rsp_valid    (tbl_rsp_valid),
      .tbl_rsp          (tbl_rsp),
      .tbl_barrier_req  (tbl_barrier_req),
      .tbl_barrier_done (tbl_barrier_done),
      .evt_valid        (evt_valid),
      .evt_ready        (evt_ready),
      .evt              (evt),
      .deq_valid        (deq_valid),
      .deq_ready        (deq_ready),
      .deq              (deq),
      .rsp_valid        (rsp_valid),
      .rsp              (rsp),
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
      .stat_excess      (stat_excess)
  );

endmodule
