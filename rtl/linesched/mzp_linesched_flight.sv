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

    // Lowest tag that a flow in flight or waiting can come back with
    output logic                                 floor_valid,
    output logic [mzp_linesched_pkg::FTAG_W-1:0] floor_tag
);

  import mzp_linesched_pkg::*;

  typedef struct packed {
    logic valid;
    logic [FTAG_W-1:0] tag;
  } floor_t;

  slot_t [SLOTS-1:0] slots;
  logic [SLOTS-1:0] slot_used;
  logic [SLOT_PW-1:0] slot_rd;
  logic [SLOT_PW-1:0] slot_wr;
  logic push_ready;
  logic slot_valid;
  logic slot_free;
  logic floor_next_valid;
  logic [FTAG_W-1:0] floor_next;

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

  // Lower of two floors
  function automatic floor_t lower(floor_t a, floor_t b);
    if (!a.valid) return b;
    if (!b.valid) return a;
    return ($signed(a.tag - b.tag) < 0) ? a : b;
  endfunction

  // A flow in flight will come back no earlier than one minimum packet after its tag, so no
  // client behind that may be popped before it returns. The floor is registered from the
  // entries that will be in flight or waiting in the next cycle, by a tree of comparisons.
  always_comb begin
    floor_t entry[SLOTS+2];
    floor_t low;
    entry[0].valid = held_valid && !held.slot.be;
    entry[0].tag   = held.slot.floor;
    entry[1].valid = push && !push_data.slot.be;
    entry[1].tag   = push_data.slot.floor;
    for (int n = 0; n < SLOTS; n++) begin
      entry[n+2].valid = slot_used[n] && !slots[n].be && !(retire && SLOT_PW'(n) == slot_rd);
      entry[n+2].tag   = slots[n].floor;
    end
    low = lower(lower(lower(entry[0], entry[1]), lower(entry[2], entry[3])),
                lower(entry[4], entry[5]));
    floor_next_valid = low.valid;
    floor_next = low.tag;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      floor_valid <= 1'b0;
      floor_tag   <= '0;
    end else begin
      floor_valid <= floor_next_valid;
      floor_tag   <= floor_next;
    end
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
