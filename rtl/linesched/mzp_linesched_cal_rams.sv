// Line scheduler calendar RAMs

module mzp_linesched_cal_rams #(
    parameter mzp_pkg::mzp_cfg_t CFG = mzp_pkg::MZP_CFG_DEFAULT,
    parameter int unsigned RAM_ID_BASE = mzp_pkg::RAMID_LINESCHED_BASE,
    parameter int unsigned RAM_ID_AHEAD = mzp_pkg::RAMID_LINESCHED_EXT_BASE + 1,
    parameter type ahead_t = logic,
    parameter type flow_par_t = logic,
    parameter type flow_state_t = logic,
    parameter type iface_state_t = logic,
    parameter int unsigned NUM_BUCKETS = 64,
    localparam int unsigned NUM_IF = CFG.num_if,
    localparam int unsigned NUM_CL = CFG.num_flows + CFG.num_if,
    localparam int unsigned CL_W = $clog2(NUM_CL),
    localparam int unsigned IF_IDX_W = (NUM_IF > 1) ? $clog2(NUM_IF) : 1,
    localparam int unsigned BKT_W = $clog2(NUM_BUCKETS),
    localparam int unsigned NUM_RAMS = 5
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  mzp_pkg::mzp_ram_ctl_t                ram_ctl,
    output mzp_pkg::mzp_ram_err_t [NUM_RAMS-1:0] ram_err,
    output logic                                 init_done,

    // Flow parameters, read by the calendar and by the table window
    input  logic                 eng_par_rd,
    input  logic      [CL_W-1:0] eng_par_addr,
    input  logic                 par_wr_en,
    input  logic      [CL_W-1:0] par_wr_addr,
    input  logic      [    31:0] par_wr_data,
    input  logic                 par_rd_en,
    input  logic                 par_rd_ready,
    input  logic      [CL_W-1:0] par_rd_addr,
    output logic                 par_rd_valid,
    output flow_par_t            par_rdata,
    output logic                 par_uncorr,

    // Flow state
    input  logic                   flow_rd,
    input  logic        [CL_W-1:0] flow_rd_addr,
    input  logic                   flow_wr,
    input  logic        [CL_W-1:0] flow_wr_addr,
    input  flow_state_t            flow_wdata,
    output flow_state_t            flow_rdata,
    output logic                   flow_uncorr,

    // Tags of the packet after next, read and written with the flow state
    input  logic   ahead_wr,
    input  ahead_t ahead_wdata,
    output ahead_t ahead_rdata,
    output logic   ahead_uncorr,

    // Bucket heads
    input  logic             head_rd,
    input  logic [BKT_W-1:0] head_rd_addr,
    input  logic             head_wr,
    input  logic [BKT_W-1:0] head_wr_addr,
    input  logic [ CL_W-1:0] head_wdata,
    output logic [ CL_W-1:0] head_rdata,
    output logic             head_uncorr,

    // Interface calendar words
    input  logic                        is_rd,
    input  logic         [IF_IDX_W-1:0] is_rd_addr,
    input  logic                        is_wr,
    input  logic         [IF_IDX_W-1:0] is_wr_addr,
    input  iface_state_t                is_wdata,
    output iface_state_t                is_rdata,
    output logic                        is_uncorr
);

  import mzp_pkg::*;

  localparam int unsigned RAM_PAR = 0;
  localparam int unsigned RAM_FLOW = 1;
  localparam int unsigned RAM_HEAD = 2;
  localparam int unsigned RAM_IFACE = 3;
  localparam int unsigned RAM_AHEAD = 4;

  logic par_rd;
  logic [NUM_RAMS-1:0] ram_init;
  logic [NUM_RAMS-1:0] unused_rvalid;
  logic [NUM_RAMS-1:0] unused_corr;

  assign init_done = &ram_init;

  // Share the parameter read port, the calendar first
  assign par_rd = eng_par_rd || (par_rd_en && par_rd_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) par_rd_valid <= 1'b0;
    else par_rd_valid <= par_rd_en && par_rd_ready;
  end

  mzp_ram_tp #(
      .DATA_W($bits(flow_par_t)),
      .DEPTH (NUM_CL),
      .RAM_ID(RAM_ID_BASE + RAM_PAR)
  ) u_par (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_en      (par_wr_en),
      .wr_addr    (par_wr_addr),
      .wr_data    (par_wr_data),
      .rd_en      (par_rd),
      .rd_addr    (eng_par_rd ? eng_par_addr : par_rd_addr),
      .rvalid     (unused_rvalid[RAM_PAR]),
      .rdata      (par_rdata),
      .rerr_corr  (unused_corr[RAM_PAR]),
      .rerr_uncorr(par_uncorr),
      .ctl        (ram_ctl),
      .err        (ram_err[RAM_PAR]),
      .init_done  (ram_init[RAM_PAR])
  );

  mzp_ram_tp #(
      .DATA_W($bits(flow_state_t)),
      .DEPTH (NUM_CL),
      .RAM_ID(RAM_ID_BASE + RAM_FLOW)
  ) u_flow (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_en      (flow_wr),
      .wr_addr    (flow_wr_addr),
      .wr_data    (flow_wdata),
      .rd_en      (flow_rd),
      .rd_addr    (flow_rd_addr),
      .rvalid     (unused_rvalid[RAM_FLOW]),
      .rdata      (flow_rdata),
      .rerr_corr  (unused_corr[RAM_FLOW]),
      .rerr_uncorr(flow_uncorr),
      .ctl        (ram_ctl),
      .err        (ram_err[RAM_FLOW]),
      .init_done  (ram_init[RAM_FLOW])
  );

  mzp_ram_tp #(
      .DATA_W($bits(ahead_t)),
      .DEPTH (NUM_CL),
      .RAM_ID(RAM_ID_AHEAD)
  ) u_ahead (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_en      (ahead_wr),
      .wr_addr    (flow_wr_addr),
      .wr_data    (ahead_wdata),
      .rd_en      (flow_rd),
      .rd_addr    (flow_rd_addr),
      .rvalid     (unused_rvalid[RAM_AHEAD]),
      .rdata      (ahead_rdata),
      .rerr_corr  (unused_corr[RAM_AHEAD]),
      .rerr_uncorr(ahead_uncorr),
      .ctl        (ram_ctl),
      .err        (ram_err[RAM_AHEAD]),
      .init_done  (ram_init[RAM_AHEAD])
  );

  mzp_ram_tp #(
      .DATA_W(CL_W),
      .DEPTH (NUM_BUCKETS),
      .RAM_ID(RAM_ID_BASE + RAM_HEAD)
  ) u_head (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_en      (head_wr),
      .wr_addr    (head_wr_addr),
      .wr_data    (head_wdata),
      .rd_en      (head_rd),
      .rd_addr    (head_rd_addr),
      .rvalid     (unused_rvalid[RAM_HEAD]),
      .rdata      (head_rdata),
      .rerr_corr  (unused_corr[RAM_HEAD]),
      .rerr_uncorr(head_uncorr),
      .ctl        (ram_ctl),
      .err        (ram_err[RAM_HEAD]),
      .init_done  (ram_init[RAM_HEAD])
  );

  mzp_ram_tp #(
      .DATA_W($bits(iface_state_t)),
      .DEPTH (NUM_IF),
      .RAM_ID(RAM_ID_BASE + RAM_IFACE)
  ) u_iface (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_en      (is_wr),
      .wr_addr    (is_wr_addr),
      .wr_data    (is_wdata),
      .rd_en      (is_rd),
      .rd_addr    (is_rd_addr),
      .rvalid     (unused_rvalid[RAM_IFACE]),
      .rdata      (is_rdata),
      .rerr_corr  (unused_corr[RAM_IFACE]),
      .rerr_uncorr(is_uncorr),
      .ctl        (ram_ctl),
      .err        (ram_err[RAM_IFACE]),
      .init_done  (ram_init[RAM_IFACE])
  );

  logic unused;
  assign unused = ^{unused_rvalid, unused_corr};

  // Assertions
  a_par_port_shared :
  assert property (@(posedge clk) disable iff (!rst_n) !(eng_par_rd && par_rd_en && par_rd_ready));

endmodule
