// Reassembly commit check

module mzp_reasm_commit_check #(
    parameter int unsigned NUM_IF = 2,
    parameter int unsigned NUM_PORTS = 1,
    parameter int unsigned NUM_CHUNKS = 32,
    parameter int unsigned COMMIT_DEPTH = 4,
    parameter int unsigned FIFO_CELLS = 4,
    localparam mzp_pkg::mzp_cfg_t CFG = reasm_cfg(NUM_IF, NUM_PORTS, COMMIT_DEPTH, FIFO_CELLS)
) (
    input logic clk,
    input logic rst_n,
    input logic line_rx_tvalid,
    input logic [mzp_pkg::LINE_DATA_W-1:0] line_rx_tdata,
    input logic [mzp_pkg::LINE_KEEP_W-1:0] line_rx_tkeep,
    input logic line_rx_tlast,
    input logic [mzp_pkg::IF_W-1:0] line_rx_tid,
    input logic line_rx_tuser,
    input logic alloc_req_ready,
    input logic alloc_rsp_valid,
    input mzp_pkg::mzp_alloc_rsp_t alloc_rsp,
    input logic rel_ready,
    input logic chunk_wr_ready[2],
    input logic wr_rsp_valid[2],
    input mzp_pkg::mzp_wr_rsp_t wr_rsp[2],
    input logic hdr_rec_ready
);

  import mzp_pkg::*;

  function automatic mzp_cfg_t reasm_cfg(int unsigned ifs, int unsigned ports, int unsigned depth,
                                         int unsigned cells);
    mzp_cfg_t cfg;
    cfg = MZP_CFG_DEFAULT;
    cfg.num_if = ifs;
    cfg.num_fab_ports = ports;
    cfg.commit_depth = depth;
    cfg.fab_rx_fifo_cells = cells;
    return cfg;
  endfunction

  mzp_ram_ctl_t ram_ctl;
  mzp_ram_err_t ram_err[8];
  logic init_done;
  mzp_csr_rsp_t csr_rsp;
  logic [NUM_IRQ-1:0] irq_evt;
  mzp_stat_evt_t [mzp_reasm_pkg::NUM_REASONS-1:0] stat_drop;
  mzp_stat_evt_t stat_overflow;
  logic line_rx_tready;
  logic fab_rx_credit;
  logic ctrl_cell_valid;
  logic [CELL_HDR_W-1:0] ctrl_cell_hdr;
  logic [CELL_DATA_W-1:0] ctrl_cell_data;
  logic proc_rx_tready;
  logic alloc_req_valid;
  mzp_alloc_req_t alloc_req;
  logic rel_valid;
  mzp_release_t rel;
  logic chunk_wr_valid[2];
  mzp_chunk_wr_t chunk_wr[2];
  logic hdr_rec_valid;
  mzp_hdr_rec_t hdr_rec;

  logic started = 1'b0;
  logic in_reset_q;
  logic [NUM_CHUNKS-1:0] handed;
  logic [5:0] allocs_waiting;
  logic [5:0] writes_waiting[2];

  always_comb begin
    ram_ctl = '0;
    ram_ctl.init_start = rst_n && in_reset_q;
  end

  mzp_reasm #(
      .CFG(CFG)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .run            (1'b1),
      .ram_ctl        (ram_ctl),
      .ram_err        (ram_err),
      .init_done      (init_done),
      .csr_req        ('0),
      .csr_rsp        (csr_rsp),
      .irq_evt        (irq_evt),
      .stat_drop      (stat_drop),
      .stat_overflow  (stat_overflow),
      .line_rx_tvalid (line_rx_tvalid),
      .line_rx_tready (line_rx_tready),
      .line_rx_tdata  (line_rx_tdata),
      .line_rx_tkeep  (line_rx_tkeep),
      .line_rx_tlast  (line_rx_tlast),
      .line_rx_tid    (line_rx_tid),
      .line_rx_tuser  (line_rx_tuser),
      .fab_rx_valid   (1'b0),
      .fab_rx_hdr     ('0),
      .fab_rx_data    ('0),
      .fab_rx_credit  (fab_rx_credit),
      .ctrl_cell_valid(ctrl_cell_valid),
      .ctrl_cell_hdr  (ctrl_cell_hdr),
      .ctrl_cell_data (ctrl_cell_data),
      .proc_rx_tvalid (1'b0),
      .proc_rx_tready (proc_rx_tready),
      .proc_rx_tdata  ('0),
      .proc_rx_tkeep  ('0),
      .proc_rx_tlast  (1'b0),
      .proc_rx_tuser  (1'b0),
      .alloc_req_valid(alloc_req_valid),
      .alloc_req_ready(alloc_req_ready),
      .alloc_req      (alloc_req),
      .alloc_rsp_valid(alloc_rsp_valid),
      .alloc_rsp      (alloc_rsp),
      .rel_valid      (rel_valid),
      .rel_ready      (rel_ready),
      .rel            (rel),
      .chunk_wr_valid (chunk_wr_valid),
      .chunk_wr_ready (chunk_wr_ready),
      .chunk_wr       (chunk_wr),
      .wr_rsp_valid   (wr_rsp_valid),
      .wr_rsp         (wr_rsp),
      .hdr_rec_valid  (hdr_rec_valid),
      .hdr_rec_ready  (hdr_rec_ready),
      .hdr_rec        (hdr_rec)
  );

  mzp_reasm_commit_props #(
      .NUM_CHUNKS (NUM_CHUNKS),
      .NUM_IF     (NUM_IF),
      .ALLOC_DEPTH(32),
      .WRITE_DEPTH(32)
  ) u_props (
      .clk            (clk),
      .rst_n          (rst_n),
      .alloc_req_valid(alloc_req_valid),
      .alloc_req_ready(alloc_req_ready),
      .alloc_req      (alloc_req),
      .alloc_rsp_valid(alloc_rsp_valid),
      .alloc_rsp      (alloc_rsp),
      .chunk_wr_valid (chunk_wr_valid),
      .chunk_wr_ready (chunk_wr_ready),
      .chunk_wr       (chunk_wr),
      .wr_rsp_valid   (wr_rsp_valid),
      .wr_rsp         (wr_rsp),
      .hdr_rec_valid  (hdr_rec_valid),
      .hdr_rec_ready  (hdr_rec_ready),
      .hdr_rec        (hdr_rec)
  );

  // Count the requests and writes waiting for answers, and the chunks handed out
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_reset_q <= 1'b1;
      handed <= '0;
      allocs_waiting <= '0;
      writes_waiting[0] <= '0;
      writes_waiting[1] <= '0;
    end else begin
      in_reset_q <= 1'b0;
      allocs_waiting <= allocs_waiting + 6'(alloc_req_valid && alloc_req_ready) -
          6'(alloc_rsp_valid);
      for (int c = 0; c < 2; c++) begin
        writes_waiting[c] <= writes_waiting[c] + 6'(chunk_wr_valid[c] && chunk_wr_ready[c]) -
            6'(wr_rsp_valid[c]);
      end
      if (alloc_rsp_valid && alloc_rsp.ok) handed[alloc_rsp.chunk[$clog2(NUM_CHUNKS)-1:0]] <= 1'b1;
    end
  end

  always_ff @(posedge clk) started <= 1'b1;

  // Environment: line traffic on the interfaces of the build, answers only to requests and
  // writes, and each chunk handed out once, on its own channel
`ifdef FORMAL
  always_comb begin
    if (!started)
      assume (!rst_n);
      else assume (rst_n);
    assume (!line_rx_tvalid || (32'(line_rx_tid) < NUM_IF));
    assume (!alloc_rsp_valid || (allocs_waiting != '0));
    assume (!alloc_rsp_valid || !alloc_rsp.ok || ((32'(alloc_rsp.chunk) < NUM_CHUNKS) &&
            !handed[alloc_rsp.chunk[$clog2(
        NUM_CHUNKS
    )-1:0]]));
    assume (!wr_rsp_valid[0] || ((writes_waiting[0] != '0) && !wr_rsp[0].chan));
    assume (!wr_rsp_valid[1] || ((writes_waiting[1] != '0) && wr_rsp[1].chan));
    assume (writes_waiting[0] < 6'd30);
    assume (writes_waiting[1] < 6'd30);
    assume (allocs_waiting < 6'd30);
  end
`endif

endmodule
