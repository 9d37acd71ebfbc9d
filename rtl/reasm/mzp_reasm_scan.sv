// Time-out scan of every context

module mzp_reasm_scan #(
    parameter int unsigned NUM_LINE = 256,
    parameter int unsigned NUM_FAB = 128,
    parameter int unsigned RAM_ID_LINE = 1,
    parameter int unsigned RAM_ID_FAB = 3,
    localparam int unsigned LINE_AW = (NUM_LINE > 1) ? $clog2(NUM_LINE) : 1,
    localparam int unsigned FAB_AW = (NUM_FAB > 1) ? $clog2(NUM_FAB) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic run,
    input logic [mzp_pkg::TS_W-1:0] now,
    input logic [mzp_pkg::TS_W-1:0] timeout,

    // Activity of the line and fabric contexts
    input logic                                           line_shadow_wr,
    input logic                             [LINE_AW-1:0] line_shadow_ctx,
    input mzp_reasm_pkg::mzp_reasm_shadow_t               line_shadow,
    input logic                                           fab_shadow_wr,
    input logic                             [ FAB_AW-1:0] fab_shadow_ctx,
    input mzp_reasm_pkg::mzp_reasm_shadow_t               fab_shadow,

    // Activity of the processor gearbox
    input mzp_reasm_pkg::mzp_reasm_shadow_t proc_shadow,

    // Time-out checks, one pending per path
    output logic                     line_tmo_valid,
    output logic [      LINE_AW-1:0] line_tmo_ctx,
    input  logic                     line_tmo_done,
    output logic                     fab_tmo_valid,
    output logic [       FAB_AW-1:0] fab_tmo_ctx,
    input  logic                     fab_tmo_done,
    output logic                     proc_tmo,
    output logic [mzp_pkg::TS_W-1:0] proc_tmo_seen,

    input  mzp_pkg::mzp_ram_ctl_t ram_ctl,
    output mzp_pkg::mzp_ram_err_t ram_err  [2],
    output logic                  init_done
);

  import mzp_pkg::*;
  import mzp_reasm_pkg::*;

  localparam int unsigned NUM_ALL = NUM_LINE + NUM_FAB + 1;
  localparam int unsigned IDX_W = $clog2(NUM_ALL);
  localparam int unsigned SHADOW_W = $bits(mzp_reasm_shadow_t);

  typedef enum logic [1:0] {
    OWNER_LINE,
    OWNER_FAB,
    OWNER_PROC
  } owner_e;

  logic [IDX_W-1:0] index;
  owner_e owner;
  logic line_rd;
  logic fab_rd;
  logic [LINE_AW-1:0] line_rd_ctx;
  logic [FAB_AW-1:0] fab_rd_ctx;

  logic [1:0] look_valid;
  owner_e look_owner[2];
  logic [LINE_AW-1:0] look_line_ctx[2];
  logic [FAB_AW-1:0] look_fab_ctx[2];
  mzp_reasm_shadow_t look_proc[2];

  logic line_rvalid;
  mzp_reasm_shadow_t line_rdata;
  logic line_uncorr;
  logic unused_line_corr;
  logic line_init_done;
  logic fab_rvalid;
  mzp_reasm_shadow_t fab_rdata;
  logic fab_uncorr;
  logic unused_fab_corr;
  logic fab_init_done;

  mzp_reasm_shadow_t seen;
  logic seen_uncorr;
  logic expired;

  logic line_wr_q;
  logic [LINE_AW-1:0] line_wr_ctx_q;
  mzp_reasm_shadow_t line_wr_q_data;
  logic fab_wr_q;
  logic [FAB_AW-1:0] fab_wr_ctx_q;
  mzp_reasm_shadow_t fab_wr_q_data;

  // Register the activity of the paths
  // The context stage decides the activity late in its cycle, so the shadow word is written a
  // cycle later. A scan that reads the old word meanwhile only raises a time-out check, which
  // the state word then decides, or misses the context until its next turn.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_wr_q <= 1'b0;
      line_wr_ctx_q <= '0;
      line_wr_q_data <= '0;
      fab_wr_q <= 1'b0;
      fab_wr_ctx_q <= '0;
      fab_wr_q_data <= '0;
    end else begin
      line_wr_q <= line_shadow_wr;
      line_wr_ctx_q <= line_shadow_ctx;
      line_wr_q_data <= line_shadow;
      fab_wr_q <= fab_shadow_wr;
      fab_wr_ctx_q <= fab_shadow_ctx;
      fab_wr_q_data <= fab_shadow;
    end
  end

  // Walk the line contexts, the fabric contexts and the processor in turn
  always_comb begin
    if (32'(index) < NUM_LINE) owner = OWNER_LINE;
    else if (32'(index) < NUM_LINE + NUM_FAB) owner = OWNER_FAB;
    else owner = OWNER_PROC;
  end

  assign line_rd = run && (owner == OWNER_LINE);
  assign fab_rd = run && (owner == OWNER_FAB);
  assign line_rd_ctx = LINE_AW'(index);
  assign fab_rd_ctx = FAB_AW'(32'(index) - NUM_LINE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index <= '0;
      look_valid <= '0;
      look_owner <= '{default: OWNER_LINE};
      look_line_ctx <= '{default: '0};
      look_fab_ctx <= '{default: '0};
      look_proc <= '{default: '0};
    end else begin
      if (run) index <= (32'(index) == NUM_ALL - 1) ? '0 : index + 1'b1;
      look_valid <= {look_valid[0], run};
      look_owner[0] <= owner;
      look_owner[1] <= look_owner[0];
      look_line_ctx[0] <= line_rd_ctx;
      look_line_ctx[1] <= look_line_ctx[0];
      look_fab_ctx[0] <= fab_rd_ctx;
      look_fab_ctx[1] <= look_fab_ctx[0];
      look_proc[0] <= proc_shadow;
      look_proc[1] <= look_proc[0];
    end
  end

  // Shadow words, read two cycles ahead of the check
  mzp_ram_tp #(
      .DATA_W  (SHADOW_W),
      .DEPTH   (NUM_LINE),
      .RAM_ID  (RAM_ID_LINE),
      .READ_REG(1'b1),
      .MACRO   (1'b1)
  ) u_line (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_en      (line_wr_q),
      .wr_addr    (line_wr_ctx_q),
      .wr_data    (line_wr_q_data),
      .rd_en      (line_rd),
      .rd_addr    (line_rd_ctx),
      .rvalid     (line_rvalid),
      .rdata      (line_rdata),
      .rerr_corr  (unused_line_corr),
      .rerr_uncorr(line_uncorr),
      .ctl        (ram_ctl),
      .err        (ram_err[0]),
      .init_done  (line_init_done)
  );

  mzp_ram_tp #(
      .DATA_W  (SHADOW_W),
      .DEPTH   (NUM_FAB),
      .RAM_ID  (RAM_ID_FAB),
      .READ_REG(1'b1),
      .MACRO   (1'b1)
  ) u_fab (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_en      (fab_wr_q),
      .wr_addr    (fab_wr_ctx_q),
      .wr_data    (fab_wr_q_data),
      .rd_en      (fab_rd),
      .rd_addr    (fab_rd_ctx),
      .rvalid     (fab_rvalid),
      .rdata      (fab_rdata),
      .rerr_corr  (unused_fab_corr),
      .rerr_uncorr(fab_uncorr),
      .ctl        (ram_ctl),
      .err        (ram_err[1]),
      .init_done  (fab_init_done)
  );

  assign init_done = line_init_done && fab_init_done;

  // Check the visited context against the time-out
  // An unreadable shadow word sends its context to the check of its path, which decides from
  // the state word, so a stalled context is never missed.
  always_comb begin
    seen = look_proc[1];
    seen_uncorr = 1'b0;
    if (look_owner[1] == OWNER_LINE) begin
      seen = line_rdata;
      seen_uncorr = line_uncorr;
    end else if (look_owner[1] == OWNER_FAB) begin
      seen = fab_rdata;
      seen_uncorr = fab_uncorr;
    end
  end

  assign expired = look_valid[1] && (seen_uncorr ||
      (seen.active && ((now - seen.last_seen) >= timeout)));

  // Hold one check per path until the path has made it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_tmo_valid <= 1'b0;
      line_tmo_ctx <= '0;
      fab_tmo_valid <= 1'b0;
      fab_tmo_ctx <= '0;
      proc_tmo <= 1'b0;
      proc_tmo_seen <= '0;
    end else begin
      if (line_tmo_done) begin
        line_tmo_valid <= 1'b0;
      end else if (!line_tmo_valid && expired && (look_owner[1] == OWNER_LINE)) begin
        line_tmo_valid <= 1'b1;
        line_tmo_ctx   <= look_line_ctx[1];
      end
      if (fab_tmo_done) begin
        fab_tmo_valid <= 1'b0;
      end else if (!fab_tmo_valid && expired && (look_owner[1] == OWNER_FAB)) begin
        fab_tmo_valid <= 1'b1;
        fab_tmo_ctx   <= look_fab_ctx[1];
      end
      proc_tmo <= expired && (look_owner[1] == OWNER_PROC);
      proc_tmo_seen <= look_proc[1].last_seen;
    end
  end

  // Assertions
  a_line_read_back :
  assert property (@(posedge clk) disable iff (!rst_n)
      look_valid[1] && (look_owner[1] == OWNER_LINE) |-> line_rvalid);
  a_fab_read_back :
  assert property (@(posedge clk) disable iff (!rst_n)
      look_valid[1] && (look_owner[1] == OWNER_FAB) |-> fab_rvalid);
  a_line_done_pending :
  assert property (@(posedge clk) disable iff (!rst_n) line_tmo_done |-> line_tmo_valid);
  a_fab_done_pending :
  assert property (@(posedge clk) disable iff (!rst_n) fab_tmo_done |-> fab_tmo_valid);
  a_index_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(index) < NUM_ALL);

endmodule
