// Input side of the fabric rate exchange

module mzp_fabsched_xchg_in #(
    parameter mzp_pkg::mzp_cfg_t CFG = mzp_pkg::MZP_CFG_DEFAULT,
    localparam int unsigned NUM_PORTS = CFG.num_fab_ports,
    localparam int unsigned NUM_CLASSES = mzp_fabsched_pkg::FAB_CLASSES,
    localparam int unsigned NUM_VOQ = NUM_PORTS * NUM_CLASSES,
    localparam int unsigned RATE_W = mzp_fabsched_pkg::FAB_RATE_W,
    localparam int unsigned PERIOD_W = mzp_fabsched_pkg::FAB_PERIOD_W,
    localparam int unsigned PORT_IDX_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1
) (
    input logic clk,
    input logic rst_n,

    // Period
    input logic                       boundary,
    input logic [       PERIOD_W-1:0] period,
    input logic [mzp_pkg::PORT_W-1:0] port_id,

    // Reservations, and a write: high for one cycle while own_reserved[res_voq] holds the new value
    input logic [        NUM_VOQ-1:0][RATE_W-1:0] own_reserved,
    input logic                                   res_write,
    input logic [$clog2(NUM_VOQ)-1:0]             res_voq,

    // A control cell taken from another port
    input logic                                       rx_use,
    input logic                      [PORT_IDX_W-1:0] rx_src,
    input mzp_fabsched_pkg::fab_cc_t                  rx_cc,

    // The set that the cells carry, for this port's own VOQs in the cycle after a boundary that
    // replaced or released it
    input logic                           own_take,
    input logic                           own_released,
    input logic [NUM_VOQ-1:0][RATE_W-1:0] set_rate,

    // State toward every output
    output logic [  NUM_VOQ-1:0][  RATE_W-1:0] applied,
    output logic [NUM_PORTS-1:0][PERIOD_W-1:0] echo_num,
    output logic [NUM_PORTS-1:0]               echo_ok,
    output logic [NUM_PORTS-1:0]               zero_held,
    output logic                               fallback_pulse
);

  import mzp_pkg::*;
  import mzp_fabsched_pkg::*;

  localparam int unsigned CLASS_IDX_W = $clog2(NUM_CLASSES);
  localparam int unsigned SILENT_W = $clog2(FAB_ZERO_PERIODS + 1);
  localparam logic [PERIOD_W-1:0] ACK_OPEN_LAST = PERIOD_W'(FAB_ACK_OPEN_PERIODS - 1);

  function automatic logic [RATE_W-1:0] rate_min(logic [RATE_W-1:0] a, logic [RATE_W-1:0] b);
    return (a < b) ? a : b;
  endfunction

  logic [NUM_VOQ-1:0][RATE_W-1:0] base;
  logic [NUM_PORTS-1:0][SILENT_W-1:0] in_silent;
  logic [NUM_PORTS-1:0] fallback;
  logic [NUM_VOQ-1:0][RATE_W-1:0] ack_reserved;
  logic [NUM_PORTS-1:0][PERIOD_W-1:0] ack_count;
  logic ack_open;
  logic ack_take;

  // The output side takes the report and the echo
  logic rx_unused;
  assign rx_unused = ^{
      rx_cc.period,
      rx_cc.echo,
      rx_cc.echo_valid,
      rx_cc.oversub,
      rx_cc.zero,
      rx_cc.backlog,
      rx_cc.reserved
  };

  // Acknowledge the reservations toward the sender when the set was computed from a report sent
  // after their latest write. A write told in this cycle has not restarted its count yet. The
  // report's age is compared with every output's count before the sender picks one, to keep the
  // acknowledgment short.
  logic [  PERIOD_W-1:0] rx_report_age;
  logic [ NUM_PORTS-1:0] rx_report_new;
  logic [PORT_IDX_W-1:0] res_port;

  assign rx_report_age = period - rx_cc.report;
  assign res_port = PORT_IDX_W'(res_voq >> CLASS_IDX_W);

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) rx_report_new[p] = rx_report_age < ack_count[p];
  end

  assign ack_take = rx_use && rx_cc.rates_valid && rx_cc.report_valid && ack_open &&
      rx_report_new[rx_src] && !(res_write && res_port == rx_src);

  // Base that the received cell leaves: the lower of the acknowledged reservation and what the
  // rate and a held base allow. The second part needs no acknowledgment, which comes late in the
  // cycle, so that only one comparison follows it.
  logic [NUM_CLASSES-1:0][RATE_W-1:0] rx_base;
  logic [RATE_W-1:0] rx_base_cap;

  always_comb begin
    for (int k = 0; k < NUM_CLASSES; k++) begin
      rx_base_cap = (rx_cc.released == rx_cc.set) ? rx_cc.rate[k] :
          rate_min(base[rx_src*NUM_CLASSES+k], rx_cc.rate[k]);
      rx_base[k] = rate_min(
        ack_take ? own_reserved[rx_src*NUM_CLASSES+k] : ack_reserved[rx_src*NUM_CLASSES+k],
        rx_base_cap
      );
    end
  end

  // Acknowledged reservations and the periods since the latest write toward every output
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_reserved <= '0;
      ack_count <= '0;
      ack_open <= 1'b0;
    end else begin
      if (boundary) begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (ack_count[p] != '1) ack_count[p] <= ack_count[p] + 1'b1;
        end
        if (period == ACK_OPEN_LAST) ack_open <= 1'b1;
      end
      if (ack_take) begin
        for (int k = 0; k < NUM_CLASSES; k++) begin
          ack_reserved[rx_src*NUM_CLASSES+k] <= own_reserved[rx_src*NUM_CLASSES+k];
        end
      end
      if (res_write) begin
        ack_reserved[res_voq] <= rate_min(ack_reserved[res_voq], own_reserved[res_voq]);
        ack_count[res_port]   <= '0;
      end
    end
  end

  // Applied rates, bases, silence, fallback and echoes toward every output
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zero_held <= '0;
      base <= '0;
      applied <= '0;
      in_silent <= '0;
      fallback <= '0;
      echo_num <= '0;
      echo_ok <= '0;
      fallback_pulse <= 1'b0;
    end else begin
      fallback_pulse <= 1'b0;

      // Silence of every output toward this input
      if (boundary) begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (PORT_W'(p) != port_id && in_silent[p] < SILENT_W'(FAB_ZERO_PERIODS)) begin
            in_silent[p] <= in_silent[p] + 1'b1;
            if (in_silent[p] == SILENT_W'(FAB_FALLBACK_PERIODS - 1)) begin
              fallback[p] <= 1'b1;
              echo_ok[p] <= 1'b0;
              fallback_pulse <= 1'b1;
              for (int k = 0; k < NUM_CLASSES; k++) begin
                applied[p*NUM_CLASSES+k] <= base[p*NUM_CLASSES+k];
              end
            end

            // Drop the rates of an output that has been silent long enough to have been reset
            if (in_silent[p] == SILENT_W'(FAB_ZERO_PERIODS - 1)) begin
              for (int k = 0; k < NUM_CLASSES; k++) begin
                applied[p*NUM_CLASSES+k] <= '0;
                base[p*NUM_CLASSES+k] <= '0;
              end
            end
          end
        end
      end

      // Apply the carried set to this port's own VOQs: at once when released, and otherwise only
      // where it is lower
      if (own_take) begin
        for (int v = 0; v < NUM_VOQ; v++) begin
          if (PORT_W'(v / NUM_CLASSES) == port_id) begin
            applied[v] <= own_released ? set_rate[v] : rate_min(applied[v], set_rate[v]);
            base[v] <= set_rate[v];
          end
        end
      end

      // A received cell: the rates of its sender as an output
      if (rx_use) begin
        in_silent[rx_src] <= '0;
        zero_held[rx_src] <= !rx_cc.released_valid;
        if (!rx_cc.released_valid) begin
          // An output that has released nothing since its reset gets zero, with no base to fall
          // back to, whatever the cell's rates
          if (!rx_cc.rates_valid && !fallback[rx_src]) fallback_pulse <= 1'b1;
          fallback[rx_src] <= !rx_cc.rates_valid;
          echo_ok[rx_src]  <= rx_cc.rates_valid;
          if (rx_cc.rates_valid) echo_num[rx_src] <= rx_cc.set;
          for (int k = 0; k < NUM_CLASSES; k++) begin
            applied[rx_src*NUM_CLASSES+k] <= '0;
            base[rx_src*NUM_CLASSES+k] <= '0;
          end
        end else if (!rx_cc.rates_valid) begin
          if (!fallback[rx_src]) fallback_pulse <= 1'b1;
          fallback[rx_src] <= 1'b1;
          echo_ok[rx_src]  <= 1'b0;
          for (int k = 0; k < NUM_CLASSES; k++) begin
            applied[rx_src*NUM_CLASSES+k] <= base[rx_src*NUM_CLASSES+k];
          end
        end else begin
          fallback[rx_src] <= 1'b0;
          echo_ok[rx_src]  <= 1'b1;
          echo_num[rx_src] <= rx_cc.set;
          // Take the set's rates and base when it is released, and otherwise only lower them
          for (int k = 0; k < NUM_CLASSES; k++) begin
            base[rx_src*NUM_CLASSES+k] <= rx_base[k];
            if (rx_cc.released == rx_cc.set) begin
              applied[rx_src*NUM_CLASSES+k] <= rx_cc.rate[k];
            end else begin
              applied[rx_src*NUM_CLASSES+k] <=
                  rate_min(applied[rx_src*NUM_CLASSES+k], rx_cc.rate[k]);
            end
          end
        end
      end
    end
  end

  // An acknowledged reservation passes the present one only until its write is told
  logic ack_over;

  always_comb begin
    ack_over = 1'b0;
    for (int v = 0; v < NUM_VOQ; v++) begin
      if (ack_reserved[v] > own_reserved[v] && !(res_write && 32'(res_voq) == v)) ack_over = 1'b1;
    end
  end

  a_ack_within_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) !ack_over);
  if (FAB_ACK_OPEN_PERIODS > (1 << PERIOD_W) - 1) begin : g_ack_open_check
    $error("the period counter must reach the boundary that opens acknowledgments");
  end

endmodule
