// Line scheduler progress check

module mzp_linesched_progress_check #(
    parameter int unsigned NUM_IF = 2,
    parameter int unsigned NUM_FLOWS = 2,
    localparam mzp_pkg::mzp_cfg_t CFG = line_cfg(NUM_IF, NUM_FLOWS)
) (
    input logic clk,
    input logic rst_n,
    input logic run,
    input logic evt_valid,
    input mzp_pkg::mzp_qevent_t evt,
    input logic deq_ready,
    input logic rsp_valid,
    input mzp_pkg::mzp_deq_rsp_t rsp,
    input logic line_cmd_ready,
    input logic proc_cmd_ready,
    input logic proc_credit_valid,
    input logic [mzp_pkg::PQ_W-1:0] proc_credit_queue,
    input logic [3:0] proc_credit_count
);

  import mzp_pkg::*;

  function automatic mzp_cfg_t line_cfg(int unsigned ifs, int unsigned flows);
    mzp_cfg_t cfg;
    cfg = MZP_CFG_DEFAULT;
    cfg.num_if = ifs;
    cfg.num_flows = flows;
    return cfg;
  endfunction

  mzp_ram_ctl_t ram_ctl;
  mzp_ram_err_t [5:0] ram_err;
  logic init_done;
  mzp_csr_rsp_t csr_rsp;
  logic [NUM_IRQ-1:0] irq_evt;
  logic tbl_req_ready;
  logic tbl_rsp_valid;
  mzp_tbl_rsp_t tbl_rsp;
  logic tbl_barrier_done;
  logic evt_ready;
  logic deq_valid;
  mzp_deq_req_t deq;
  logic line_cmd_valid;
  mzp_seg_cmd_t line_cmd;
  logic proc_cmd_valid;
  mzp_seg_cmd_t proc_cmd;
  logic proc_credit_ready;
  mzp_stat_evt_t stat_excess;

  logic started = 1'b0;
  logic in_reset_q;

  always_comb begin
    ram_ctl = '0;
    ram_ctl.init_start = rst_n && in_reset_q;
  end

  mzp_linesched #(
      .CFG(CFG)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .run              (run),
      .ram_ctl          (ram_ctl),
      .ram_err          (ram_err),
      .init_done        (init_done),
      .csr_req          ('0),
      .csr_rsp          (csr_rsp),
      .irq_evt          (irq_evt),
      .tbl_req_valid    (1'b0),
      .tbl_req_ready    (tbl_req_ready),
      .tbl_req          ('0),
      .tbl_rsp_valid    (tbl_rsp_valid),
      .tbl_rsp          (tbl_rsp),
      .tbl_barrier_req  (1'b0),
      .tbl_barrier_done (tbl_barrier_done),
      .evt_valid        (evt_valid),
      .evt_ready        (evt_ready),
      .evt              (evt),
      .deq_valid        (deq_valid),
      .deq_ready        (deq_ready),
      .deq              (deq),
      .rsp_valid        (rsp_valid),
      .rsp              (rsp),
      .line_cmd_valid   (line_cmd_valid),
      .line_cmd_ready   (line_cmd_ready),
      .line_cmd         (line_cmd),
      .proc_cmd_valid   (proc_cmd_valid),
      .proc_cmd_ready   (proc_cmd_ready),
      .proc_cmd         (proc_cmd),
      .proc_credit_valid(proc_credit_valid),
      .proc_credit_ready(proc_credit_ready),
      .proc_credit_queue(proc_credit_queue),
      .proc_credit_count(proc_credit_count),
      .stat_excess      (stat_excess)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) in_reset_q <= 1'b1;
    else in_reset_q <= 1'b0;
  end

  always_ff @(posedge clk) started <= 1'b1;

  // Environment: reset first, then any inputs
`ifdef FORMAL
  always_comb begin
    if (!started)
      assume (!rst_n);
      else assume (rst_n);
  end
`endif

endmodule
