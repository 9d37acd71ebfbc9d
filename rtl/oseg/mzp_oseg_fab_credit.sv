// Fabric transmit credits

module mzp_oseg_fab_credit #(
    parameter mzp_pkg::mzp_cfg_t CFG = mzp_pkg::MZP_CFG_DEFAULT,
    localparam int unsigned NUM_PORTS = CFG.num_fab_ports,
    localparam int unsigned PORT_W = mzp_pkg::PORT_W,
    localparam int unsigned VOQ_W = mzp_oseg_pkg::VOQ_W,
    localparam int unsigned QUAD_W = mzp_oseg_pkg::QUAD_W,
    localparam int unsigned AVAIL_W = mzp_oseg_pkg::AVAIL_W,
    localparam int unsigned BEATS_W = mzp_oseg_pkg::CREDIT_W
) (
    input logic clk,
    input logic rst_n,
    input logic run,

    // Credits returned by the fabric
    input  logic                 credit_valid,
    input  logic [   PORT_W-1:0] credit_dst,
    output logic [NUM_PORTS-1:0] dst_credit_ok,
    output logic [NUM_PORTS-1:0] ctrl_credit_ok,

    // Cells planned for one destination
    input logic              plan_valid,
    input logic [PORT_W-1:0] plan_dst,
    input logic [ VOQ_W-1:0] plan_voq,
    input logic [QUAD_W-1:0] plan_cells,
    input logic              plan_spec,

    // Room of the planner's destination and whether a parked VOQ has settled
    input  logic        [ PORT_W-1:0] query_dst,
    output logic signed [AVAIL_W-1:0] query_avail,
    output logic                      query_spec_room,
    output logic                      query_hold,
    input  logic        [  VOQ_W-1:0] settle_voq,
    output logic                      settled,

    // Cells that the formatter claimed, cells it gave back, speculative jobs it finished
    input logic              claim_valid,
    input logic [PORT_W-1:0] claim_dst,
    input logic              unclaimed_valid,
    input logic [PORT_W-1:0] unclaimed_dst,
    input logic [QUAD_W-1:0] unclaimed_cells,
    input logic              spec_done_valid,
    input logic [PORT_W-1:0] spec_done_dst,

    // Beats read ahead per destination, parks and finished packets, and the chain walk's query
    input  logic              read_valid,
    input  logic [PORT_W-1:0] read_dst,
    input  logic [       2:0] read_beats,
    input  logic              used_valid,
    input  logic [PORT_W-1:0] used_dst,
    input  logic              short_valid,
    input  logic [PORT_W-1:0] short_dst,
    input  logic              done_valid,
    input  logic [PORT_W-1:0] done_dst,
    input  logic              stop_valid,
    input  logic              stop_done_valid,
    input  logic              covered_done_valid,
    input  logic [PORT_W-1:0] read_query_dst,
    output logic              read_query_ok,

    // Control cells, with one credit per destination kept for them while ctrl_keep is high
    input  logic              ctrl_keep,
    input  logic              ctrl_valid,
    input  logic [PORT_W-1:0] ctrl_dst,
    output logic              ctrl_take
);

  import mzp_pkg::*;
  import mzp_oseg_pkg::*;

  localparam int unsigned PORT_AW = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam int unsigned SHORT_AHEAD = 4;
  localparam int unsigned COVERED_W = 7;

  // Credits held, and credits left once every planned cell and the kept credit have their own
  logic [NUM_PORTS-1:0][CREDIT_W-1:0] credit_q;
  logic [NUM_PORTS-1:0][AVAIL_W-1:0] avail_q;
  logic [NUM_PORTS-1:0] kept_q;
  logic keep;

  assign keep = ctrl_keep;

  // Speculative packets in flight per destination, oldest first
  logic [NUM_PORTS-1:0] spec0_valid_q;
  logic [NUM_PORTS-1:0] spec1_valid_q;
  logic [NUM_PORTS-1:0][VOQ_W-1:0] spec0_voq_q;
  logic [NUM_PORTS-1:0][VOQ_W-1:0] spec1_voq_q;

  // Data read ahead, and destinations that parked since their last whole packet
  logic [NUM_PORTS-1:0][BEATS_W-1:0] ahead_q;
  logic [NUM_PORTS-1:0] short_q;

  // Covered jobs between planning and the formatter, and jobs whose reads were stopped
  logic [NUM_PORTS-1:0][COVERED_W-1:0] covered_q;
  logic [NUM_PORTS-1:0][1:0] stopping_q;
  logic want_stop;
  logic may_stop;

  logic [PORT_AW-1:0] read_query_index;
  logic [PORT_W-1:0] settle_dst;
  logic [PORT_AW-1:0] settle_index;
  logic spec_push;
  logic unused_ok;

  // Answer the planner's queries
  assign query_avail = avail_q[PORT_AW'(query_dst)];
  assign query_spec_room = !spec1_valid_q[PORT_AW'(query_dst)];
  assign settle_dst = PORT_W'(settle_voq >> CLASS_W);
  assign settle_index = PORT_AW'(settle_dst);
  assign settled = !(spec0_valid_q[settle_index] && (spec0_voq_q[settle_index] == settle_voq)) &&
      !(spec1_valid_q[settle_index] && (spec1_voq_q[settle_index] == settle_voq));

  // Control cells take the kept credit, or else only a credit that no planned cell needs
  assign ctrl_take = run && ctrl_valid && (keep ? kept_q[PORT_AW'(ctrl_dst)] : (($signed(
      avail_q[PORT_AW'(ctrl_dst)]
  ) > 0) && !(plan_valid && (plan_dst == ctrl_dst))));

  // Let a destination that parked read ahead only a little more than the credits it holds
  assign read_query_index = PORT_AW'(read_query_dst);
  assign want_stop = (credit_q[read_query_index] == CREDIT_W'(kept_q[read_query_index])) ||
      (short_q[read_query_index] &&
      (32'(ahead_q[read_query_index]) >= 32'(credit_q[read_query_index]) + SHORT_AHEAD));

  // Stop only where no covered job can follow, because the stream keeps one dropped job per VOQ
  assign may_stop = (covered_q[read_query_index] == '0) &&
      !(plan_valid && !plan_spec && (plan_dst == read_query_dst));
  assign read_query_ok = !(want_stop && may_stop);

  // Plan every packet of a destination as speculative while one of its jobs is stopped
  assign query_hold = (stopping_q[PORT_AW'(query_dst)] != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead_q <= '0;
      short_q <= '0;
      covered_q <= '0;
      stopping_q <= '0;
    end else if (!run) begin
      ahead_q <= '0;
      short_q <= '0;
      covered_q <= '0;
      stopping_q <= '0;
    end else begin
      for (int unsigned d = 0; d < NUM_PORTS; d++) begin
        logic read;
        logic used;
        read = read_valid && (read_dst == PORT_W'(d));
        used = used_valid && (used_dst == PORT_W'(d));
        ahead_q[d] <= ahead_q[d] + (read ? BEATS_W'(read_beats) : '0) - BEATS_W'(used);
        covered_q[d] <= covered_q[d] +
            COVERED_W'(plan_valid && !plan_spec && (plan_dst == PORT_W'(d))) -
            COVERED_W'(covered_done_valid && used);
        stopping_q[d] <= stopping_q[d] + 2'(stop_valid && read) - 2'(stop_done_valid && used);
        if (done_valid && (done_dst == PORT_W'(d))) short_q[d] <= 1'b0;
        if (short_valid && (short_dst == PORT_W'(d))) short_q[d] <= 1'b1;
      end
    end
  end

  // Count credits per destination. While the exchange runs, the first credit that no planned
  // cell needs is set aside for control cells and left out of the count that data plans with.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= '0;
      avail_q  <= '0;
      kept_q   <= '0;
    end else if (!run) begin
      credit_q <= '0;
      avail_q  <= '0;
      kept_q   <= '0;
    end else begin
      for (int unsigned d = 0; d < NUM_PORTS; d++) begin
        logic returned;
        logic claimed;
        logic control;
        logic planned;
        logic given_back;
        logic emptied;
        logic fill;
        logic free;
        returned = credit_valid && (credit_dst == PORT_W'(d));
        claimed = claim_valid && (claim_dst == PORT_W'(d));
        control = ctrl_take && (ctrl_dst == PORT_W'(d));
        planned = plan_valid && (plan_dst == PORT_W'(d));
        given_back = unclaimed_valid && (unclaimed_dst == PORT_W'(d));
        emptied = !kept_q[d] || (control && keep);
        fill = keep && emptied && (returned || (($signed(avail_q[d]) > 0) && !planned));
        free = !keep && kept_q[d];
        credit_q[d] <= credit_q[d] + CREDIT_W'(returned) - CREDIT_W'(claimed) - CREDIT_W'(control);
        avail_q[d] <= avail_q[d] + AVAIL_W'(returned) - AVAIL_W'(control && !keep)
            - (planned ? AVAIL_W'(plan_cells) : '0) + (given_back ? AVAIL_W'(unclaimed_cells) : '0)
            - AVAIL_W'(fill) + AVAIL_W'(free);
        if (fill) kept_q[d] <= 1'b1;
        else if (free || (control && keep)) kept_q[d] <= 1'b0;
      end
    end
  end

  for (genvar d = 0; d < NUM_PORTS; d++) begin : g_credit_ok
    assign dst_credit_ok[d]  = (credit_q[d] > CREDIT_W'(kept_q[d]));
    assign ctrl_credit_ok[d] = keep ? kept_q[d] : ($signed(avail_q[d]) > 0);
  end

  // Track the speculative packets of each destination
  assign spec_push = plan_valid && plan_spec;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spec0_valid_q <= '0;
      spec1_valid_q <= '0;
      spec0_voq_q   <= '0;
      spec1_voq_q   <= '0;
    end else if (!run) begin
      spec0_valid_q <= '0;
      spec1_valid_q <= '0;
    end else begin
      for (int unsigned d = 0; d < NUM_PORTS; d++) begin
        logic pop;
        logic push;
        logic valid0;
        logic valid1;
        logic [VOQ_W-1:0] voq0;
        pop = spec_done_valid && (spec_done_dst == PORT_W'(d));
        push = spec_push && (plan_dst == PORT_W'(d));
        valid0 = spec0_valid_q[d];
        valid1 = spec1_valid_q[d];
        voq0 = spec0_voq_q[d];
        if (pop) begin
          valid0 = valid1;
          valid1 = 1'b0;
          voq0   = spec1_voq_q[d];
        end
        if (push && !valid0) begin
          valid0 = 1'b1;
          voq0   = plan_voq;
        end else if (push) begin
          valid1 = 1'b1;
          spec1_voq_q[d] <= plan_voq;
        end
        spec0_valid_q[d] <= valid0;
        spec1_valid_q[d] <= valid1;
        spec0_voq_q[d]   <= voq0;
      end
    end
  end

  // Destination numbers are five bits wide in every build
  assign unused_ok = ^{settle_dst};

  // Assertions
  a_credit_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
      credit_valid |-> credit_q[PORT_AW'(credit_dst)] != '1);
  a_ahead_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
      used_valid |-> ahead_q[PORT_AW'(used_dst)] != '0);
  a_credit_dst_range :
  assert property (@(posedge clk) disable iff (!rst_n) credit_valid |-> 32'(credit_dst) < NUM_PORTS);
  a_ctrl_dst_range :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_valid |-> 32'(ctrl_dst) < NUM_PORTS);
  a_claim_leaves_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      claim_valid |-> credit_q[PORT_AW'(claim_dst)] > CREDIT_W'(kept_q[PORT_AW'(claim_dst)]));
  a_kept_is_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_take && keep |-> credit_q[PORT_AW'(ctrl_dst)] != '0);
  a_claim_has_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      claim_valid |-> credit_q[PORT_AW'(claim_dst)] != '0);
  a_spec_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      spec_push |-> !spec1_valid_q[PORT_AW'(plan_dst)] ||
      (spec_done_valid && (spec_done_dst == plan_dst)));
  a_spec_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      spec_done_valid |-> spec0_valid_q[PORT_AW'(spec_done_dst)]);
  a_planned_cells_have_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      plan_valid && !plan_spec |->
      (query_avail >= $signed(
      AVAIL_W'(plan_cells)
  )) && (plan_dst == query_dst));

endmodule
