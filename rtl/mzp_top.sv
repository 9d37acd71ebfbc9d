// Monzonite-PP top level

module mzp_top #(
    parameter int unsigned BUILD = mzp_pkg::MZP_BUILD_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    // Line receive
    input  logic                            line_rx_tvalid,
    output logic                            line_rx_tready,
    input  logic [mzp_pkg::LINE_DATA_W-1:0] line_rx_tdata,
    input  logic [mzp_pkg::LINE_KEEP_W-1:0] line_rx_tkeep,
    input  logic                            line_rx_tlast,
    input  logic [       mzp_pkg::IF_W-1:0] line_rx_tid,
    input  logic                            line_rx_tuser,

    // Line transmit
    output logic                            line_tx_tvalid,
    input  logic                            line_tx_tready,
    output logic [mzp_pkg::LINE_DATA_W-1:0] line_tx_tdata,
    output logic [mzp_pkg::LINE_KEEP_W-1:0] line_tx_tkeep,
    output logic                            line_tx_tlast,
    output logic [       mzp_pkg::IF_W-1:0] line_tx_tid,
    output logic                            line_tx_tuser,

    // Processor receive
    input  logic                            proc_rx_tvalid,
    output logic                            proc_rx_tready,
    input  logic [mzp_pkg::PROC_DATA_W-1:0] proc_rx_tdata,
    input  logic [mzp_pkg::PROC_KEEP_W-1:0] proc_rx_tkeep,
    input  logic                            proc_rx_tlast,
    input  logic                            proc_rx_tuser,

    // Processor transmit
    output logic                            proc_tx_tvalid,
    input  logic                            proc_tx_tready,
    output logic [mzp_pkg::PROC_DATA_W-1:0] proc_tx_tdata,
    output logic [mzp_pkg::PROC_KEEP_W-1:0] proc_tx_tkeep,
    output logic                            proc_tx_tlast,
    output logic                            proc_tx_tuser,

    // Fabric receive
    input  logic                            fab_rx_valid,
    input  logic [ mzp_pkg::CELL_HDR_W-1:0] fab_rx_hdr,
    input  logic [mzp_pkg::CELL_DATA_W-1:0] fab_rx_data,
    output logic                            fab_rx_credit,

    // Fabric transmit
    output logic                            fab_tx_valid,
    output logic [ mzp_pkg::CELL_HDR_W-1:0] fab_tx_hdr,
    output logic [mzp_pkg::CELL_DATA_W-1:0] fab_tx_data,
    input  logic                            fab_tx_credit_valid,
    input  logic [     mzp_pkg::PORT_W-1:0] fab_tx_credit_dst,
    output logic                            fab_link_up,

    // DRAM channel 0
    output logic [  mzp_pkg::MEM_ID_W-1:0] mem0_awid,
    output logic [mzp_pkg::MEM_ADDR_W-1:0] mem0_awaddr,
    output logic [                    7:0] mem0_awlen,
    output logic [                    2:0] mem0_awsize,
    output logic [                    1:0] mem0_awburst,
    output logic                           mem0_awvalid,
    input  logic                           mem0_awready,
    output logic [mzp_pkg::MEM_DATA_W-1:0] mem0_wdata,
    output logic [mzp_pkg::MEM_STRB_W-1:0] mem0_wstrb,
    output logic                           mem0_wlast,
    output logic                           mem0_wvalid,
    input  logic                           mem0_wready,
    input  logic [  mzp_pkg::MEM_ID_W-1:0] mem0_bid,
    input  logic [                    1:0] mem0_bresp,
    input  logic                           mem0_bvalid,
    output logic                           mem0_bready,
    output logic [  mzp_pkg::MEM_ID_W-1:0] mem0_arid,
    output logic [mzp_pkg::MEM_ADDR_W-1:0] mem0_araddr,
    output logic [                    7:0] mem0_arlen,
    output logic [                    2:0] mem0_arsize,
    output logic [                    1:0] mem0_arburst,
    output logic                           mem0_arvalid,
    input  logic                           mem0_arready,
    input  logic [  mzp_pkg::MEM_ID_W-1:0] mem0_rid,
    input  logic [mzp_pkg::MEM_DATA_W-1:0] mem0_rdata,
    input  logic [                    1:0] mem0_rresp,
    input  logic                           mem0_rlast,
    input  logic                           mem0_rvalid,
    output logic                           mem0_rready,

    // DRAM channel 1
    output logic [  mzp_pkg::MEM_ID_W-1:0] mem1_awid,
    output logic [mzp_pkg::MEM_ADDR_W-1:0] mem1_awaddr,
    output logic [                    7:0] mem1_awlen,
    output logic [                    2:0] mem1_awsize,
    output logic [                    1:0] mem1_awburst,
    output logic                           mem1_awvalid,
    input  logic                           mem1_awready,
    output logic [mzp_pkg::MEM_DATA_W-1:0] mem1_wdata,
    output logic [mzp_pkg::MEM_STRB_W-1:0] mem1_wstrb,
    output logic                           mem1_wlast,
    output logic                           mem1_wvalid,
    input  logic                           mem1_wready,
    input  logic [  mzp_pkg::MEM_ID_W-1:0] mem1_bid,
    input  logic [                    1:0] mem1_bresp,
    input  logic                           mem1_bvalid,
    output logic                           mem1_bready,
    output logic [  mzp_pkg::MEM_ID_W-1:0] mem1_arid,
    output logic [mzp_pkg::MEM_ADDR_W-1:0] mem1_araddr,
    output logic [                    7:0] mem1_arlen,
    output logic [                    2:0] mem1_arsize,
    output logic [                    1:0] mem1_arburst,
    output logic                           mem1_arvalid,
    input  logic                           mem1_arready,
    input  logic [  mzp_pkg::MEM_ID_W-1:0] mem1_rid,
    input  logic [mzp_pkg::MEM_DATA_W-1:0] mem1_rdata,
    input  logic [                    1:0] mem1_rresp,
    input  logic                           mem1_rlast,
    input  logic                           mem1_rvalid,
    output logic                           mem1_rready,

    // Control
    input  logic [mzp_pkg::CSR_ADDR_W-1:0] csr_awaddr,
    input  logic                           csr_awvalid,
    output logic                           csr_awready,
    input  logic [mzp_pkg::CSR_DATA_W-1:0] csr_wdata,
    input  logic [                    3:0] csr_wstrb,
    input  logic                           csr_wvalid,
    output logic                           csr_wready,
    output logic [                    1:0] csr_bresp,
    output logic                           csr_bvalid,
    input  logic                           csr_bready,
    input  logic [mzp_pkg::CSR_ADDR_W-1:0] csr_araddr,
    input  logic                           csr_arvalid,
    output logic                           csr_arready,
    output logic [mzp_pkg::CSR_DATA_W-1:0] csr_rdata,
    output logic [                    1:0] csr_rresp,
    output logic                           csr_rvalid,
    input  logic                           csr_rready,
    output logic                           irq
);

  import mzp_pkg::*;

  localparam mzp_cfg_t CFG = mzp_cfg_preset(BUILD);

  // Units that report initialization to the control block
  localparam int unsigned INIT_CTRL = 0;
  localparam int unsigned NUM_INIT_UNITS = 1;

  // Table owners built so far
  localparam logic [NUM_TBL_OWN-1:0] TBL_OWNERS = '0;

  logic sys_rst_n;
  logic run;
  mzp_ram_ctl_t ram_ctl;
  mzp_ram_err_t [NUM_RAM_IDS-1:0] ram_err;
  mzp_csr_req_t csr_req;
  mzp_csr_rsp_t unit_csr_rsp;
  logic [NUM_INIT_UNITS-1:0] unit_init_done;
  logic [NUM_IRQ-1:0] unit_irq_evt;

  logic [NUM_TBL_OWN-1:0] tbl_req_valid;
  logic [NUM_TBL_OWN-1:0] tbl_req_ready;
  mzp_tbl_req_t tbl_req;
  logic [NUM_TBL_OWN-1:0] tbl_rsp_valid;
  mzp_tbl_rsp_t [NUM_TBL_OWN-1:0] tbl_rsp;

  logic ctrl_init_done;
  mzp_csr_rsp_t ctrl_csr_rsp;

  // Reset
  mzp_rst_sync u_rst_sync (
      .clk        (clk),
      .rst_n_async(rst_n),
      .rst_n      (sys_rst_n)
  );

  // Control
  mzp_ctrl #(
      .CFG           (CFG),
      .NUM_INIT_UNITS(NUM_INIT_UNITS),
      .TBL_OWNERS    (TBL_OWNERS)
  ) u_ctrl (
      .clk           (clk),
      .rst_n         (sys_rst_n),
      .run           (run),
      .ram_ctl       (ram_ctl),
      .ram_err       (ram_err),
      .init_done     (ctrl_init_done),
      .csr_req       (csr_req),
      .csr_rsp       (ctrl_csr_rsp),
      .unit_init_done(unit_init_done),
      .unit_csr_rsp  (unit_csr_rsp),
      .unit_irq_evt  (unit_irq_evt),
      .irq           (irq),
      .csr_awaddr    (csr_awaddr),
      .csr_awvalid   (csr_awvalid),
      .csr_awready   (csr_awready),
      .csr_wdata     (csr_wdata),
      .csr_wstrb     (csr_wstrb),
      .csr_wvalid    (csr_wvalid),
      .csr_wready    (csr_wready),
      .csr_bresp     (csr_bresp),
      .csr_bvalid    (csr_bvalid),
      .csr_bready    (csr_bready),
      .csr_araddr    (csr_araddr),
      .csr_arvalid   (csr_arvalid),
      .csr_arready   (csr_arready),
      .csr_rdata     (csr_rdata),
      .csr_rresp     (csr_rresp),
      .csr_rvalid    (csr_rvalid),
      .csr_rready    (csr_rready),
      .tbl_req_valid (tbl_req_valid),
      .tbl_req_ready (tbl_req_ready),
      .tbl_req       (tbl_req),
      .tbl_rsp_valid (tbl_rsp_valid),
      .tbl_rsp       (tbl_rsp)
  );

  // Gather the units' responses and events
  assign unit_csr_rsp = ctrl_csr_rsp;
  assign unit_init_done[INIT_CTRL] = ctrl_init_done;
  assign unit_irq_evt = '0;
  assign ram_err = '0;

  // Answer no table request until its owner is built
  assign tbl_req_ready = '0;
  assign tbl_rsp_valid = '0;
  assign tbl_rsp = '0;

  // Reassembly slot
  assign line_rx_tready = 1'b0;
  assign proc_rx_tready = 1'b0;

  // Fabric receive slot
  assign fab_rx_credit = 1'b0;
  assign fab_link_up = run;

  // Output segmentation slot
  assign line_tx_tvalid = 1'b0;
  assign line_tx_tdata = '0;
  assign line_tx_tkeep = '0;
  assign line_tx_tlast = 1'b0;
  assign line_tx_tid = '0;
  assign line_tx_tuser = 1'b0;
  assign proc_tx_tvalid = 1'b0;
  assign proc_tx_tdata = '0;
  assign proc_tx_tkeep = '0;
  assign proc_tx_tlast = 1'b0;
  assign proc_tx_tuser = 1'b0;
  assign fab_tx_valid = 1'b0;
  assign fab_tx_hdr = '0;
  assign fab_tx_data = '0;

  // Memory port slot, channel 0
  assign mem0_awid = '0;
  assign mem0_awaddr = '0;
  assign mem0_awlen = '0;
  assign mem0_awsize = '0;
  assign mem0_awburst = '0;
  assign mem0_awvalid = 1'b0;
  assign mem0_wdata = '0;
  assign mem0_wstrb = '0;
  assign mem0_wlast = 1'b0;
  assign mem0_wvalid = 1'b0;
  assign mem0_bready = 1'b0;
  assign mem0_arid = '0;
  assign mem0_araddr = '0;
  assign mem0_arlen = '0;
  assign mem0_arsize = '0;
  assign mem0_arburst = '0;
  assign mem0_arvalid = 1'b0;
  assign mem0_rready = 1'b0;

  // Memory port slot, channel 1
  assign mem1_awid = '0;
  assign mem1_awaddr = '0;
  assign mem1_awlen = '0;
  assign mem1_awsize = '0;
  assign mem1_awburst = '0;
  assign mem1_awvalid = 1'b0;
  assign mem1_wdata = '0;
  assign mem1_wstrb = '0;
  assign mem1_wlast = 1'b0;
  assign mem1_wvalid = 1'b0;
  assign mem1_bready = 1'b0;
  assign mem1_arid = '0;
  assign mem1_araddr = '0;
  assign mem1_arlen = '0;
  assign mem1_arsize = '0;
  assign mem1_arburst = '0;
  assign mem1_arvalid = 1'b0;
  assign mem1_rready = 1'b0;

  // Assertions
  a_inputs_closed_in_init :
  assert property (@(posedge clk) !run |-> !line_rx_tready && !proc_rx_tready && !fab_rx_credit);
  a_dram_idle_in_init :
  assert property (@(posedge clk)
      !run |-> !mem0_awvalid && !mem0_wvalid && !mem0_arvalid &&
               !mem1_awvalid && !mem1_wvalid && !mem1_arvalid);

endmodule
