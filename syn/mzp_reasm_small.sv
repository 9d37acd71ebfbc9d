// Reassembly at the reduced layout size

module mzp_reasm_small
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

    // Statistics events: drops by reason, and cells lost to a full fabric receive FIFO
    output mzp_stat_evt_t [mzp_reasm_pkg::NUM_REASONS-1:0] stat_drop,
    output mzp_stat_evt_t                                  stat_overflow,

    // Line receive
    input  logic                   line_rx_tvalid,
    output logic                   line_rx_tready,
    input  logic [LINE_DATA_W-1:0] line_rx_tdata,
    input  logic [LINE_KEEP_W-1:0] line_rx_tkeep,
    input  logic                   line_rx_tlast,
    input  logic [       IF_W-1:0] line_rx_tid,
    input  logic                   line_rx_tuser,

    // Fabric receive and control cells
    input  logic                   fab_rx_valid,
    input  logic [ CELL_HDR_W-1:0] fab_rx_hdr,
    input  logic [CELL_DATA_W-1:0] fab_rx_data,
    output logic                   fab_rx_credit,
    output logic                   ctrl_cell_valid,
    output logic [ CELL_HDR_W-1:0] ctrl_cell_hdr,
    output logic [CELL_DATA_W-1:0] ctrl_cell_data,

    // Processor receive
    input  logic                   proc_rx_tvalid,
    output logic                   proc_rx_tready,
    input  logic [PROC_DATA_W-1:0] proc_rx_tdata,
    input  logic [PROC_KEEP_W-1:0] proc_rx_tkeep,
    input  logic                   proc_rx_tlast,
    input  logic                   proc_rx_tuser,

    // Buffer manager
    output logic           alloc_req_valid,
    input  logic           alloc_req_ready,
    output mzp_alloc_req_t alloc_req,
    input  logic           alloc_rsp_valid,
    input  mzp_alloc_rsp_t alloc_rsp,
    output logic           rel_valid,
    input  logic           rel_ready,
    output mzp_release_t   rel,

    // Memory port, one write stream per channel
    output logic          [1:0] chunk_wr_valid,
    input  logic          [1:0] chunk_wr_ready,
    output mzp_chunk_wr_t [1:0] chunk_wr,
    input  logic          [1:0] wr_rsp_valid,
    input  mzp_wr_rsp_t   [1:0] wr_rsp,

    // Resolution
    output logic         hdr_rec_valid,
    input  logic         hdr_rec_ready,
    output mzp_hdr_rec_t hdr_rec
);

  logic          unit_rst_n;
  mzp_ram_err_t  unit_ram_err       [NUM_RAMS];
  logic          unit_chunk_wr_valid[       2];
  logic          unit_chunk_wr_ready[       2];
  mzp_chunk_wr_t unit_chunk_wr      [       2];
  logic          unit_wr_rsp_valid  [       2];
  mzp_wr_rsp_t   unit_wr_rsp        [       2];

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
  for (genvar i = 0; i < 2; i++) begin : g_chunk_wr_valid
    assign chunk_wr_valid[i] = unit_chunk_wr_valid[i];
  end
  for (genvar i = 0; i < 2; i++) begin : g_chunk_wr_ready
    assign unit_chunk_wr_ready[i] = chunk_wr_ready[i];
  end
  for (genvar i = 0; i < 2; i++) begin : g_chunk_wr
    assign chunk_wr[i] = unit_chunk_wr[i];
  end
  for (genvar i = 0; i < 2; i++) begin : g_wr_rsp_valid
    assign unit_wr_rsp_valid[i] = wr_rsp_valid[i];
  end
  for (genvar i = 0; i < 2; i++) begin : g_wr_rsp
    assign unit_wr_rsp[i] = wr_rsp[i];
  end

  mzp_reasm #(
      .CFG(CFG)
  ) u_reasm (
      .clk            (clk),
      .rst_n          (unit_rst_n),
      .run            (run),
      .ram_ctl        (ram_ctl),
      .ram_err        (unit_ram_err),
      .init_done      (init_done),
      .csr_req        (csr_req),
      .csr_rsp        (csr_rsp),
      .irq_evt        (irq_evt),
      .stat_drop      (stat_drop),
      .stat_overflow  (stat_overflow),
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
      .rel_valid      (rel_valid),
      .rel_ready      (rel_ready),
      .rel            (rel),
      .chunk_wr_valid (unit_chunk_wr_valid),
      .chunk_wr_ready (unit_chunk_wr_ready),
      .chunk_wr       (unit_chunk_wr),
      .wr_rsp_valid   (unit_wr_rsp_valid),
      .wr_rsp         (unit_wr_rsp),
      .hdr_rec_valid  (hdr_rec_valid),
      .hdr_rec_ready  (hdr_rec_ready),
      .hdr_rec        (hdr_rec)
  );

endmodule
