// Unit event merging

module mzp_stats_merge #(
    parameter type evt_t = mzp_pkg::mzp_stat_evt_t,
    parameter type merged_t = mzp_stats_pkg::mzp_stat_merged_t,
    parameter int unsigned NUM_EVT = mzp_stats_pkg::NUM_EVT,
    parameter logic [mzp_stats_pkg::STAT_INDEX_W-1:0] BASE = mzp_stats_pkg::STAT_EVT_BASE,
    parameter int unsigned PKTS_W = mzp_stats_pkg::STAT_PEND_PKTS_W,
    parameter int unsigned BYTES_W = mzp_stats_pkg::STAT_PEND_BYTES_W
) (
    input logic clk,
    input logic rst_n,

    // Every unit counter's packets and bytes of this cycle, never held back
    input evt_t [NUM_EVT-1:0] evt,

    // Merged updates toward the counter bank
    output logic    out_valid,
    input  logic    out_ready,
    output merged_t out,

    // Counters whose pending count saturated in this cycle
    output logic [$clog2(NUM_EVT+1)-1:0] overflow
);

  import mzp_stats_pkg::*;

  localparam int unsigned EVT_W = (NUM_EVT > 1) ? $clog2(NUM_EVT) : 1;

  typedef struct packed {
    logic [PKTS_W-1:0]  packets;
    logic [BYTES_W-1:0] bytes;
  } pend_t;

  evt_t [NUM_EVT-1:0] evt_q;
  pend_t [NUM_EVT-1:0] pend;
  pend_t [NUM_EVT-1:0] pend_sum;
  logic [NUM_EVT-1:0] pend_any;
  logic [NUM_EVT-1:0] saturated;
  logic [NUM_EVT-1:0] take;
  logic [EVT_W-1:0] pointer;
  logic [EVT_W-1:0] pick;
  logic pick_valid;
  logic load;

  // Register the events, because they come straight from the units' decisions
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_q <= '0;
    end else begin
      evt_q <= evt;
    end
  end

  // Add each event to its pending count, stopping at the largest count
  always_comb begin
    for (int e = 0; e < NUM_EVT; e++) begin
      logic [ PKTS_W:0] packets;
      logic [BYTES_W:0] bytes;
      packets = {1'b0, pend[e].packets} + (PKTS_W + 1)'(evt_q[e].packets);
      bytes = {1'b0, pend[e].bytes} + (BYTES_W + 1)'(evt_q[e].bytes);
      saturated[e] = packets[PKTS_W] || bytes[BYTES_W];
      pend_sum[e].packets = packets[PKTS_W] ? '1 : packets[PKTS_W-1:0];
      pend_sum[e].bytes = bytes[BYTES_W] ? '1 : bytes[BYTES_W-1:0];
    end
  end

  // Pick the first pending counter from the pointer on
  always_comb begin
    pick_valid = 1'b0;
    pick = '0;
    for (int k = 2 * NUM_EVT - 1; k >= 0; k--) begin
      automatic logic [EVT_W-1:0] e = EVT_W'((k < NUM_EVT) ? k : k - NUM_EVT);
      if (pend_any[e] && k >= int'(pointer) && k < int'(pointer) + NUM_EVT) begin
        pick_valid = 1'b1;
        pick = e;
      end
    end
  end

  assign load = !out_valid || out_ready;

  always_comb begin
    take = '0;
    if (load && pick_valid) take[pick] = 1'b1;
  end

  // Hand the picked count on and restart it from this cycle's event
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend <= '0;
      pend_any <= '0;
      pointer <= '0;
      out_valid <= 1'b0;
      out <= '0;
    end else begin
      for (int e = 0; e < NUM_EVT; e++) begin
        if (take[e]) begin
          pend[e].packets <= PKTS_W'(evt_q[e].packets);
          pend[e].bytes <= BYTES_W'(evt_q[e].bytes);
          pend_any[e] <= (evt_q[e] != '0);
        end else begin
          pend[e] <= pend_sum[e];
          pend_any[e] <= pend_any[e] || (evt_q[e] != '0);
        end
      end
      if (load) begin
        out_valid <= pick_valid;
        if (pick_valid) begin
          out.index <= BASE + STAT_INDEX_W'(pick);
          out.packets <= pend[pick].packets;
          out.bytes <= pend[pick].bytes;
          pointer <= (32'(pick) == NUM_EVT - 1) ? '0 : pick + 1'b1;
        end
      end
    end
  end

  // Count the saturated counters, which only a rate above the specification's can cause
  always_comb begin
    overflow = '0;
    for (int e = 0; e < NUM_EVT; e++) begin
      overflow = overflow + ($clog2(NUM_EVT + 1))'(saturated[e] && !take[e]);
    end
  end

  // Assertions
  a_no_saturation :
  assert property (@(posedge clk) disable iff (!rst_n) overflow == '0);
  a_take_pending :
  assert property (@(posedge clk) disable iff (!rst_n) (take & ~pend_any) == '0);
  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> $stable(out));
  for (genvar e = 0; e < NUM_EVT; e++) begin : g_assert_evt
    a_pending_flag :
    assert property (@(posedge clk) disable iff (!rst_n) !pend_any[e] |-> pend[e] == '0);
  end

endmodule
