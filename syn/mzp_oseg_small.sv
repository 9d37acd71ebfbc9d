// Output segmentation at the reduced layout size

module mzp_oseg_small
  import mzp_pkg::*;
#(
    localparam mzp_cfg_t    CFG         = mzp_cfg_preset(MZP_BUILD_SMALL),
    localparam int unsigned NUM_RAMS    = 4,
    localparam int unsigned NUM_STREAMS = NUM_RD_SRC,
    localparam int unsigned NUM_PORTS   = CFG.num_fab_ports,
    localparam int unsigned NUM_VOQ     = CFG.num_fab_ports * CFG.num_classes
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

    // Commands from the schedulers
    input  logic         line_cmd_valid,
    output logic         line_cmd_ready,
    input  mzp_seg_cmd_t line_cmd,
    input  logic         proc_cmd_valid,
    output logic         proc_cmd_ready,
    input  mzp_seg_cmd_t proc_cmd,
    input  logic         fab_cmd_valid,
    output logic         fab_cmd_ready,
    input  mzp_seg_cmd_t fab_cmd,

    // Fabric state for the fabric scheduler
    output logic [NUM_PORTS-1:0] dst_credit_ok,
    output logic [NUM_PORTS-1:0] ctrl_credit_ok,
    output logic [  NUM_VOQ-1:0] voq_parked,

    // Control cells from the fabric scheduler, with one credit per destination kept for them
    // while ctrl_keep is high
    input  logic                   ctrl_keep,
    input  logic                   fab_ctrl_valid,
    output logic                   fab_ctrl_ready,
    input  logic [ CELL_HDR_W-1:0] fab_ctrl_hdr,
    input  logic [CELL_DATA_W-1:0] fab_ctrl_data,

    // Link reads to the buffer manager
    output logic          link_rd_valid,
    input  logic          link_rd_ready,
    output mzp_link_rd_t  link_rd,
    input  logic          link_rsp_valid,
    input  mzp_link_rsp_t link_rsp,

    // Chunk reads to the memory port, indexed by RD_LINE, RD_FABRIC and RD_PROC
    output logic          [NUM_STREAMS-1:0] chunk_rd_valid,
    input  logic          [NUM_STREAMS-1:0] chunk_rd_ready,
    output mzp_chunk_rd_t [NUM_STREAMS-1:0] chunk_rd,
    input  logic          [NUM_STREAMS-1:0] rd_data_valid,
    output logic          [NUM_STREAMS-1:0] rd_data_ready,
    input  mzp_rd_data_t  [NUM_STREAMS-1:0] rd_data,

    // Releases to the buffer manager
    output logic         rel_valid,
    input  logic         rel_ready,
    output mzp_release_t rel,

    // Line transmit
    output logic                   line_tx_tvalid,
    input  logic                   line_tx_tready,
    output logic [LINE_DATA_W-1:0] line_tx_tdata,
    output logic [LINE_KEEP_W-1:0] line_tx_tkeep,
    output logic                   line_tx_tlast,
    output logic [       IF_W-1:0] line_tx_tid,
    output logic                   line_tx_tuser,

    // Processor transmit
    output logic                   proc_tx_tvalid,
    input  logic                   proc_tx_tready,
    output logic [PROC_DATA_W-1:0] proc_tx_tdata,
    output logic [PROC_KEEP_W-1:0] proc_tx_tkeep,
    output logic                   proc_tx_tlast,
    output logic                   proc_tx_tuser,

    // Fabric transmit and its credits
    output logic                   fab_tx_valid,
    output logic [ CELL_HDR_W-1:0] fab_tx_hdr,
    output logic [CELL_DATA_W-1:0] fab_tx_data,
    input  logic                   fab_tx_credit_valid,
    input  logic [     PORT_W-1:0] fab_tx_credit_dst,

    // Statistics events: line, processor and fabric packets sent bad, parked packets lost
    output mzp_stat_evt_t stat_line_err,
    output mzp_stat_evt_t stat_proc_err,
    output mzp_stat_evt_t stat_fab_err,
    output mzp_stat_evt_t stat_park_lost
);

  logic          unit_rst_n;
  mzp_chunk_rd_t unit_chunk_rd[NUM_STREAMS];
  mzp_rd_data_t  unit_rd_data [NUM_STREAMS];

  // Synchronize the reset as the top does, so that layout times the reset tree of the unit
  mzp_rst_sync u_rst_sync (
      .clk        (clk),
      .rst_n_async(rst_n),
      .rst_n      (unit_rst_n)
  );

  // Carry the unpacked ports of the unit on packed ports
  for (genvar i = 0; i < NUM_STREAMS; i++) begin : g_chunk_rd
    assign chunk_rd[i] = unit_chunk_rd[i];
  end
  for (genvar i = 0; i < NUM_STREAMS; i++) begin : g_rd_data
    assign unit_rd_data[i] = rd_data[i];
  end

  mzp_oseg #(
      .CFG(CFG)
  ) u_oseg (
      .clk                (clk),
      .rst_n              (unit_rst_n),
      .run                (run),
      .ram_ctl            (ram_ctl),
      .ram_err            (ram_err),
      .init_done          (init_done),
      .csr_req            (csr_req),
      .csr_rsp            (csr_rsp),
      .irq_evt            (irq_evt),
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
      .voq_parked         (voq_parked),
      .ctrl_keep          (ctrl_keep),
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
      .chunk_rd           (unit_chunk_rd),
      .rd_data_valid      (rd_data_valid),
      .rd_data_ready      (rd_data_ready),
      .rd_data            (unit_rd_data),
      .rel_valid          (rel_valid),
      .rel_ready          (rel_ready),
      .rel                (rel),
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
      .stat_line_err      (stat_line_err),
      .stat_proc_err      (stat_proc_err),
      .stat_fab_err       (stat_fab_err),
      .stat_park_lost     (stat_park_lost)
  );

endmodule
