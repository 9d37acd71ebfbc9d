// Control cells of the fabric rate exchange

module mzp_fabsched_xchg_cells #(
    parameter mzp_pkg::mzp_cfg_t CFG = mzp_pkg::MZP_CFG_DEFAULT,
    localparam int unsigned NUM_PORTS = CFG.num_fab_ports,
    localparam int unsigned NUM_CLASSES = mzp_fabsched_pkg::FAB_CLASSES,
    localparam int unsigned NUM_VOQ = NUM_PORTS * NUM_CLASSES,
    localparam int unsigned RATE_W = mzp_fabsched_pkg::FAB_RATE_W,
    localparam int unsigned BACKLOG_W = mzp_fabsched_pkg::FAB_BACKLOG_W,
    localparam int unsigned PERIOD_W = mzp_fabsched_pkg::FAB_PERIOD_W,
    localparam int unsigned SET_AGE_W = PERIOD_W,
    localparam int unsigned PORT_IDX_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1
) (
    input logic clk,
    input logic rst_n,

    // Period
    input logic                       run,
    input logic                       enable,
    input logic                       boundary,
    input logic [       PERIOD_W-1:0] period,
    input logic [mzp_pkg::PORT_W-1:0] port_id,

    // Control cells from reassembly
    input logic                            rx_valid,
    input logic [ mzp_pkg::CELL_HDR_W-1:0] rx_hdr,
    input logic [mzp_pkg::CELL_DATA_W-1:0] rx_data,

    // The cell taken in this cycle
    output logic                                       rx_use,
    output logic                      [PORT_IDX_W-1:0] rx_src,
    output mzp_fabsched_pkg::fab_cc_t                  rx_cc,

    // Held and released sets of the output side
    input logic [ PERIOD_W-1:0]               set_num,
    input logic                               set_valid,
    input logic                               set_oversub,
    input logic [SET_AGE_W-1:0]               set_age,
    input logic [NUM_PORTS-1:0]               set_counted,
    input logic [NUM_PORTS-1:0]               set_heard,
    input logic [NUM_PORTS-1:0][PERIOD_W-1:0] set_report,
    input logic [  NUM_VOQ-1:0][  RATE_W-1:0] set_rate,
    input logic [ PERIOD_W-1:0]               released_num,
    input logic                               released_valid,
    input logic [NUM_PORTS-1:0]               rates_valid_to,

    // Input side toward every output
    input logic [NUM_PORTS-1:0][PERIOD_W-1:0] echo_num,
    input logic [NUM_PORTS-1:0]               echo_ok,
    input logic [NUM_PORTS-1:0]               zero_held,

    // Reports of this port as an input
    input logic [NUM_VOQ-1:0][BACKLOG_W-1:0] own_backlog,
    input logic [NUM_VOQ-1:0][   RATE_W-1:0] own_reserved,

    // Control cells to output segmentation
    output logic                            ctrl_valid,
    input  logic                            ctrl_ready,
    output logic [ mzp_pkg::CELL_HDR_W-1:0] ctrl_hdr,
    output logic [mzp_pkg::CELL_DATA_W-1:0] ctrl_data,
    input  logic [           NUM_PORTS-1:0] dst_credit_ok,
    output logic                            sent_pulse,
    output logic                            lost_pulse
);

  import mzp_pkg::*;
  import mzp_fabsched_pkg::*;

  localparam int unsigned RX_DEPTH = 2;

  // Unpack and pack a payload
  function automatic fab_cc_t cc_unpack(logic [CELL_DATA_W-1:0] data);
    fab_cc_t cc;
    cc.period = data[CC_PERIOD+:PERIOD_W];
    cc.set = data[CC_SET+:PERIOD_W];
    cc.released = data[CC_RELEASED+:PERIOD_W];
    cc.echo = data[CC_ECHO+:PERIOD_W];
    cc.rates_valid = data[CC_RATES_VALID];
    cc.released_valid = data[CC_RELEASED_VALID];
    cc.echo_valid = data[CC_ECHO_VALID];
    cc.oversub = data[CC_OVERSUB];
    cc.zero = data[CC_ZERO];
    cc.report_valid = data[CC_REPORT_VALID];
    cc.report = data[CC_REPORT+:PERIOD_W];
    for (int k = 0; k < NUM_CLASSES; k++) begin
      cc.backlog[k] = data[CC_BACKLOG+k*BACKLOG_W+:BACKLOG_W];
      cc.reserved[k] = data[CC_RESERVED+k*RATE_W+:RATE_W];
      cc.rate[k] = data[CC_RATE+k*RATE_W+:RATE_W];
    end
    return cc;
  endfunction

  function automatic logic [CELL_DATA_W-1:0] cc_pack(fab_cc_t cc);
    logic [CELL_DATA_W-1:0] data;
    data = '0;
    data[CC_PERIOD+:PERIOD_W] = cc.period;
    data[CC_SET+:PERIOD_W] = cc.set;
    data[CC_RELEASED+:PERIOD_W] = cc.released;
    data[CC_ECHO+:PERIOD_W] = cc.echo;
    data[CC_RATES_VALID] = cc.rates_valid;
    data[CC_RELEASED_VALID] = cc.released_valid;
    data[CC_ECHO_VALID] = cc.echo_valid;
    data[CC_OVERSUB] = cc.oversub;
    data[CC_ZERO] = cc.zero;
    data[CC_REPORT_VALID] = cc.report_valid;
    data[CC_REPORT+:PERIOD_W] = cc.report;
    for (int k = 0; k < NUM_CLASSES; k++) begin
      data[CC_BACKLOG+k*BACKLOG_W+:BACKLOG_W] = cc.backlog[k];
      data[CC_RESERVED+k*RATE_W+:RATE_W] = cc.reserved[k];
      data[CC_RATE+k*RATE_W+:RATE_W] = cc.rate[k];
    end
    return data;
  endfunction

  // Received cells wait here while the boundary updates every table
  logic [RX_DEPTH-1:0][CELL_HDR_W+CELL_DATA_W-1:0] rx_fifo;
  logic [1:0] rx_count;
  logic rx_take;
  mzp_cell_hdr_t rx_head_hdr;

  // The data-cell fields are not used
  logic rx_unused;
  assign rx_unused = ^rx_head_hdr;

  assign rx_take = (rx_count != '0) && !boundary;
  assign rx_head_hdr = mzp_cell_hdr_t'(rx_fifo[0][CELL_HDR_W+CELL_DATA_W-1:CELL_DATA_W]);
  assign rx_cc = cc_unpack(rx_fifo[0][CELL_DATA_W-1:0]);
  assign rx_src = PORT_IDX_W'(rx_head_hdr.src);
  assign rx_use = rx_take && enable && (32'(rx_head_hdr.src) < NUM_PORTS) &&
      (rx_head_hdr.src != port_id);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_fifo  <= '0;
      rx_count <= '0;
    end else begin
      if (rx_take) begin
        rx_fifo[0] <= rx_fifo[1];
        if (rx_valid) begin
          if (rx_count == 2'd1) rx_fifo[0] <= {rx_hdr, rx_data};
          else rx_fifo[1] <= {rx_hdr, rx_data};
        end else begin
          rx_count <= rx_count - 1'b1;
        end
      end else if (rx_valid) begin
        rx_fifo[rx_count[0]] <= {rx_hdr, rx_data};
        rx_count <= rx_count + 1'b1;
      end
    end
  end

  // Transmit: one cell per period to every other port, each waiting for credit on its own
  logic [NUM_PORTS-1:0] pending;
  logic [NUM_PORTS-1:0] send_req;
  logic [PORT_IDX_W-1:0] send_ptr;
  logic send_pick_valid;
  logic [PORT_IDX_W-1:0] send_pick;
  logic load;
  fab_cc_t tx_cc;
  mzp_cell_hdr_t tx_hdr;

  assign send_req = pending & dst_credit_ok;

  mzp_rr_pick #(
      .N(NUM_PORTS)
  ) u_send_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (send_req),
      .mask      (send_req),
      .ptr       (send_ptr),
      .pick_valid(send_pick_valid),
      .pick      (send_pick)
  );

  assign load = run && enable && send_pick_valid && send_req[send_pick] &&
      (!ctrl_valid || ctrl_ready);

  // Build the cell for the picked destination
  always_comb begin
    tx_cc = '0;
    tx_cc.period = period;
    tx_cc.set = set_num;
    tx_cc.released = released_num;
    tx_cc.echo = echo_num[send_pick];
    tx_cc.rates_valid = rates_valid_to[send_pick] && set_valid;
    tx_cc.released_valid = released_valid;
    tx_cc.echo_valid = echo_ok[send_pick];
    tx_cc.oversub = set_oversub;
    tx_cc.zero = zero_held[send_pick];
    tx_cc.report_valid = tx_cc.rates_valid && !set_counted[send_pick] && set_heard[send_pick] &&
        (set_age < SET_AGE_W'(FAB_REPORT_PERIODS));
    tx_cc.report = set_report[send_pick];
    for (int k = 0; k < NUM_CLASSES; k++) begin
      tx_cc.backlog[k] = own_backlog[send_pick*NUM_CLASSES+k];
      tx_cc.reserved[k] = own_reserved[send_pick*NUM_CLASSES+k];
      tx_cc.rate[k] = set_rate[send_pick*NUM_CLASSES+k];
    end
    tx_hdr = '0;
    tx_hdr.ctype = CELL_CTRL;
    tx_hdr.dst = PORT_W'(send_pick);
    tx_hdr.src = port_id;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= '0;
      send_ptr <= '0;
      ctrl_valid <= 1'b0;
      ctrl_hdr <= '0;
      ctrl_data <= '0;
      lost_pulse <= 1'b0;
    end else begin
      lost_pulse <= 1'b0;
      if (ctrl_valid && ctrl_ready) ctrl_valid <= 1'b0;
      if (load) begin
        ctrl_valid <= 1'b1;
        ctrl_hdr   <= CELL_HDR_W'(tx_hdr);
        ctrl_data  <= cc_pack(tx_cc);
        send_ptr   <= (32'(send_pick) == NUM_PORTS - 1) ? '0 : send_pick + 1'b1;
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (load && PORT_IDX_W'(p) == send_pick) pending[p] <= 1'b0;
        if (boundary && PORT_W'(p) != port_id) begin
          pending[p] <= 1'b1;
          if (pending[p] && !(load && PORT_IDX_W'(p) == send_pick)) lost_pulse <= 1'b1;
        end
      end
      if (!enable) pending <= '0;
    end
  end

  assign sent_pulse = ctrl_valid && ctrl_ready;

  // Assertions
  a_ctrl_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_valid && !ctrl_ready |=> ctrl_valid && $stable(
      {ctrl_hdr, ctrl_data}
  ));
  a_rx_room :
  assert property (@(posedge clk) disable iff (!rst_n) rx_valid |-> rx_count < 2'(RX_DEPTH) || rx_take);
  a_no_report_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) rx_use |-> !boundary);
  a_no_self_cell :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_valid |-> ctrl_hdr[5:1] != port_id);

endmodule
