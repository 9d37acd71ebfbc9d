// FIFO order check

module mzp_fifo_check #(
    // 0 flop FIFO, 1 RAM FIFO, 2 RAM FIFO with a read register, 3 skid buffer
    parameter int unsigned KIND = 0,
    parameter int unsigned DEPTH = 4,
    parameter int unsigned RAM_ID = 5,
    // Let scrub and one correctable error run beside the traffic
    parameter bit MAINT = 1'b1,
    parameter int unsigned DATA_W = 4,
    localparam int unsigned SEQ_W = 6,
    localparam int unsigned LATENCY = (KIND == 0 || KIND == 3) ? 1 : ((KIND == 1) ? 2 : 3)
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic [DATA_W-1:0] in_data,
    input logic out_ready,
    input logic [SEQ_W-1:0] track,
    input logic scrub_tick,
    input logic inj_valid,
    input logic [9:0] inj_bit,
    input logic [2:0] inj_addr
);

  logic in_ready;
  logic out_valid;
  logic [DATA_W-1:0] out_data;
  logic out_err;
  logic init_done;
  logic init_start;
  logic [SEQ_W-1:0] held;
  mzp_pkg::mzp_ram_ctl_t ram_ctl;
  mzp_pkg::mzp_ram_err_t ram_err;

  logic started = 1'b0;
  logic in_reset_q;
  logic injected = 1'b0;
  logic [SEQ_W-1:0] track_q;
  logic [SEQ_W-1:0] pushes;
  logic [SEQ_W-1:0] pops;
  logic [DATA_W-1:0] tracked;
  logic [3:0] wait_cycles;
  logic push;
  logic pop;

  // Start the RAM initialization in the first cycle after each reset
  assign init_start = rst_n && in_reset_q;

  always_comb begin
    ram_ctl = '0;
    ram_ctl.init_start = init_start;
    ram_ctl.scrub_tick = scrub_tick;
    ram_ctl.inj_valid = inj_valid;
    ram_ctl.inj_ram = 8'(RAM_ID);
    ram_ctl.inj_addr = 24'(inj_addr);
    ram_ctl.inj_bit0 = inj_bit;
  end

  generate
    if (KIND == 0) begin : g_flop
      logic [$clog2(DEPTH+1)-1:0] count;
      mzp_fifo #(
          .T    (logic [DATA_W-1:0]),
          .DEPTH(DEPTH)
      ) u_dut (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (in_valid),
          .in_ready (in_ready),
          .in_data  (in_data),
          .out_valid(out_valid),
          .out_ready(out_ready),
          .out_data (out_data),
          .count    (count)
      );
      assign held = SEQ_W'(count);
      assign out_err = 1'b0;
      assign init_done = 1'b1;
      assign ram_err = '0;
    end else if (KIND == 3) begin : g_skid
      mzp_skid #(
          .T(logic [DATA_W-1:0])
      ) u_dut (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (in_valid),
          .in_ready (in_ready),
          .in_data  (in_data),
          .out_valid(out_valid),
          .out_ready(out_ready),
          .out_data (out_data)
      );
      assign held = pushes - pops;
      assign out_err = 1'b0;
      assign init_done = 1'b1;
      assign ram_err = '0;
    end else begin : g_ram
      localparam int unsigned CW = $clog2(DEPTH + (KIND == 2 ? 3 : 2) + 1);
      logic [CW-1:0] count;
      mzp_fifo_ram #(
          .T       (logic [DATA_W-1:0]),
          .DEPTH   (DEPTH),
          .RAM_ID  (RAM_ID),
          .READ_REG(KIND == 2)
      ) u_dut (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (in_valid),
          .in_ready (in_ready),
          .in_data  (in_data),
          .out_valid(out_valid),
          .out_ready(out_ready),
          .out_data (out_data),
          .out_err  (out_err),
          .count    (count),
          .ctl      (ram_ctl),
          .err      (ram_err),
          .init_done(init_done)
      );
      assign held = SEQ_W'(count);
    end
  endgenerate

  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;

  // Number every push and pop, and keep the data of the tracked push
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_reset_q  <= 1'b1;
      pushes      <= '0;
      pops        <= '0;
      tracked     <= '0;
      wait_cycles <= '0;
    end else begin
      in_reset_q <= 1'b0;
      if (push) pushes <= pushes + 1'b1;
      if (pop) pops <= pops + 1'b1;
      if (push && (pushes == track)) tracked <= in_data;
      if ((pushes != pops) && !out_valid) wait_cycles <= wait_cycles + 1'b1;
      else wait_cycles <= '0;
    end
  end

  // Remember the first cycle, the tracked index and any injection
  always_ff @(posedge clk) begin
    started <= 1'b1;
    track_q <= track;
    if (inj_valid) injected <= 1'b1;
  end

  // Environment
`ifdef FORMAL
  always_comb begin
    if (!started) assume (!rst_n);
    if (started) assume (track == track_q);
    assume (!(inj_valid && injected));
    if (!MAINT) assume (!scrub_tick && !inj_valid);
    assume (inj_bit < 10'(DATA_W + 5));
  end
`endif

  // Properties, in the one-expression form the proof tools take
  p_order :
  assert property (@(posedge clk) !(started && rst_n && pop && (pops == track)) ||
      (out_data == tracked));
  p_occupancy :
  assert property (@(posedge clk) !(started && rst_n) || (held == pushes - pops));
  p_no_error :
  assert property (@(posedge clk) !(started && rst_n && out_valid) || !out_err);
  p_progress :
  assert property (@(posedge clk) !(started && rst_n) || (wait_cycles <= 4'(LATENCY)));
  p_ready_in_init :
  assert property (@(posedge clk) !(started && rst_n && !init_done) || !push);

  // The same properties as implications, for the simulator
`ifndef FORMAL
  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) pop && (pops == track) |->
      out_data == tracked);
  a_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |-> held == pushes - pops);
  a_progress :
  assert property (@(posedge clk) disable iff (!rst_n) (pushes != pops) && !out_valid |->
      ##[1:LATENCY] out_valid);
`endif

endmodule
