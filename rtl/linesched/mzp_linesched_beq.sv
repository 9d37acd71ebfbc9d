// Line scheduler best-effort queues

module mzp_linesched_beq #(
    parameter mzp_pkg::mzp_cfg_t CFG = mzp_pkg::MZP_CFG_DEFAULT,
    parameter int unsigned DEBT_W = 16,
    localparam int unsigned NUM_IF = CFG.num_if,
    localparam int unsigned NUM_BEQ = NUM_IF * 4,
    localparam int unsigned IF_IDX_W = (NUM_IF > 1) ? $clog2(NUM_IF) : 1,
    localparam int unsigned BEQ_IDX_W = $clog2(NUM_BEQ)
) (
    input logic                clk,
    input logic                rst_n,
    input logic [IF_IDX_W-1:0] cur_if,

    // Quantum of the current turn's queues
    input logic [mzp_linesched_pkg::QUANTUM_W-1:0] quantum,

    // Events of best-effort queues
    input  logic                 evt_valid,
    input  logic [BEQ_IDX_W-1:0] evt_queue,
    input  logic                 evt_nonempty,
    output logic                 evt_in_cal,

    // Responses of the current interface's queues
    input logic                      rsp_valid,
    input logic                      rsp_good,
    input logic [     BEQ_IDX_W-1:0] rsp_queue,
    input logic                      rsp_next_valid,
    input logic [mzp_pkg::LEN_W-1:0] rsp_len,

    // Aggregate popped, with the round-robin state of its calendar word
    input  logic                       pop,
    input  logic                       load,
    input  mzp_linesched_pkg::be_drr_t pop_drr,
    output logic                       pop_idle,
    output mzp_linesched_pkg::be_drr_t drr,

    // A dequeue of the current interface's queues is decided this cycle
    input  logic       serve,
    output logic [1:0] queue,

    // Queue state of the current interface
    output logic              any_after,
    output logic              in_cal,
    output logic              activate_now,
    output logic [DEBT_W-1:0] debt,
    output logic [DEBT_W-1:0] debt_now
);

  import mzp_pkg::*;
  import mzp_linesched_pkg::*;

  localparam logic signed [BE_DEFICIT_W-1:0] OVERDRAFT = BE_DEFICIT_W'(3 * MAX_PKT_BYTES);

  logic [NUM_BEQ-1:0] active;
  logic [NUM_IF-1:0] be_in_cal;
  logic [NUM_IF-1:0][DEBT_W-1:0] be_debt;
  logic [BE_QUEUES-1:0] cur_active;
  logic [BE_QUEUES-1:0] after;
  logic [IF_IDX_W-1:0] evt_if;
  be_drr_t drr_q;
  be_drr_t drr_use;
  be_drr_t drr_next;
  logic moved;
  logic signed [BE_DEFICIT_W-1:0] move_base;
  logic signed [BE_DEFICIT_W-1:0] rsp_deficit;

  assign cur_active = active[cur_if*BE_QUEUES+:BE_QUEUES];
  assign evt_if = IF_IDX_W'(evt_queue >> 2);
  assign evt_in_cal = be_in_cal[evt_if];
  assign in_cal = be_in_cal[cur_if];

  // Queues of the interface once this response is applied
  always_comb begin
    after = cur_active;
    if (rsp_valid) after[rsp_queue[1:0]] = rsp_next_valid;
  end
  assign any_after = (after != '0);
  assign pop_idle = pop && !any_after;

  // A response can find the aggregate retired by a pop that saw no packet
  assign activate_now = rsp_valid && any_after && !in_cal && !pop;

  // Charge the aggregate with what it sent since its last pop
  assign debt = be_debt[cur_if];
  assign debt_now = debt + ((rsp_valid && rsp_good) ? DEBT_W'(rsp_len) : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < NUM_IF; i++) be_debt[i] <= '0;
    end else if (pop) begin
      be_debt[cur_if] <= '0;
    end else if (rsp_valid && rsp_good) begin
      be_debt[cur_if] <= debt_now;
    end
  end

  // Learn queue state from events, then from the newer responses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= '0;
      be_in_cal <= '0;
    end else begin
      if (evt_valid) begin
        active[evt_queue] <= evt_nonempty;
        if (evt_nonempty) be_in_cal[evt_if] <= 1'b1;
      end
      if (rsp_valid) begin
        active[rsp_queue] <= rsp_next_valid;
        if (activate_now) be_in_cal[cur_if] <= 1'b1;
      end
      if (pop_idle) be_in_cal[cur_if] <= 1'b0;
    end
  end

  // The round-robin state comes with the turn's first pop of the aggregate and stays here until
  // the turn ends
  assign drr_use = load ? pop_drr : drr_q;
  assign drr = drr_q;

  // Stay on the queue while it has credit, or else move to the next queue that holds a packet,
  // which is the same queue again when no other does
  always_comb begin
    logic [1:0] candidate;
    candidate = '0;
    moved = !(cur_active[drr_use.ptr] && $signed(drr_use.deficit[drr_use.ptr]) > 0);
    queue = drr_use.ptr;
    if (moved) begin
      for (int k = BE_QUEUES; k >= 1; k--) begin
        candidate = drr_use.ptr + 2'(k);
        if (cur_active[candidate]) queue = candidate;
      end
    end
  end

  // Give the new queue its quantum and clear the credit of empty queues, then take the bytes of
  // a returned packet off its queue. A queue whose packets are larger than the quantum would sink
  // without end, so its debt is held at the three packets that can be in flight.
  assign move_base = ($signed(
      drr_use.deficit[queue]
  ) < -OVERDRAFT) ? -OVERDRAFT : $signed(
      drr_use.deficit[queue]
  );
  assign rsp_deficit = $signed(drr_use.deficit[rsp_queue[1:0]]) - $signed(BE_DEFICIT_W'(rsp_len));

  always_comb begin
    drr_next = drr_use;
    if (serve && moved) begin
      drr_next.ptr = queue;
      for (int j = 0; j < BE_QUEUES; j++) if (!cur_active[j]) drr_next.deficit[j] = '0;
      drr_next.deficit[queue] = move_base + $signed(BE_DEFICIT_W'(quantum));
    end
    if (rsp_valid && rsp_good) begin
      if (serve && moved && queue == rsp_queue[1:0]) begin
        drr_next.deficit[rsp_queue[1:0]] = move_base + $signed(BE_DEFICIT_W'(quantum)) -
            $signed(BE_DEFICIT_W'(rsp_len));
      end else begin
        drr_next.deficit[rsp_queue[1:0]] = rsp_deficit;
      end
    end
    if (rsp_valid && !rsp_next_valid) drr_next.deficit[rsp_queue[1:0]] = '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) drr_q <= '0;
    else drr_q <= drr_next;
  end

  // Assertions
  a_deficit_bounds :
  assert property (@(posedge clk) disable iff (!rst_n) $signed(
      drr_q.deficit[drr_q.ptr]
  ) >= -2 * OVERDRAFT);
  a_response_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid |-> IF_IDX_W'(rsp_queue >> 2) == cur_if);
  a_debt_fits :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(debt) < 5 * MAX_PKT_BYTES);

endmodule
