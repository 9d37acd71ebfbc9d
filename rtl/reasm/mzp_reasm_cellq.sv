// Fabric receive FIFO with replay

module mzp_reasm_cellq #(
    parameter int unsigned DEPTH = 32,
    parameter int unsigned RAM_ID = 0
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

    // Issue of the oldest cell not yet issued, and its header
    output logic                  issue_avail,
    input  logic                  issue,
    output mzp_pkg::mzp_cell_hdr_t issue_hdr,

    // Rewind to the oldest cell not done after a stall, and retire a done cell
    input logic rewind,
    input logic done,

    // Payload of the cell issued two cycles before
    output logic                            rvalid,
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
  assign issue_avail = (issue_ptr != wr_ptr);
  assign issue_hdr = hdr_mem[issue_ptr[FPW-1:0]];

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
      if (rewind) begin
        issue_ptr <= commit_ptr;
      end else if (issue) begin
        issue_ptr <= issue_ptr + 1'b1;
      end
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

  mzp_ram_tp #(
      .DATA_W(CELL_DATA_W),
      .DEPTH (DEPTH),
      .RAM_ID(RAM_ID)
  ) u_cells (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_en      (push),
      .wr_addr    (wr_ptr[FPW-1:0]),
      .wr_data    (fab_rx_data),
      .rd_en      (issue),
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

  // Assertions
  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(credits_owed) <= DEPTH);
  a_no_credit_before_run :
  assert property (@(posedge clk) disable iff (!rst_n) !run |-> !fab_rx_credit);
  a_issue_avail :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> issue_avail);
  a_done_held :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> commit_ptr != wr_ptr);
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) <= DEPTH);

endmodule
