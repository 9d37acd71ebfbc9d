// Filter table memory

module mzp_gfilter_mem #(
    parameter int unsigned DATA_W = 32,
    parameter int unsigned DEPTH = 64,
    parameter int unsigned RAM_ID = 0,
    parameter int unsigned MEM_NUM = 0,
    parameter bit READ_REG = 1'b0,
    localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  mzp_pkg::mzp_ram_ctl_t ctl,
    output mzp_pkg::mzp_ram_err_t err,
    output logic                  init_done,

    // Lookup reads, answered READ_REG + 1 cycles later
    input  logic              rd,
    input  logic [    AW-1:0] rd_addr,
    output logic [DATA_W-1:0] rdata,
    output logic              uncorr,

    // Window access in a cycle without a lookup read
    input  logic              win_grant,
    input  logic              win_we,
    input  logic [    AW-1:0] win_addr,
    input  logic [DATA_W-1:0] win_wdata,
    output logic              win_rvalid,
    output logic [DATA_W-1:0] win_rdata,
    output logic              win_uncorr
);

  import mzp_pkg::*;
  import mzp_gfilter_pkg::*;

  localparam int unsigned LATENCY = 1 + 32'(READ_REG);

  mzp_ram_ctl_t local_ctl;
  mzp_ram_err_t local_err;
  logic req;
  logic [AW-1:0] addr;
  logic rvalid;
  logic [DATA_W-1:0] ram_rdata;
  logic rerr_corr;
  logic rerr_uncorr;
  logic [LATENCY-1:0] win_rd_q;
  logic unused_corr;

  // Pass on only the injections that name this memory of the identifier
  always_comb begin
    local_ctl = ctl;
    local_ctl.inj_valid = ctl.inj_valid &&
        (ctl.inj_addr[MEM_WORD_W+:MEM_NUM_W] == MEM_NUM_W'(MEM_NUM)) &&
        (ctl.inj_addr[23:MEM_WORD_W+MEM_NUM_W] == '0);
    local_ctl.inj_addr = 24'(ctl.inj_addr[MEM_WORD_W-1:0]);
  end

  assign req  = rd || win_grant;
  assign addr = win_grant ? win_addr : rd_addr;

  mzp_ram_sp #(
      .DATA_W  (DATA_W),
      .DEPTH   (DEPTH),
      .RAM_ID  (RAM_ID),
      .READ_REG(READ_REG)
  ) u_ram (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (req),
      .we         (win_grant && win_we),
      .addr       (addr),
      .wdata      (win_wdata),
      .rvalid     (rvalid),
      .rdata      (ram_rdata),
      .rerr_corr  (rerr_corr),
      .rerr_uncorr(rerr_uncorr),
      .ctl        (local_ctl),
      .err        (local_err),
      .init_done  (init_done)
  );

  assign unused_corr = rerr_corr;
  assign rdata = ram_rdata;
  assign uncorr = rerr_uncorr;

  // Follow window reads to their data
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_rd_q <= '0;
    end else begin
      win_rd_q <= LATENCY'({win_rd_q, win_grant && !win_we});
    end
  end

  assign win_rvalid = win_rd_q[LATENCY-1];
  assign win_rdata  = win_rvalid ? ram_rdata : '0;
  assign win_uncorr = win_rvalid && rerr_uncorr;

  // Report errors at the identifier's word address
  always_comb begin
    err = local_err;
    err.addr = 24'({MEM_NUM_W'(MEM_NUM), local_err.addr[MEM_WORD_W-1:0]});
  end

  // Assertions
  a_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(rd && win_grant));
  a_depth_fits :
  assert property (@(posedge clk) disable iff (!rst_n) DEPTH <= (1 << MEM_WORD_W));
  a_window_read_returns :
  assert property (@(posedge clk) disable iff (!rst_n) win_rvalid |-> rvalid);

endmodule
