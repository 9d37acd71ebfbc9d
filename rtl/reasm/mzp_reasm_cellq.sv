// Fabric receive FIFO and issue stage

module mzp_reasm_cellq #(
    parameter int unsigned DEPTH = 32,
    parameter int unsigned NUM_CTX = 128,
    parameter int unsigned RAM_ID = 0,
    localparam int unsigned AW = $clog2(NUM_CTX)
) (
    input logic clk,
    input logic rst_n,
    input logic run,

    // Cells from the fabric and their credits
    input  logic                            fab_rx_valid,
    input  logic [ mzp_pkg::CELL_HDR_W-1:0] fab_rx_hdr,
    input  logic [mzp_pkg::CELL_DATA_W-1:0] fab_rx_data,
    output logic                            fab_rx_credit,
    output logic                            overflow,

    // Time-out checks from the scan
    input  logic          tmo_valid,
    input  logic [AW-1:0] tmo_ctx,
    output logic          tmo_done,

    // Context read of the issue stage
    output logic          issue,
    output logic [AW-1:0] issue_ctx,

    // Operation in the cell stage, its stall and its end
    output logic                            s1_valid,
    output logic                            s1_tmo,
    output logic                   [AW-1:0] s1_ctx,
    output mzp_pkg::mzp_cell_hdr_t          s1_hdr,
    input  logic                            stall,
    input  logic                            s1_done,

    // Control cells, passed out one cycle after the cell stage takes them
    input  logic                            ctrl_take,
    output logic                            ctrl_cell_valid,
    output logic [ mzp_pkg::CELL_HDR_W-1:0] ctrl_cell_hdr,
    output logic [mzp_pkg::CELL_DATA_W-1:0] ctrl_cell_data,

    // Payload of the cell in the cell stage
    output logic [mzp_pkg::CELL_DATA_W-1:0] rdata,
    output logic                            uncorr,

    input  mzp_pkg::mzp_ram_ctl_t ram_ctl,
    output mzp_pkg::mzp_ram_err_t ram_err,
    output logic                  init_done
);

  import mzp_pkg::*;

  localparam int unsigned FPW = $clog2(DEPTH);

  mzp_cell_hdr_t hdr_mem[DEPTH];
  logic [FPW:0] wr_ptr;
  logic [FPW:0] issue_ptr;
  logic [FPW:0] commit_ptr;
  logic [FPW:0] count;
  logic push;
  logic [7:0] credits_owed;
  logic run_q;
  logic ram_rvalid;
  logic [CELL_DATA_W-1:0] ram_rdata;
  logic unused_corr;
  logic ram_uncorr;

  assign count = wr_ptr - commit_ptr;
  assign push = fab_rx_valid && run && (count < (FPW + 1)'(DEPTH));
  assign overflow = fab_rx_valid && !push;
  logic done;
  logic rvalid;
  logic tmo_inflight;
  logic issue_tmo;
  logic issue_cell;
  mzp_cell_hdr_t issue_hdr;
  logic s0_valid;
  logic s0_tmo;
  logic [AW-1:0] s0_ctx;
  mzp_cell_hdr_t s0_hdr;

  assign issue_hdr = hdr_mem[issue_ptr[FPW-1:0]];
  assign done = s1_done && !s1_tmo;
  assign tmo_done = s1_done && s1_tmo;

  // Give a time-out check the next slot, else issue the oldest cell not yet issued
  assign issue_tmo = run && tmo_valid && !tmo_inflight;
  assign issue_cell = run && !issue_tmo && (issue_ptr != wr_ptr);
  assign issue = issue_tmo || issue_cell;
  assign issue_ctx = issue_tmo ? tmo_ctx : AW'({issue_hdr.src, issue_hdr.cls});

  // Keep the headers in flops, for the context address of the issue
  always_ff @(posedge clk) begin
    if (push) hdr_mem[wr_ptr[FPW-1:0]] <= fab_rx_hdr;
  end

  // Issue ahead of the commit point, and go back to it on a stall
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= '0;
      issue_ptr <= '0;
      commit_ptr <= '0;
    end else begin
      if (push) wr_ptr <= wr_ptr + 1'b1;
      if (done) commit_ptr <= commit_ptr + 1'b1;
      if (stall) begin
        issue_ptr <= commit_ptr;
      end else if (issue_cell) begin
        issue_ptr <= issue_ptr + 1'b1;
      end
    end
  end

  // Carry the operation to the cell stage, and drop both stages on a stall
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s0_valid <= 1'b0;
      s0_tmo <= 1'b0;
      s0_ctx <= '0;
      s0_hdr <= '0;
      s1_valid <= 1'b0;
      s1_tmo <= 1'b0;
      s1_ctx <= '0;
      s1_hdr <= '0;
      tmo_inflight <= 1'b0;
    end else begin
      s0_valid <= issue && !stall;
      s0_tmo   <= issue_tmo;
      s0_ctx   <= issue_ctx;
      s0_hdr   <= issue_hdr;
      s1_valid <= s0_valid && !stall;
      s1_tmo   <= s0_tmo;
      s1_ctx   <= s0_ctx;
      s1_hdr   <= s0_hdr;
      if (issue_tmo && !stall) tmo_inflight <= 1'b1;
      if ((s1_valid && s1_tmo) || (s0_valid && s0_tmo && stall)) tmo_inflight <= 1'b0;
    end
  end

  // Return the FIFO depth once running, then one credit per drained cell
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
      credits_owed <= '0;
    end else begin
      run_q <= run;
      credits_owed <= credits_owed + 8'(done) - 8'(fab_rx_credit) +
          ((run && !run_q) ? 8'(DEPTH) : 8'd0);
    end
  end
  assign fab_rx_credit = run_q && (credits_owed != '0);

  // A cell is issued only while the FIFO is not full, so never from the word being written
  mzp_ram_tp #(
      .DATA_W (CELL_DATA_W),
      .DEPTH  (DEPTH),
      .RAM_ID (RAM_ID),
      .FORWARD(1'b0)
  ) u_cells (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_en      (push),
      .wr_addr    (wr_ptr[FPW-1:0]),
      .wr_data    (fab_rx_data),
      .rd_en      (issue_cell),
      .rd_addr    (issue_ptr[FPW-1:0]),
      .rvalid     (ram_rvalid),
      .rdata      (ram_rdata),
      .rerr_corr  (unused_corr),
      .rerr_uncorr(ram_uncorr),
      .ctl        (ram_ctl),
      .err        (ram_err),
      .init_done  (init_done)
  );

  // Register the payload, in step with the context words
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rvalid <= 1'b0;
      uncorr <= 1'b0;
    end else begin
      rvalid <= ram_rvalid;
      uncorr <= ram_uncorr;
    end
  end

  always_ff @(posedge clk) begin
    rdata <= ram_rdata;
  end

  // Register the control cell output
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ctrl_cell_valid <= 1'b0;
    else ctrl_cell_valid <= ctrl_take;
  end

  always_ff @(posedge clk) begin
    if (ctrl_take) begin
      ctrl_cell_hdr  <= s1_hdr;
      ctrl_cell_data <= rdata;
    end
  end

  // Assertions
  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(credits_owed) <= DEPTH);
  a_no_credit_before_run :
  assert property (@(posedge clk) disable iff (!rst_n) !run |-> !fab_rx_credit);
  a_ctx_range :
  assert property (@(posedge clk) disable iff (!rst_n) s1_valid |-> 32'(s1_ctx) < NUM_CTX);
  a_cell_read_back :
  assert property (@(posedge clk) disable iff (!rst_n) s1_valid && !s1_tmo |-> rvalid);
  a_done_held :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> commit_ptr != wr_ptr);
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) <= DEPTH);

endmodule
