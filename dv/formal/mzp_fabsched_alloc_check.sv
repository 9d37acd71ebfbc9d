// Rate allocator capacity check

module mzp_fabsched_alloc_check #(
    parameter int unsigned NUM_PORTS = 2,
    localparam mzp_pkg::mzp_cfg_t CFG = alloc_cfg(NUM_PORTS),
    localparam int unsigned NUM_CLASSES = 8,
    localparam int unsigned NUM_VOQ = NUM_PORTS * NUM_CLASSES,
    localparam int unsigned NUM_MUL = (NUM_PORTS > 16) ? 2 : 1,
    localparam int unsigned RATE_W = mzp_fabsched_pkg::FAB_RATE_W,
    localparam int unsigned BACKLOG_W = mzp_fabsched_pkg::FAB_BACKLOG_W,
    localparam int unsigned VOQ_IDX_W = $clog2(NUM_VOQ),
    localparam int unsigned PORT_IDX_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1,
    localparam int unsigned SUM_W = RATE_W + VOQ_IDX_W + 2
) (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic [RATE_W-1:0] capacity,
    input logic [NUM_VOQ-1:0][RATE_W-1:0] snap_reserved,
    input logic [NUM_VOQ-1:0][BACKLOG_W-1:0] snap_backlog,
    input logic [NUM_PORTS-1:0] snap_counted
);

  import mzp_pkg::*;

  function automatic mzp_cfg_t alloc_cfg(int unsigned ports);
    mzp_cfg_t cfg;
    cfg = MZP_CFG_DEFAULT;
    cfg.num_fab_ports = ports;
    return cfg;
  endfunction

  logic [NUM_MUL-1:0] rate_we;
  logic [NUM_MUL-1:0][VOQ_IDX_W-1:0] rate_voq;
  logic [NUM_MUL-1:0][RATE_W-1:0] rate;
  logic done;
  logic oversub;
  logic busy;
  logic backlog_rd_en;
  logic [PORT_IDX_W-1:0] backlog_rd_port;
  logic [PORT_IDX_W-1:0] read_port_q;
  logic [NUM_CLASSES-1:0][BACKLOG_W-1:0] backlog_word;

  logic started = 1'b0;
  logic [RATE_W-1:0] cap_q;
  logic [SUM_W-1:0] fixed;
  logic [SUM_W-1:0] fixed_q;
  logic [SUM_W-1:0] set_sum;
  logic [VOQ_IDX_W:0] written;
  logic released;
  logic ran;
  logic [NUM_VOQ-1:0][RATE_W-1:0] reserved_q;
  logic [NUM_VOQ-1:0][BACKLOG_W-1:0] backlog_q;
  logic [NUM_PORTS-1:0] counted_q;
  logic [SUM_W-1:0] limit;

  mzp_fabsched_alloc #(
      .CFG(CFG)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (start),
      .capacity       (capacity),
      .snap_reserved  (snap_reserved),
      .backlog_rd_en  (backlog_rd_en),
      .backlog_rd_port(backlog_rd_port),
      .backlog_word   (backlog_word),
      .snap_counted   (snap_counted),
      .rate_we        (rate_we),
      .rate_voq       (rate_voq),
      .rate           (rate),
      .done           (done),
      .oversub        (oversub),
      .busy           (busy)
  );

  // Answer each backlog read two cycles later from the snapshot, as the exchange's RAM and its
  // output register do
  always_ff @(posedge clk) begin
    read_port_q  <= backlog_rd_port;
    backlog_word <= snap_backlog[read_port_q*NUM_CLASSES+:NUM_CLASSES];
  end

  logic unused_read;
  assign unused_read = backlog_rd_en;

  // Sum the bases of the sources counted at base
  always_comb begin
    fixed = '0;
    for (int unsigned v = 0; v < NUM_VOQ; v++) begin
      if (snap_counted[v/NUM_CLASSES]) fixed += SUM_W'(snap_reserved[v]);
    end
  end

  // Add up the rates of the set from start to done
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_q <= '0;
      fixed_q <= '0;
      set_sum <= '0;
      written <= '0;
      released <= 1'b0;
      ran <= 1'b0;
    end else begin
      released <= done;
      if (start) begin
        cap_q <= capacity;
        fixed_q <= fixed;
        set_sum <= '0;
        written <= '0;
        ran <= 1'b1;
      end else begin
        for (int unsigned l = 0; l < NUM_MUL; l++) begin
          if (rate_we[l]) begin
            set_sum <= set_sum + SUM_W'(rate[l]);
            written <= written + 1'b1;
          end
        end
      end
    end
  end

  // The set may pass the capacity only by the bases counted as they are
  assign limit = (fixed_q > SUM_W'(cap_q)) ? fixed_q : SUM_W'(cap_q);

  always_ff @(posedge clk) begin
    started <= 1'b1;
    reserved_q <= snap_reserved;
    backlog_q <= snap_backlog;
    counted_q <= snap_counted;
  end

  // Environment: one pass, started when idle, on snapshots that hold during the pass
`ifdef FORMAL
  always_comb begin
    if (!started) assume (!rst_n);
    assume (!start || (!busy && !ran));
    if (started && busy) begin
      assume (snap_reserved == reserved_q);
      assume (snap_backlog == backlog_q);
      assume (snap_counted == counted_q);
    end
  end
`endif

  // Properties, in the one-expression form the proof tools take
  p_set_fits :
  assert property (@(posedge clk) !(started && rst_n && released) || (set_sum <= limit));
  p_set_complete :
  assert property (@(posedge clk) !(started && rst_n && released) || (32'(written) == NUM_VOQ));

  // The same properties as implications, for the simulator
`ifndef FORMAL
  a_set_fits :
  assert property (@(posedge clk) disable iff (!rst_n) released |-> set_sum <= limit);
  a_set_complete :
  assert property (@(posedge clk) disable iff (!rst_n) released |-> 32'(written) == NUM_VOQ);
`endif

endmodule
