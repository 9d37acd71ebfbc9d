// Exact match at the reduced layout size

module mzp_exact_small
  import mzp_pkg::*;
#(
    localparam mzp_cfg_t    CFG      = mzp_cfg_preset(MZP_BUILD_SMALL),
    localparam int unsigned NUM_RAMS = 6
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

    // Lookups
    input  logic           req_valid,
    output logic           req_ready,
    input  mzp_exact_req_t req,
    output logic           rsp_valid,
    input  logic           rsp_ready,
    output mzp_exact_rsp_t rsp
);

  logic unit_rst_n;

  // Synchronize the reset as the top does, so that layout times the reset tree of the unit
  mzp_rst_sync u_rst_sync (
      .clk        (clk),
      .rst_n_async(rst_n),
      .rst_n      (unit_rst_n)
  );

  mzp_exact #(
      .CFG(CFG)
  ) u_exact (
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
      .req_valid       (req_valid),
      .req_ready       (req_ready),
      .req             (req),
      .rsp_valid       (rsp_valid),
      .rsp_ready       (rsp_ready),
      .rsp             (rsp)
  );

endmodule
