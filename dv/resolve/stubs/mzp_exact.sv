// Exact match stand-in for building the top

module mzp_exact #(
    parameter mzp_pkg::mzp_cfg_t CFG = mzp_pkg::MZP_CFG_DEFAULT,
    parameter type req_t = mzp_pkg::mzp_exact_req_t,
    parameter type rsp_t = mzp_pkg::mzp_exact_rsp_t,
    localparam int unsigned NUM_RAMS = 6
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         run,
    input  mzp_pkg::mzp_ram_ctl_t                        ram_ctl,
    output mzp_pkg::mzp_ram_err_t [        NUM_RAMS-1:0] ram_err,
    output logic                                         init_done,
    input  mzp_pkg::mzp_csr_req_t                        csr_req,
    output mzp_pkg::mzp_csr_rsp_t                        csr_rsp,
    output logic                  [mzp_pkg::NUM_IRQ-1:0] irq_evt,
    input  logic                                         tbl_req_valid,
    output logic                                         tbl_req_ready,
    input  mzp_pkg::mzp_tbl_req_t                        tbl_req,
    output logic                                         tbl_rsp_valid,
    output mzp_pkg::mzp_tbl_rsp_t                        tbl_rsp,
    input  logic                                         tbl_barrier_req,
    output logic                                         tbl_barrier_done,
    input  logic                                         req_valid,
    output logic                                         req_ready,
    input  req_t                                         req,
    output logic                                         rsp_valid,
    input  logic                                         rsp_ready,
    output rsp_t                                         rsp
);

  import mzp_pkg::*;

  logic full;
  logic unused;

  assign ram_err = '0;
  assign init_done = 1'b1;
  assign csr_rsp = '0;
  assign irq_evt = '0;
  assign tbl_req_ready = 1'b1;
  assign unused = ^{ram_ctl, csr_req, tbl_req, req, CFG.num_flows};

  // Answer every window access as an empty table would, and every barrier in the next cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_rsp_valid    <= 1'b0;
      tbl_rsp          <= '0;
      tbl_barrier_done <= 1'b0;
    end else begin
      tbl_rsp_valid    <= tbl_req_valid;
      tbl_rsp          <= '0;
      tbl_barrier_done <= tbl_barrier_req;
    end
  end

  // Answer every lookup with a miss, one at a time
  assign full = rsp_valid && !rsp_ready;
  assign req_ready = run && !full;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid <= 1'b0;
      rsp       <= '0;
    end else if (!full) begin
      rsp_valid <= req_valid && req_ready;
      rsp       <= '0;
      rsp.tag   <= req.tag;
    end
  end

endmodule
