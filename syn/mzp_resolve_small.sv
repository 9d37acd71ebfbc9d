// Resolution and replication at the reduced layout size

module mzp_resolve_small
  import mzp_pkg::*;
#(
    localparam mzp_cfg_t CFG = mzp_cfg_preset(MZP_BUILD_SMALL),
    localparam int unsigned NUM_RAMS = 4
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

    // Multicast table window
    input  logic         tbl_req_valid,
    output logic         tbl_req_ready,
    input  mzp_tbl_req_t tbl_req,
    output logic         tbl_rsp_valid,
    output mzp_tbl_rsp_t tbl_rsp,
    input  logic         tbl_barrier_req,
    output logic         tbl_barrier_done,

    // Header records from reassembly
    input  logic         hdr_rec_valid,
    output logic         hdr_rec_ready,
    input  mzp_hdr_rec_t hdr_rec,

    // Route lookup
    output logic           route_req_valid,
    input  logic           route_req_ready,
    output mzp_route_req_t route_req,
    input  logic           route_rsp_valid,
    output logic           route_rsp_ready,
    input  mzp_route_rsp_t route_rsp,

    // Exact match
    output logic           exact_req_valid,
    input  logic           exact_req_ready,
    output mzp_exact_req_t exact_req,
    input  logic           exact_rsp_valid,
    output logic           exact_rsp_ready,
    input  mzp_exact_rsp_t exact_rsp,

    // General filter
    output logic        gf_req_valid,
    input  logic        gf_req_ready,
    output mzp_gf_req_t gf_req,
    input  logic        gf_rsp_valid,
    output logic        gf_rsp_ready,
    input  mzp_gf_rsp_t gf_rsp,

    // Copy counts to the buffer manager
    output logic          count_wr_valid,
    input  logic          count_wr_ready,
    output mzp_count_wr_t count_wr,

    // Enqueues to the queue manager
    output logic     enq_valid,
    input  logic     enq_ready,
    output mzp_enq_t enq,

    // Releases of dropped packets
    output logic         rel_valid,
    input  logic         rel_ready,
    output mzp_release_t rel,

    // Processor window credits to the line scheduler
    output logic            proc_credit_valid,
    input  logic            proc_credit_ready,
    output logic [PQ_W-1:0] proc_credit_queue,
    output logic [     3:0] proc_credit_count
);

  logic unit_rst_n;

  // Synchronize the reset as the top does, so that layout times the reset tree of the unit
  mzp_rst_sync u_rst_sync (
      .clk        (clk),
      .rst_n_async(rst_n),
      .rst_n      (unit_rst_n)
  );

  mzp_resolve #(
      .CFG(CFG)
  ) u_resolve (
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
      .rel_valid        (rel_valid),
      .rel_ready        (rel_ready),
      .rel              (rel),
      .proc_credit_valid(proc_credit_valid),
      .proc_credit_ready(proc_credit_ready),
      .proc_credit_queue(proc_credit_queue),
      .proc_credit_count(proc_credit_count)
  );

endmodule
