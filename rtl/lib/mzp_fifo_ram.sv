// FIFO on a two-port RAM

module mzp_fifo_ram #(
    parameter type T = logic [31:0],
    parameter int unsigned DEPTH = 256,
    parameter int unsigned RAM_ID = 0,
    // Register the RAM codeword ahead of its decoder, which adds a cycle of read latency and a
    // prefetch entry
    parameter bit READ_REG = 1'b0,
    localparam int unsigned READ_LATENCY = 1 + 32'(READ_REG),
    localparam int unsigned PREFETCH = READ_LATENCY + 1,
    localparam int unsigned CW = $clog2(DEPTH + PREFETCH + 1)
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           in_valid,
    output logic                           in_ready,
    input  T                               in_data,
    output logic                           out_valid,
    input  logic                           out_ready,
    output T                               out_data,
    output logic                           out_err,
    output logic                  [CW-1:0] count,
    input  mzp_pkg::mzp_ram_ctl_t          ctl,
    output mzp_pkg::mzp_ram_err_t          err,
    output logic                           init_done
);

  localparam int unsigned DATA_W = $bits(T);
  localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned UW = $clog2(DEPTH + 1);
  localparam int unsigned PCW = $clog2(PREFETCH + 1);
  localparam int unsigned FW = $clog2(READ_LATENCY + 1);

  typedef struct packed {
    logic err;
    T data;
  } entry_t;

  logic [AW-1:0] wr_ptr;
  logic [AW-1:0] rd_ptr;
  logic [UW-1:0] ram_used;
  logic [READ_LATENCY-1:0] issued_q;
  logic [FW-1:0] inflight;
  logic push;
  logic pop;
  logic rd_issue;
  logic rvalid;
  logic [DATA_W-1:0] rdata;
  logic rerr_corr;
  logic rerr_uncorr;
  logic prefetch_ready;
  logic [PCW-1:0] prefetch_count;
  entry_t prefetch_in;
  entry_t prefetch_out;

  assign in_ready = init_done && (ram_used != UW'(DEPTH));
  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;

  // Read ahead while the prefetch buffer has room for the word in flight
  assign rd_issue = init_done && ((ram_used != '0) || push) &&
      ((32'(prefetch_count) + 32'(inflight)) < (PREFETCH + 32'(pop)));

  mzp_ram_tp #(
      .DATA_W  (DATA_W),
      .DEPTH   (DEPTH),
      .RAM_ID  (RAM_ID),
      .READ_REG(READ_REG)
  ) u_ram (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_en      (push),
      .wr_addr    (wr_ptr),
      .wr_data    (in_data),
      .rd_en      (rd_issue),
      .rd_addr    (rd_ptr),
      .rvalid     (rvalid),
      .rdata      (rdata),
      .rerr_corr  (rerr_corr),
      .rerr_uncorr(rerr_uncorr),
      .ctl        (ctl),
      .err        (err),
      .init_done  (init_done)
  );

  // Advance pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr   <= '0;
      rd_ptr   <= '0;
      ram_used <= '0;
      issued_q <= '0;
    end else if (ctl.init_start) begin
      wr_ptr   <= '0;
      rd_ptr   <= '0;
      ram_used <= '0;
      issued_q <= '0;
    end else begin
      if (push) wr_ptr <= (wr_ptr == AW'(DEPTH - 1)) ? '0 : wr_ptr + 1'b1;
      if (rd_issue) rd_ptr <= (rd_ptr == AW'(DEPTH - 1)) ? '0 : rd_ptr + 1'b1;
      if (push && !rd_issue) begin
        ram_used <= ram_used + 1'b1;
      end else if (rd_issue && !push) begin
        ram_used <= ram_used - 1'b1;
      end
      issued_q <= READ_LATENCY'({issued_q, rd_issue});
    end
  end

  // Count the reads in flight
  always_comb begin
    inflight = '0;
    for (int unsigned i = 0; i < READ_LATENCY; i++) inflight += FW'(issued_q[i]);
  end

  // Hold read words for the output
  assign prefetch_in = '{err: rerr_uncorr, data: T'(rdata)};

  mzp_fifo #(
      .T    (entry_t),
      .DEPTH(PREFETCH)
  ) u_prefetch (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rvalid),
      .in_ready (prefetch_ready),
      .in_data  (prefetch_in),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (prefetch_out),
      .count    (prefetch_count)
  );

  assign out_data = prefetch_out.data;
  assign out_err = prefetch_out.err;
  assign count = CW'(ram_used) + CW'(inflight) + CW'(prefetch_count);

  // Assertions
  a_flags_with_read :
  assert property (@(posedge clk) disable iff (!rst_n) rerr_corr || rerr_uncorr |-> rvalid);
  a_prefetch_room :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> prefetch_ready);
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && in_ready |-> 32'(ram_used) < DEPTH);
  a_init_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) ctl.init_start |-> count == '0);
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));

endmodule
