// Rate allocator capacity check

module mzp_fabsched_alloc_check #(
    parameter int unsigned NUM_PORTS = 2,
    parameter bit FORMULA = 1'b1,
    localparam mzp_pkg::mzp_cfg_t CFG = alloc_cfg(NUM_PORTS),
    localparam int unsigned NUM_CLASSES = 8,
    localparam int unsigned NUM_VOQ = NUM_PORTS * NUM_CLASSES,
    localparam int unsigned NUM_MUL = (NUM_PORTS > 16) ? 2 : 1,
    localparam int unsigned RATE_W = mzp_fabsched_pkg::FAB_RATE_W,
    localparam int unsigned BACKLOG_W = mzp_fabsched_pkg::FAB_BACKLOG_W,
    localparam int unsigned VOQ_IDX_W = $clog2(NUM_VOQ),
    localparam int unsigned PORT_IDX_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1,
    localparam int unsigned SUM_W = RATE_W + VOQ_IDX_W + 2,
    localparam int unsigned BSUM_W = BACKLOG_W + VOQ_IDX_W + 1,
    localparam int unsigned WIDE_W = RATE_W + ((BSUM_W > SUM_W) ? BSUM_W : SUM_W)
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
  logic [SUM_W-1:0] shared_reserved;
  logic [BSUM_W-1:0] all_backlog;
  logic [SUM_W-1:0] set_sum;
  logic [VOQ_IDX_W:0] written;
  logic released;
  logic ran;
  logic [NUM_VOQ-1:0][RATE_W-1:0] reserved_q;
  logic [NUM_VOQ-1:0][BACKLOG_W-1:0] backlog_q;
  logic [NUM_PORTS-1:0] counted_q;
  logic [SUM_W-1:0] limit;

  // Pass terms of the specification's formulas
  logic [SUM_W-1:0] sum_reserved;
  logic [BSUM_W-1:0] sum_backlog;
  logic [SUM_W-1:0] cap_left;
  logic [SUM_W-1:0] excess;
  logic scale_down;
  logic exact_case;

  // Written so far: counted bases, other reservations and other backlogs
  logic [SUM_W-1:0] part_fixed;
  logic [SUM_W-1:0] part_reserved;
  logic [BSUM_W-1:0] part_backlog;
  logic [SUM_W-1:0] part_bound;
  logic [NUM_MUL-1:0] rate_ok;
  logic [SUM_W-1:0] fixed_next;
  logic [SUM_W-1:0] reserved_next;
  logic [BSUM_W-1:0] backlog_next;
  logic [SUM_W-1:0] sum_next;
  logic [VOQ_IDX_W:0] written_next;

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

  // Sum the counted bases, the other reservations and every backlog of the snapshot
  always_comb begin
    fixed = '0;
    shared_reserved = '0;
    all_backlog = '0;
    for (int unsigned v = 0; v < NUM_VOQ; v++) begin
      if (snap_counted[v/NUM_CLASSES]) fixed += SUM_W'(snap_reserved[v]);
      else shared_reserved += SUM_W'(snap_reserved[v]);
      all_backlog += BSUM_W'(snap_backlog[v]);
    end
  end

  // Compare each written rate with the formula of its case
  function automatic logic [RATE_W-1:0] expected_rate(logic [VOQ_IDX_W-1:0] voq);
    logic [WIDE_W-1:0] share;
    if (snap_counted[32'(voq)/NUM_CLASSES]) return snap_reserved[voq];
    if (scale_down) begin
      share = (WIDE_W'(snap_reserved[voq]) * WIDE_W'(cap_left)) / WIDE_W'(sum_reserved);
      return RATE_W'(share);
    end
    if (sum_backlog == '0) return snap_reserved[voq];
    share = (WIDE_W'(excess) * WIDE_W'(snap_backlog[voq])) / WIDE_W'(sum_backlog);
    return snap_reserved[voq] + RATE_W'(share);
  endfunction

  always_comb begin
    for (int unsigned l = 0; l < NUM_MUL; l++) begin
      rate_ok[l] = !rate_we[l] || (rate[l] == expected_rate(rate_voq[l]));
    end
  end

  // Bound the running sum by the formula applied to the partial sums, one step per rate
  always_comb begin
    if (scale_down) begin
      part_bound = part_fixed +
          SUM_W'((WIDE_W'(part_reserved) * WIDE_W'(cap_left)) / WIDE_W'(sum_reserved));
    end else if (sum_backlog == '0) begin
      part_bound = part_fixed + part_reserved;
    end else begin
      part_bound = part_fixed + part_reserved +
          SUM_W'((WIDE_W'(excess) * WIDE_W'(part_backlog)) / WIDE_W'(sum_backlog));
    end
  end

  // Add up the rates written in this cycle
  always_comb begin
    fixed_next = part_fixed;
    reserved_next = part_reserved;
    backlog_next = part_backlog;
    sum_next = set_sum;
    written_next = written;
    for (int unsigned l = 0; l < NUM_MUL; l++) begin
      if (rate_we[l]) begin
        if (snap_counted[32'(rate_voq[l])/NUM_CLASSES]) begin
          fixed_next += SUM_W'(snap_reserved[rate_voq[l]]);
        end else begin
          reserved_next += SUM_W'(snap_reserved[rate_voq[l]]);
          backlog_next += BSUM_W'(snap_backlog[rate_voq[l]]);
        end
        sum_next += SUM_W'(rate[l]);
        written_next += 1'b1;
      end
    end
  end

  // Hold the pass terms and the sums of the set from start to done
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_q <= '0;
      fixed_q <= '0;
      sum_reserved <= '0;
      sum_backlog <= '0;
      cap_left <= '0;
      set_sum <= '0;
      part_fixed <= '0;
      part_reserved <= '0;
      part_backlog <= '0;
      written <= '0;
      released <= 1'b0;
      ran <= 1'b0;
    end else begin
      released <= done;
      if (start) begin
        cap_q <= capacity;
        fixed_q <= fixed;
        sum_reserved <= shared_reserved;
        sum_backlog <= all_backlog;
        cap_left <= (fixed >= SUM_W'(capacity)) ? '0 : SUM_W'(capacity) - fixed;
        set_sum <= '0;
        part_fixed <= '0;
        part_reserved <= '0;
        part_backlog <= '0;
        written <= '0;
        ran <= 1'b1;
      end else begin
        part_fixed <= fixed_next;
        part_reserved <= reserved_next;
        part_backlog <= backlog_next;
        set_sum <= sum_next;
        written <= written_next;
      end
    end
  end

  assign scale_down = sum_reserved > cap_left;
  assign excess = cap_left - sum_reserved;
  // The specification promises the exact floor only when scaling down or below 2^24 of backlog
  assign exact_case = scale_down || (32'(sum_backlog) < 32'h0100_0000);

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
  p_rate_exact :
  assert property (@(posedge clk) !(FORMULA && started && rst_n && ran && exact_case) ||
      (&rate_ok));
  p_running_sum :
  assert property (@(posedge clk) !(FORMULA && started && rst_n && ran && exact_case) ||
      (set_sum <= part_bound));
  p_set_fits :
  assert property (@(posedge clk) !(started && rst_n && released) || (set_sum <= limit));
  p_set_complete :
  assert property (@(posedge clk) !(started && rst_n && released) || (32'(written) == NUM_VOQ));

  // The same properties as implications, for the simulator
`ifndef FORMAL
  a_rate_exact :
  assert property (@(posedge clk) disable iff (!rst_n) ran && exact_case |-> &rate_ok);
  a_running_sum :
  assert property (@(posedge clk) disable iff (!rst_n) ran && exact_case |-> set_sum <= part_bound);
  a_set_fits :
  assert property (@(posedge clk) disable iff (!rst_n) released |-> set_sum <= limit);
  a_set_complete :
  assert property (@(posedge clk) disable iff (!rst_n) released |-> 32'(written) == NUM_VOQ);
`endif

endmodule
