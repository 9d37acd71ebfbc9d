// Memory port at the reduced layout size

module mzp_memport_small
  import mzp_pkg::*;
#(
    localparam mzp_cfg_t    CFG          = mzp_cfg_preset(MZP_BUILD_SMALL),
    localparam int unsigned NUM_RAMS     = 2,
    localparam int unsigned NUM_CHANNELS = 2,
    localparam int unsigned NUM_STREAMS  = NUM_RD_SRC,
    localparam int unsigned ID_W         = MEM_ID_W,
    localparam int unsigned ADDR_W       = MEM_ADDR_W,
    localparam int unsigned DATA_W       = MEM_DATA_W,
    localparam int unsigned STRB_W       = MEM_STRB_W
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

    // Chunk writes from reassembly and their responses, one port per channel
    input  logic          [NUM_CHANNELS-1:0] chunk_wr_valid,
    output logic          [NUM_CHANNELS-1:0] chunk_wr_ready,
    input  mzp_chunk_wr_t [NUM_CHANNELS-1:0] chunk_wr,
    output logic          [NUM_CHANNELS-1:0] chunk_wr_rsp_valid,
    output mzp_wr_rsp_t   [NUM_CHANNELS-1:0] chunk_wr_rsp,

    // Ring writes from the buffer manager and their responses per channel
    input  logic                            ring_wr_valid,
    output logic                            ring_wr_ready,
    input  mzp_ring_wr_t                    ring_wr,
    output logic         [NUM_CHANNELS-1:0] ring_wr_rsp_valid,
    output mzp_wr_rsp_t  [NUM_CHANNELS-1:0] ring_wr_rsp,

    // Ring reads from the buffer manager
    input  logic           ring_rd_valid,
    output logic           ring_rd_ready,
    input  mzp_ring_rd_t   ring_rd,
    output logic           ring_data_valid,
    output mzp_ring_data_t ring_data,

    // Chunk reads from output segmentation, indexed by RD_LINE, RD_FABRIC and RD_PROC
    input  logic          [NUM_STREAMS-1:0] chunk_rd_valid,
    output logic          [NUM_STREAMS-1:0] chunk_rd_ready,
    input  mzp_chunk_rd_t [NUM_STREAMS-1:0] chunk_rd,
    output logic          [NUM_STREAMS-1:0] rd_data_valid,
    input  logic          [NUM_STREAMS-1:0] rd_data_ready,
    output mzp_rd_data_t  [NUM_STREAMS-1:0] rd_data,

    // DRAM channel 0
    output logic [  ID_W-1:0] mem0_awid,
    output logic [ADDR_W-1:0] mem0_awaddr,
    output logic [       7:0] mem0_awlen,
    output logic [       2:0] mem0_awsize,
    output logic [       1:0] mem0_awburst,
    output logic              mem0_awvalid,
    input  logic              mem0_awready,
    output logic [DATA_W-1:0] mem0_wdata,
    output logic [STRB_W-1:0] mem0_wstrb,
    output logic              mem0_wlast,
    output logic              mem0_wvalid,
    input  logic              mem0_wready,
    input  logic [  ID_W-1:0] mem0_bid,
    input  logic [       1:0] mem0_bresp,
    input  logic              mem0_bvalid,
    output logic              mem0_bready,
    output logic [  ID_W-1:0] mem0_arid,
    output logic [ADDR_W-1:0] mem0_araddr,
    output logic [       7:0] mem0_arlen,
    output logic [       2:0] mem0_arsize,
    output logic [       1:0] mem0_arburst,
    output logic              mem0_arvalid,
    input  logic              mem0_arready,
    input  logic [  ID_W-1:0] mem0_rid,
    input  logic [DATA_W-1:0] mem0_rdata,
    input  logic [       1:0] mem0_rresp,
    input  logic              mem0_rlast,
    input  logic              mem0_rvalid,
    output logic              mem0_rready,

    // DRAM channel 1
    output logic [  ID_W-1:0] mem1_awid,
    output logic [ADDR_W-1:0] mem1_awaddr,
    output logic [       7:0] mem1_awlen,
    output logic [       2:0] mem1_awsize,
    output logic [       1:0] mem1_awburst,
    output logic              mem1_awvalid,
    input  logic              mem1_awready,
    output logic [DATA_W-1:0] mem1_wdata,
    output logic [STRB_W-1:0] mem1_wstrb,
    output logic              mem1_wlast,
    output logic              mem1_wvalid,
    input  logic              mem1_wready,
    input  logic [  ID_W-1:0] mem1_bid,
    input  logic [       1:0] mem1_bresp,
    input  logic              mem1_bvalid,
    output logic              mem1_bready,
    output logic [  ID_W-1:0] mem1_arid,
    output logic [ADDR_W-1:0] mem1_araddr,
    output logic [       7:0] mem1_arlen,
    output logic [       2:0] mem1_arsize,
    output logic [       1:0] mem1_arburst,
    output logic              mem1_arvalid,
    input  logic              mem1_arready,
    input  logic [  ID_W-1:0] mem1_rid,
    input  logic [DATA_W-1:0] mem1_rdata,
    input  logic [       1:0] mem1_rresp,
    input  logic              mem1_rlast,
    input  logic              mem1_rvalid,
    output logic              mem1_rready,

    // Statistics events: read beats and write responses with an error, per channel
    output mzp_stat_evt_t [1:0] stat_rd_err,
    output mzp_stat_evt_t [1:0] stat_wr_err
);

  logic          unit_rst_n;
  mzp_ram_err_t  unit_ram_err     [    NUM_RAMS];
  mzp_chunk_wr_t unit_chunk_wr    [NUM_CHANNELS];
  mzp_wr_rsp_t   unit_chunk_wr_rsp[NUM_CHANNELS];
  mzp_wr_rsp_t   unit_ring_wr_rsp [NUM_CHANNELS];
  mzp_chunk_rd_t unit_chunk_rd    [ NUM_STREAMS];
  mzp_rd_data_t  unit_rd_data     [ NUM_STREAMS];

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
  for (genvar i = 0; i < NUM_CHANNELS; i++) begin : g_chunk_wr
    assign unit_chunk_wr[i] = chunk_wr[i];
  end
  for (genvar i = 0; i < NUM_CHANNELS; i++) begin : g_chunk_wr_rsp
    assign chunk_wr_rsp[i] = unit_chunk_wr_rsp[i];
  end
  for (genvar i = 0; i < NUM_CHANNELS; i++) begin : g_ring_wr_rsp
    assign ring_wr_rsp[i] = unit_ring_wr_rsp[i];
  end
  for (genvar i = 0; i < NUM_STREAMS; i++) begin : g_chunk_rd
    assign unit_chunk_rd[i] = chunk_rd[i];
  end
  for (genvar i = 0; i < NUM_STREAMS; i++) begin : g_rd_data
    assign rd_data[i] = unit_rd_data[i];
  end

  mzp_memport #(
      .CFG(CFG)
  ) u_memport (
      .clk               (clk),
      .rst_n             (unit_rst_n),
      .run               (run),
      .ram_ctl           (ram_ctl),
      .ram_err           (unit_ram_err),
      .init_done         (init_done),
      .csr_req           (csr_req),
      .csr_rsp           (csr_rsp),
      .irq_evt           (irq_evt),
      .chunk_wr_valid    (chunk_wr_valid),
      .chunk_wr_ready    (chunk_wr_ready),
      .chunk_wr          (unit_chunk_wr),
      .chunk_wr_rsp_valid(chunk_wr_rsp_valid),
      .chunk_wr_rsp      (unit_chunk_wr_rsp),
      .ring_wr_valid     (ring_wr_valid),
      .ring_wr_ready     (ring_wr_ready),
      .ring_wr           (ring_wr),
      .ring_wr_rsp_valid (ring_wr_rsp_valid),
      .ring_wr_rsp       (unit_ring_wr_rsp),
      .ring_rd_valid     (ring_rd_valid),
      .ring_rd_ready     (ring_rd_ready),
      .ring_rd           (ring_rd),
      .ring_data_valid   (ring_data_valid),
      .ring_data         (ring_data),
      .chunk_rd_valid    (chunk_rd_valid),
      .chunk_rd_ready    (chunk_rd_ready),
      .chunk_rd          (unit_chunk_rd),
      .rd_data_valid     (rd_data_valid),
      .rd_data_ready     (rd_data_ready),
      .rd_data           (unit_rd_data),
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
      .stat_rd_err       (stat_rd_err),
      .stat_wr_err       (stat_wr_err)
  );

endmodule
