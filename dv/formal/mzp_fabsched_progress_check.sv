// Fabric scheduler progress check

module mzp_fabsched_progress_check #(
    parameter int unsigned NUM_PORTS = 1,
    localparam mzp_pkg::mzp_cfg_t CFG = fab_cfg(NUM_PORTS),
    localparam int unsigned NUM_VOQ = NUM_PORTS * 8,
    localparam int unsigned VOQ_IDX_W = $clog2(NUM_VOQ),
    localparam int unsigned LANES = mzp_fabsched_pkg::FAB_BACKLOG_LANES
) (
    input logic clk,
    input logic rst_n,
    input logic run,
    input logic evt_valid,
    input mzp_pkg::mzp_qevent_t evt,
    input logic deq_ready,
    input logic rsp_valid,
    input mzp_pkg::mzp_deq_rsp_t rsp,
    input logic cmd_ready,
    input logic [NUM_PORTS-1:0] dst_credit_ok,
    input logic [NUM_VOQ-1:0] voq_parked,
    input logic [LANES-1:0] backlog_valid,
    input logic [LANES-1:0][VOQ_IDX_W-1:0] backlog_voq,
    input logic [LANES-1:0][mzp_fabsched_pkg::FAB_BACKLOG_W-1:0] backlog_bytes,
    input logic [NUM_PORTS-1:0] ctrl_credit_ok,
    input logic ctrl_rx_valid,
    input logic [mzp_pkg::CELL_HDR_W-1:0] ctrl_rx_hdr,
    input logic [mzp_pkg::CELL_DATA_W-1:0] ctrl_rx_data,
    input logic ctrl_tx_ready
);

  import mzp_pkg::*;

  function automatic mzp_cfg_t fab_cfg(int unsigned ports);
    mzp_cfg_t cfg;
    cfg = MZP_CFG_DEFAULT;
    cfg.num_fab_ports = ports;
    return cfg;
  endfunction

  mzp_ram_ctl_t ram_ctl;
  mzp_ram_err_t [2:0] ram_err;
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
  logic cmd_valid;
  mzp_seg_cmd_t cmd;
  logic ctrl_keep;
  logic ctrl_tx_valid;
  logic [CELL_HDR_W-1:0] ctrl_tx_hdr;
  logic [CELL_DATA_W-1:0] ctrl_tx_data;
  mzp_stat_evt_t stat_ctrl_lost;

  logic started = 1'b0;
  logic in_reset_q;

  always_comb begin
    ram_ctl = '0;
    ram_ctl.init_start = rst_n && in_reset_q;
  end

  mzp_fabsched #(
      .CFG(CFG)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .run             (run),
      .ram_ctl         (ram_ctl),
      .ram_err         (ram_err),
      .init_done       (init_done),
      .csr_req         ('0),
      .csr_rsp         (csr_rsp),
      .irq_evt         (irq_evt),
      .tbl_req_valid   (1'b0),
      .tbl_req_ready   (tbl_req_ready),
      .tbl_req         ('0),
      .tbl_rsp_valid   (tbl_rsp_valid),
      .tbl_rsp         (tbl_rsp),
      .tbl_barrier_req (1'b0),
      .tbl_barrier_done(tbl_barrier_done),
      .evt_valid       (evt_valid),
      .evt_ready       (evt_ready),
      .evt             (evt),
      .deq_valid       (deq_valid),
      .deq_ready       (deq_ready),
      .deq             (deq),
      .rsp_valid       (rsp_valid),
      .rsp             (rsp),
      .cmd_valid       (cmd_valid),
      .cmd_ready       (cmd_ready),
      .cmd             (cmd),
      .dst_credit_ok   (dst_credit_ok),
      .voq_parked      (voq_parked),
      .backlog_valid   (backlog_valid),
      .backlog_voq     (backlog_voq),
      .backlog_bytes   (backlog_bytes),
      .ctrl_keep       (ctrl_keep),
      .ctrl_credit_ok  (ctrl_credit_ok),
      .ctrl_rx_valid   (ctrl_rx_valid),
      .ctrl_rx_hdr     (ctrl_rx_hdr),
      .ctrl_rx_data    (ctrl_rx_data),
      .ctrl_tx_valid   (ctrl_tx_valid),
      .ctrl_tx_ready   (ctrl_tx_ready),
      .ctrl_tx_hdr     (ctrl_tx_hdr),
      .ctrl_tx_data    (ctrl_tx_data),
      .stat_ctrl_lost  (stat_ctrl_lost)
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
