// Buffer manager at the reduced layout size

module mzp_bufmgr_small
  import mzp_pkg::*;
#(
    localparam mzp_cfg_t    CFG      = mzp_cfg_preset(MZP_BUILD_SMALL),
    localparam int unsigned NUM_RAMS = 5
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

    // Allocation
    input  logic           alloc_req_valid,
    output logic           alloc_req_ready,
    input  mzp_alloc_req_t alloc_req,
    output logic           alloc_rsp_valid,
    output mzp_alloc_rsp_t alloc_rsp,

    // Copy counts and releases
    input  logic                            count_wr_valid,
    output logic                            count_wr_ready,
    input  mzp_count_wr_t                   count_wr,
    input  logic          [NUM_REL_SRC-1:0] rel_valid,
    output logic          [NUM_REL_SRC-1:0] rel_ready,
    input  mzp_release_t  [NUM_REL_SRC-1:0] rel,

    // Link reads
    input  logic          link_rd_valid,
    output logic          link_rd_ready,
    input  mzp_link_rd_t  link_rd,
    output logic          link_rsp_valid,
    output mzp_link_rsp_t link_rsp,

    // Free-list rings through the memory port
    output logic                 ring_wr_valid,
    input  logic                 ring_wr_ready,
    output mzp_ring_wr_t         ring_wr,
    input  logic           [1:0] ring_wr_rsp_valid,
    input  mzp_wr_rsp_t    [1:0] ring_wr_rsp,
    output logic                 ring_rd_valid,
    input  logic                 ring_rd_ready,
    output mzp_ring_rd_t         ring_rd,
    input  logic                 ring_data_valid,
    input  mzp_ring_data_t       ring_data,

    // Free chunks for admission
    output mzp_buf_status_t buf_status,

    // Statistics events: leaked chunks, ring write and read errors, releases of a zero count
    output mzp_stat_evt_t stat_leak,
    output mzp_stat_evt_t stat_ring_wr_err,
    output mzp_stat_evt_t stat_ring_rd_err,
    output mzp_stat_evt_t stat_underflow
);

  logic         unit_rst_n;
  mzp_ram_err_t unit_ram_err    [   NUM_RAMS];
  mzp_release_t unit_rel        [NUM_REL_SRC];
  mzp_wr_rsp_t  unit_ring_wr_rsp[          2];

  // Synchronize the reset as the top does, so that layout times the reset tree of the unit
  mzp_rst_sync u_rst_sync (
      .clk        (clk),
      .rst_n_async(rst_n),
      .rst_n      (unit_rst_n)
  );

  // Carry the unpacked ports of the unit on packed ports
  for (genvar i = 0; i < NUM_RAMS; i++) begin : g_ram_err
    assign ram_err[i] = unit_ram_err[i];
  end
  for (genvar i = 0; i < NUM_REL_SRC; i++) begin : g_rel
    assign unit_rel[i] = rel[i];
  end
  for (genvar i = 0; i < 2; i++) begin : g_ring_wr_rsp
    assign unit_ring_wr_rsp[i] = ring_wr_rsp[i];
  end

  mzp_bufmgr #(
      .CFG(CFG)
  ) u_bufmgr (
      .clk              (clk),
      .rst_n            (unit_rst_n),
      .run              (run),
      .ram_ctl          (ram_ctl),
      .ram_err          (unit_ram_err),
      .init_done        (init_done),
      .csr_req          (csr_req),
      .csr_rsp          (csr_rsp),
      .irq_evt          (irq_evt),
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
      .rel              (unit_rel),
      .link_rd_valid    (link_rd_valid),
      .link_rd_ready    (link_rd_ready),
      .link_rd          (link_rd),
      .link_rsp_valid   (link_rsp_valid),
      .link_rsp         (link_rsp),
      .ring_wr_valid    (ring_wr_valid),
      .ring_wr_ready    (ring_wr_ready),
      .ring_wr          (ring_wr),
      .ring_wr_rsp_valid(ring_wr_rsp_valid),
      .ring_wr_rsp      (unit_ring_wr_rsp),
      .ring_rd_valid    (ring_rd_valid),
      .ring_rd_ready    (ring_rd_ready),
      .ring_rd          (ring_rd),
      .ring_data_valid  (ring_data_valid),
      .ring_data        (ring_data),
      .buf_status       (buf_status),
      .stat_leak        (stat_leak),
      .stat_ring_wr_err (stat_ring_wr_err),
      .stat_ring_rd_err (stat_ring_rd_err),
      .stat_underflow   (stat_underflow)
  );

endmodule
