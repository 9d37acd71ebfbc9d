// Line scheduler dequeues in flight

module mzp_linesched_flight #(
    parameter type held_t = logic,
    parameter type slot_t = logic,
    parameter int unsigned HELD_DEPTH = 2,
    parameter int unsigned SLOTS = 4,
    localparam int unsigned HELD_CW = $clog2(HELD_DEPTH + 1),
    localparam int unsigned SLOT_PW = $clog2(SLOTS)
) (
    input logic clk,
    input logic rst_n,

    // Popped clients waiting for the dequeue port
    input  logic                push,
    input  held_t               push_data,
    output logic                held_valid,
    output held_t               held,
    output logic  [HELD_CW-1:0] held_count,

    // Dequeues on the port and their responses, in order
    input  logic  issue,
    input  logic  retire,
    output slot_t slot,

    // A reserved flow's dequeue is waiting for the port or in flight
    output logic flow_out
);

  slot_t [SLOTS-1:0] slots;
  logic [SLOTS-1:0] slot_used;
  logic [SLOT_PW-1:0] slot_rd;
  logic [SLOT_PW-1:0] slot_wr;
  logic push_ready;
  logic slot_valid;
  logic slot_free;
  logic flow_out_next;

  // Hold popped clients until the port takes them
  mzp_fifo #(
      .T    (held_t),
      .DEPTH(HELD_DEPTH)
  ) u_held (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push),
      .in_ready (push_ready),
      .in_data  (push_data),
      .out_valid(held_valid),
      .out_ready(issue),
      .out_data (held),
      .count    (held_count)
  );

  // Remember each line dequeue until its response
  assign slot = slots[slot_rd];
  assign slot_valid = slot_used[slot_rd];
  assign slot_free = !slot_used[slot_wr];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slots <= '0;
      slot_used <= '0;
      slot_rd <= '0;
      slot_wr <= '0;
    end else begin
      if (issue) begin
        slots[slot_wr] <= held.slot;
        slot_used[slot_wr] <= 1'b1;
        slot_wr <= slot_wr + 1'b1;
      end
      if (retire) begin
        slot_used[slot_rd] <= 1'b0;
        slot_rd <= slot_rd + 1'b1;
      end
    end
  end

  // Tell whether a reserved flow's dequeue is waiting or in flight in the next cycle
  always_comb begin
    flow_out_next = (held_valid && !held.slot.be) || (push && !push_data.slot.be);
    for (int n = 0; n < SLOTS; n++) begin
      if (slot_used[n] && !slots[n].be && !(retire && SLOT_PW'(n) == slot_rd)) flow_out_next = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) flow_out <= 1'b0;
    else flow_out <= flow_out_next;
  end

  // Assertions
  a_four_slots :
  assert property (@(posedge clk) SLOTS == 4);
  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> push_ready);
  a_slot_room :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> slot_free);
  a_slot_known :
  assert property (@(posedge clk) disable iff (!rst_n) retire |-> slot_valid);

endmodule
