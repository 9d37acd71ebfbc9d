// Control block at the reduced layout size

module mzp_ctrl_small
  import mzp_pkg::*;
#(
    localparam mzp_cfg_t CFG = mzp_cfg_preset(MZP_BUILD_SMALL)
) (
    input logic clk,
    input logic rst_n,

    // Common unit signals
    output logic                           run,
    output mzp_ram_ctl_t                   ram_ctl,
    input  mzp_ram_err_t [NUM_RAM_IDS-1:0] ram_err,
    output logic                           init_done,
    output mzp_csr_req_t                   csr_req,
    output mzp_csr_rsp_t                   csr_rsp,
    input  logic                           unit_init_done,
    input  mzp_csr_rsp_t                   unit_csr_rsp,
    input  logic         [    NUM_IRQ-1:0] unit_irq_evt,
    output logic                           irq,

    // AXI4-Lite slave
    input  logic [CSR_ADDR_W-1:0] csr_awaddr,
    input  logic                  csr_awvalid,
    output logic                  csr_awready,
    input  logic [CSR_DATA_W-1:0] csr_wdata,
    input  logic [           3:0] csr_wstrb,
    input  logic                  csr_wvalid,
    output logic                  csr_wready,
    output logic [           1:0] csr_bresp,
    output logic                  csr_bvalid,
    input  logic                  csr_bready,
    input  logic [CSR_ADDR_W-1:0] csr_araddr,
    input  logic                  csr_arvalid,
    output logic                  csr_arready,
    output logic [CSR_DATA_W-1:0] csr_rdata,
    output logic [           1:0] csr_rresp,
    output logic                  csr_rvalid,
    input  logic                  csr_rready,

    // Table window
    output logic         [NUM_TBL_OWN-1:0] tbl_req_valid,
    input  logic         [NUM_TBL_OWN-1:0] tbl_req_ready,
    output mzp_tbl_req_t                   tbl_req,
    input  logic         [NUM_TBL_OWN-1:0] tbl_rsp_valid,
    input  mzp_tbl_rsp_t [NUM_TBL_OWN-1:0] tbl_rsp,
    output logic         [NUM_TBL_OWN-1:0] tbl_barrier_req,
    input  logic         [NUM_TBL_OWN-1:0] tbl_barrier_done
);

  logic unit_rst_n;

  // Synchronize the reset as the top does, so that layout times the reset tree of the unit
  mzp_rst_sync u_rst_sync (
      .clk        (clk),
      .rst_n_async(rst_n),
      .rst_n      (unit_rst_n)
  );

  mzp_ctrl #(
      .CFG(CFG)
  ) u_ctrl (
      .clk             (clk),
      .rst_n           (unit_rst_n),
      .run             (run),
      .ram_ctl         (ram_ctl),
      .ram_err         (ram_err),
      .init_done       (init_done),
      .csr_req         (csr_req),
      .csr_rsp         (csr_rsp),
      .unit_init_done  (unit_init_done),
      .unit_csr_rsp    (unit_csr_rsp),
      .unit_irq_evt    (unit_irq_evt),
      .irq             (irq),
      .csr_awaddr      (csr_awaddr),
      .csr_awvalid     (csr_awvalid),
      .csr_awready     (csr_awready),
      .csr_wdata       (csr_wdata),
      .csr_wstrb       (csr_wstrb),
      .csr_wvalid      (csr_wvalid),
      .csr_wready      (csr_wready),
      .csr_bresp       (csr_bresp),
      .csr_bvalid      (csr_bvalid),
      .csr_bready      (csr_bready),
      .csr_araddr      (csr_araddr),
      .csr_arvalid     (csr_arvalid),
      .csr_arready     (csr_arready),
      .csr_rdata       (csr_rdata),
      .csr_rresp       (csr_rresp),
      .csr_rvalid      (csr_rvalid),
      .csr_rready      (csr_rready),
      .tbl_req_valid   (tbl_req_valid),
      .tbl_req_ready   (tbl_req_ready),
      .tbl_req         (tbl_req),
      .tbl_rsp_valid   (tbl_rsp_valid),
      .tbl_rsp         (tbl_rsp),
      .tbl_barrier_req (tbl_barrier_req),
      .tbl_barrier_done(tbl_barrier_done)
  );

endmodule
