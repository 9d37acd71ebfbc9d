// Control block

module mzp_ctrl #(
    parameter mzp_pkg::mzp_cfg_t CFG = mzp_pkg::MZP_CFG_DEFAULT,
    parameter type csr_req_t = mzp_pkg::mzp_csr_req_t,
    parameter type csr_rsp_t = mzp_pkg::mzp_csr_rsp_t,
    parameter type tbl_req_t = mzp_pkg::mzp_tbl_req_t,
    parameter type tbl_rsp_t = mzp_pkg::mzp_tbl_rsp_t,
    parameter type ram_ctl_t = mzp_pkg::mzp_ram_ctl_t,
    parameter type ram_err_t = mzp_pkg::mzp_ram_err_t,
    parameter int unsigned NUM_INIT_UNITS = 1,
    parameter logic [mzp_pkg::NUM_TBL_OWN-1:0] TBL_OWNERS = '0
) (
    input logic clk,
    input logic rst_n,

    // Common unit signals
    output logic                                run,
    output ram_ctl_t                            ram_ctl,
    input  ram_err_t [mzp_pkg::NUM_RAM_IDS-1:0] ram_err,
    output logic                                init_done,
    output csr_req_t                            csr_req,
    output csr_rsp_t                            csr_rsp,
    input  logic     [      NUM_INIT_UNITS-1:0] unit_init_done,
    input  csr_rsp_t                            unit_csr_rsp,
    input  logic     [    mzp_pkg::NUM_IRQ-1:0] unit_irq_evt,
    output logic                                irq,

    // AXI4-Lite slave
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

    // Table window
    output logic     [mzp_pkg::NUM_TBL_OWN-1:0] tbl_req_valid,
    input  logic     [mzp_pkg::NUM_TBL_OWN-1:0] tbl_req_ready,
    output tbl_req_t                            tbl_req,
    input  logic     [mzp_pkg::NUM_TBL_OWN-1:0] tbl_rsp_valid,
    input  tbl_rsp_t [mzp_pkg::NUM_TBL_OWN-1:0] tbl_rsp,
    output logic     [mzp_pkg::NUM_TBL_OWN-1:0] tbl_barrier_req,
    input  logic     [mzp_pkg::NUM_TBL_OWN-1:0] tbl_barrier_done
);

  import mzp_pkg::*;

  localparam int unsigned BLOCK_MSB = CSR_ADDR_W - 1;
  localparam int unsigned BLOCK_LSB = CSR_ADDR_W - 4;

  logic init_start;
  logic init_evt;
  logic tbl_evt;
  logic corr_evt;
  logic uncorr_evt;
  logic [NUM_IRQ-1:0] irq_set;

  logic csr_sel;
  csr_req_t own_req;
  logic regs_hit;
  logic ecc_hit;
  logic tbl_hit;
  logic tbl_err;
  logic [CSR_DATA_W-1:0] regs_rdata;
  logic [CSR_DATA_W-1:0] ecc_rdata;
  logic [CSR_DATA_W-1:0] tbl_rdata;
  logic own_hit;
  logic own_err;

  logic scrub_tick;
  logic inj_valid;
  logic [7:0] inj_ram;
  logic [23:0] inj_addr;
  logic [9:0] inj_bit0;
  logic [9:0] inj_bit1;
  logic inj_two;

  // Bridge
  mzp_ctrl_axil #(
      .csr_req_t(csr_req_t),
      .csr_rsp_t(csr_rsp_t)
  ) u_axil (
      .clk        (clk),
      .rst_n      (rst_n),
      .csr_awaddr (csr_awaddr),
      .csr_awvalid(csr_awvalid),
      .csr_awready(csr_awready),
      .csr_wdata  (csr_wdata),
      .csr_wstrb  (csr_wstrb),
      .csr_wvalid (csr_wvalid),
      .csr_wready (csr_wready),
      .csr_bresp  (csr_bresp),
      .csr_bvalid (csr_bvalid),
      .csr_bready (csr_bready),
      .csr_araddr (csr_araddr),
      .csr_arvalid(csr_arvalid),
      .csr_arready(csr_arready),
      .csr_rdata  (csr_rdata),
      .csr_rresp  (csr_rresp),
      .csr_rvalid (csr_rvalid),
      .csr_rready (csr_rready),
      .csr_req    (csr_req),
      .csr_rsp    (unit_csr_rsp)
  );

  // Initialization
  mzp_ctrl_init #(
      .NUM_UNITS(NUM_INIT_UNITS)
  ) u_init (
      .clk           (clk),
      .rst_n         (rst_n),
      .unit_init_done(unit_init_done),
      .init_start    (init_start),
      .run           (run),
      .done_evt      (init_evt)
  );

  // Report own RAMs initialized, which holds while the block has none
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done <= 1'b0;
    end else if (init_start) begin
      init_done <= 1'b1;
    end
  end

  // Registers of the block
  assign csr_sel = csr_req.valid && (csr_req.addr[BLOCK_MSB:BLOCK_LSB] == CSR_BLK_CTRL);

  always_comb begin
    own_req       = csr_req;
    own_req.valid = csr_sel;
  end

  mzp_ctrl_regs #(
      .CFG      (CFG),
      .csr_req_t(csr_req_t)
  ) u_regs (
      .clk       (clk),
      .rst_n     (rst_n),
      .csr_req   (own_req),
      .csr_hit   (regs_hit),
      .csr_rdata (regs_rdata),
      .run       (run),
      .irq_set   (irq_set),
      .irq       (irq),
      .scrub_tick(scrub_tick),
      .inj_valid (inj_valid),
      .inj_ram   (inj_ram),
      .inj_addr  (inj_addr),
      .inj_bit0  (inj_bit0),
      .inj_bit1  (inj_bit1),
      .inj_two   (inj_two)
  );

  mzp_ctrl_ecc #(
      .csr_req_t(csr_req_t),
      .ram_err_t(ram_err_t)
  ) u_ecc (
      .clk       (clk),
      .rst_n     (rst_n),
      .csr_req   (own_req),
      .csr_hit   (ecc_hit),
      .csr_rdata (ecc_rdata),
      .ram_err   (ram_err),
      .corr_evt  (corr_evt),
      .uncorr_evt(uncorr_evt)
  );

  mzp_ctrl_tbl #(
      .csr_req_t(csr_req_t),
      .tbl_req_t(tbl_req_t),
      .tbl_rsp_t(tbl_rsp_t),
      .OWNERS   (TBL_OWNERS)
  ) u_tbl (
      .clk             (clk),
      .rst_n           (rst_n),
      .run             (run),
      .csr_req         (own_req),
      .csr_hit         (tbl_hit),
      .csr_err         (tbl_err),
      .csr_rdata       (tbl_rdata),
      .tbl_req_valid   (tbl_req_valid),
      .tbl_req_ready   (tbl_req_ready),
      .tbl_req         (tbl_req),
      .tbl_rsp_valid   (tbl_rsp_valid),
      .tbl_rsp         (tbl_rsp),
      .tbl_barrier_req (tbl_barrier_req),
      .tbl_barrier_done(tbl_barrier_done),
      .done_evt        (tbl_evt)
  );

  // Answer for the block one cycle after the request
  assign own_hit = regs_hit || ecc_hit || tbl_hit;
  assign own_err = !own_hit || tbl_err;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_rsp <= '0;
    end else begin
      csr_rsp <= '0;
      if (csr_sel) begin
        csr_rsp.ack <= 1'b1;
        csr_rsp.err <= own_err;
        if (!csr_req.we && !own_err) csr_rsp.rdata <= regs_rdata | ecc_rdata | tbl_rdata;
      end
    end
  end

  // Collect interrupt events
  always_comb begin
    irq_set = unit_irq_evt;
    irq_set[IRQ_INIT_DONE] = irq_set[IRQ_INIT_DONE] | init_evt;
    irq_set[IRQ_ECC_CORR] = irq_set[IRQ_ECC_CORR] | corr_evt;
    irq_set[IRQ_ECC_UNCORR] = irq_set[IRQ_ECC_UNCORR] | uncorr_evt;
    irq_set[IRQ_TBL_DONE] = irq_set[IRQ_TBL_DONE] | tbl_evt;
  end

  // Broadcast RAM control
  always_comb begin
    ram_ctl            = '0;
    ram_ctl.init_start = init_start;
    ram_ctl.scrub_tick = scrub_tick;
    ram_ctl.inj_valid  = inj_valid;
    ram_ctl.inj_ram    = inj_ram;
    ram_ctl.inj_addr   = inj_addr;
    ram_ctl.inj_bit0   = inj_bit0;
    ram_ctl.inj_bit1   = inj_bit1;
    ram_ctl.inj_two    = inj_two;
  end

  // Assertions
  a_one_decoder :
  assert property (@(posedge clk) disable iff (!rst_n) csr_sel |-> $onehot0(
      {regs_hit, ecc_hit, tbl_hit}
  ));
  a_rsp_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) csr_rsp.ack |=> !csr_rsp.ack);
  a_rsp_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !csr_rsp.ack |-> csr_rsp == '0);
  a_init_before_run :
  assert property (@(posedge clk) disable iff (!rst_n) run |-> init_done);

endmodule
