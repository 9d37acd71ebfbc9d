// Descriptor free list ownership check

module mzp_qm_free_check #(
    parameter int unsigned NUM_DESC = 8,
    parameter int unsigned RAM_ID = 5,
    localparam int unsigned DAW = $clog2(NUM_DESC),
    localparam int unsigned CW = DAW + 1
) (
    input logic clk,
    input logic rst_n,
    input logic pop,
    input logic push,
    input logic [DAW-1:0] push_desc,
    input logic scrub_tick,
    input logic inj_valid,
    input logic [9:0] inj_bit,
    input logic [DAW-1:0] inj_addr
);

  mzp_pkg::mzp_ram_ctl_t ram_ctl;
  mzp_pkg::mzp_ram_err_t ram_err;
  logic init_done;
  logic head_valid;
  logic [DAW-1:0] head;
  logic [CW-1:0] count;
  logic leak;

  logic started = 1'b0;
  logic injected = 1'b0;
  logic in_reset_q;
  logic [NUM_DESC-1:0] owned;
  logic [CW-1:0] owned_count;
  logic [3:0] wait_cycles;

  always_comb begin
    ram_ctl = '0;
    ram_ctl.init_start = rst_n && in_reset_q;
    ram_ctl.scrub_tick = scrub_tick;
    ram_ctl.inj_valid = inj_valid;
    ram_ctl.inj_ram = 8'(RAM_ID);
    ram_ctl.inj_addr = 24'(inj_addr);
    ram_ctl.inj_bit0 = inj_bit;
  end

  mzp_qm_free #(
      .NUM_DESC(NUM_DESC),
      .RAM_ID  (RAM_ID)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .ram_ctl   (ram_ctl),
      .ram_err   (ram_err),
      .init_done (init_done),
      .push      (push),
      .push_desc (push_desc),
      .pop       (pop),
      .head_valid(head_valid),
      .head      (head),
      .count     (count),
      .leak      (leak)
  );

  // Track the descriptors held outside the list
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_reset_q  <= 1'b1;
      owned       <= '0;
      wait_cycles <= '0;
    end else begin
      in_reset_q <= 1'b0;
      if (pop) owned[head] <= 1'b1;
      if (push) owned[push_desc] <= 1'b0;
      if ((count != '0) && !head_valid) wait_cycles <= wait_cycles + 1'b1;
      else wait_cycles <= '0;
    end
  end

  always_comb begin
    owned_count = '0;
    for (int unsigned i = 0; i < NUM_DESC; i++) owned_count += CW'(owned[i]);
  end

  always_ff @(posedge clk) begin
    started <= 1'b1;
    if (inj_valid) injected <= 1'b1;
  end

  // Environment: pop only a valid head, return only descriptors held, after initialization
`ifdef FORMAL
  always_comb begin
    if (!started) assume (!rst_n);
    assume (!pop || head_valid);
    assume (!push || ((32'(push_desc) < NUM_DESC) && owned[push_desc]));
    assume (!(push && pop && (push_desc == head)));
    assume (init_done || !(push || pop));
    assume (!(inj_valid && injected));
    assume (inj_bit < 10'(DAW + 4));
  end
`endif

  // Properties, in the one-expression form the proof tools take
  p_no_duplicate :
  assert property (@(posedge clk) !(started && rst_n && pop) || !owned[head]);
  p_count :
  assert property (@(posedge clk) !(started && rst_n && init_done) ||
      (count == CW'(NUM_DESC) - owned_count));
  p_no_leak :
  assert property (@(posedge clk) !(started && rst_n) || !leak);
  p_progress :
  assert property (@(posedge clk) !(started && rst_n && init_done) || (wait_cycles <= 4'd3));

  // The same properties as implications, for the simulator
`ifndef FORMAL
  a_no_duplicate :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !owned[head]);
  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) init_done |->
      count == CW'(NUM_DESC) - owned_count);
  a_progress :
  assert property (@(posedge clk) disable iff (!rst_n) init_done && (count != '0) |->
      ##[0:3] head_valid);
`endif

endmodule
