// Statistics counter bank

module mzp_stats_bank #(
    parameter int unsigned WORDS = 256,
    parameter int unsigned PKTS_W = 1,
    parameter int unsigned BYTES_W = 16,
    parameter int unsigned RAM_ID = mzp_pkg::RAMID_STATS_BASE,
    localparam int unsigned AW = $clog2(WORDS)
) (
    input logic clk,
    input logic rst_n,

    // One update or software read per cycle
    input logic               upd_valid,
    input logic [     AW-1:0] upd_addr,
    input logic [ PKTS_W-1:0] upd_packets,
    input logic [BYTES_W-1:0] upd_bytes,
    input logic               upd_read,
    input logic               upd_clear,

    // Counter pair seen by a software read
    output logic        read_valid,
    output logic [63:0] read_packets,
    output logic [63:0] read_bytes,
    output logic        read_err,

    input  mzp_pkg::mzp_ram_ctl_t ram_ctl,
    output mzp_pkg::mzp_ram_err_t ram_err,
    output logic                  init_done
);

  localparam int unsigned COUNTER_W = 64;
  localparam int unsigned WORD_W = 2 * COUNTER_W;
  // Reads return two cycles after the request, and the sum is written one cycle after that
  localparam int unsigned READ_LATENCY = 2;
  localparam int unsigned HISTORY = READ_LATENCY + 1;

  typedef struct packed {
    logic valid;
    logic [AW-1:0] addr;
    logic [PKTS_W-1:0] packets;
    logic [BYTES_W-1:0] bytes;
    logic read;
    logic clear;
  } op_t;

  typedef struct packed {
    logic [COUNTER_W-1:0] bytes;
    logic [COUNTER_W-1:0] packets;
  } pair_t;

  typedef struct packed {
    logic valid;
    logic [AW-1:0] addr;
    pair_t value;
  } write_t;

  op_t stage[READ_LATENCY+1];
  pair_t ram_q;
  logic uncorr_q;
  logic [HISTORY-1:0] forward_q;
  write_t history[HISTORY];

  logic rvalid;
  logic [WORD_W-1:0] rdata;
  logic rerr_corr;
  logic rerr_uncorr;
  op_t add_op;
  logic [HISTORY-1:0] forward_next;
  pair_t old_value;
  pair_t new_value;

  mzp_ram_tp #(
      .DATA_W  (WORD_W),
      .DEPTH   (WORDS),
      .RAM_ID  (RAM_ID),
      .READ_REG(1'b1)
  ) u_ram (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_en      (history[0].valid),
      .wr_addr    (history[0].addr),
      .wr_data    (history[0].value),
      .rd_en      (upd_valid),
      .rd_addr    (upd_addr),
      .rvalid     (rvalid),
      .rdata      (rdata),
      .rerr_corr  (rerr_corr),
      .rerr_uncorr(rerr_uncorr),
      .ctl        (ram_ctl),
      .err        (ram_err),
      .init_done  (init_done)
  );

  // Carry each operation along the read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s <= READ_LATENCY; s++) stage[s] <= '0;
      ram_q     <= '0;
      uncorr_q  <= 1'b0;
      forward_q <= '0;
    end else begin
      stage[0] <= '{
          valid: upd_valid,
          addr: upd_addr,
          packets: upd_packets,
          bytes: upd_bytes,
          read: upd_read,
          clear: upd_clear
      };
      for (int s = 1; s <= READ_LATENCY; s++) stage[s] <= stage[s-1];
      ram_q     <= rdata;
      uncorr_q  <= rvalid && rerr_uncorr;
      forward_q <= forward_next;
    end
  end

  assign add_op = stage[READ_LATENCY];

  // Match the writes that the read misses one cycle ahead, because the sum of the operation in
  // front feeds the next sum in the following cycle and leaves no time for the compare
  always_comb begin
    forward_next[0] = add_op.valid && add_op.addr == stage[READ_LATENCY-1].addr;
    for (int h = 1; h < HISTORY; h++) begin
      forward_next[h] = history[h-1].valid && history[h-1].addr == stage[READ_LATENCY-1].addr;
    end
  end

  // Take the newest of the writes that the read missed. An uncorrectable counter restarts at zero.
  always_comb begin
    old_value = uncorr_q ? '0 : ram_q;
    for (int h = HISTORY - 1; h >= 0; h--) begin
      if (forward_q[h]) old_value = history[h].value;
    end
  end

  // Add the update
  always_comb begin
    new_value = '0;
    if (!add_op.clear) begin
      new_value.packets = old_value.packets + COUNTER_W'(add_op.packets);
      new_value.bytes   = old_value.bytes + COUNTER_W'(add_op.bytes);
    end
  end

  // Write the sum and keep it for the operations behind
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int h = 0; h < HISTORY; h++) history[h] <= '0;
      read_valid   <= 1'b0;
      read_packets <= '0;
      read_bytes   <= '0;
      read_err     <= 1'b0;
    end else begin
      history[0] <= '{valid: add_op.valid, addr: add_op.addr, value: new_value};
      for (int h = 1; h < HISTORY; h++) history[h] <= history[h-1];
      read_valid <= add_op.valid && add_op.read;
      if (add_op.valid && add_op.read) begin
        read_packets <= old_value.packets;
        read_bytes   <= old_value.bytes;
        read_err     <= uncorr_q && !(|forward_q);
      end
    end
  end

  // Assertions
  a_one_error_kind :
  assert property (@(posedge clk) disable iff (!rst_n) !(rerr_corr && rerr_uncorr));
  a_read_returns :
  assert property (@(posedge clk) disable iff (!rst_n) stage[READ_LATENCY-1].valid |-> rvalid);
  a_no_access_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) upd_valid |-> init_done);
  a_forward_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      add_op.valid |-> forward_q[0] == (history[0].valid && history[0].addr == add_op.addr));
  a_write_follows_op :
  assert property (@(posedge clk) disable iff (!rst_n)
      add_op.valid |=> history[0].valid && history[0].addr == $past(
      add_op.addr
  ));

endmodule
