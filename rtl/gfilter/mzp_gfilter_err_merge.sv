// Error report merge for one RAM identifier

module mzp_gfilter_err_merge #(
    parameter  int unsigned SOURCES  = 4,
    localparam int unsigned SOURCE_W = (SOURCES > 1) ? $clog2(SOURCES) : 1
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  mzp_pkg::mzp_ram_err_t in_err [SOURCES],
    output mzp_pkg::mzp_ram_err_t out_err
);

  import mzp_pkg::*;

  // Reports of one memory that wait behind its held report, per kind
  localparam int unsigned WAIT_W = 16;

  typedef logic [WAIT_W-1:0] wait_t;

  mzp_ram_err_t held[SOURCES];
  logic [SOURCES-1:0] pending;
  logic [SOURCES-1:0] after_last;
  logic [SOURCE_W-1:0] last;
  logic [SOURCE_W-1:0] pick;
  logic pick_valid;

  // Serve held reports round robin, starting after the last one served
  always_comb begin
    for (int s = 0; s < SOURCES; s++) begin
      pending[s] = held[s].valid;
      after_last[s] = (s > int'(last));
    end
  end

  always_comb begin
    pick_valid = |pending;
    pick = '0;
    for (int s = SOURCES - 1; s >= 0; s--) begin
      if (pending[s]) pick = SOURCE_W'(s);
    end
    for (int s = SOURCES - 1; s >= 0; s--) begin
      if (pending[s] && after_last[s]) pick = SOURCE_W'(s);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last    <= '0;
      out_err <= '0;
    end else begin
      out_err <= '0;
      if (pick_valid) begin
        out_err <= held[pick];
        last <= pick;
      end
    end
  end

  // Hold each memory's oldest report and count the later ones by kind, so that every report is
  // passed on. A held report that was passed on is replaced by a waiting one, which carries the
  // newest address of that memory.
  for (genvar s = 0; s < SOURCES; s++) begin : g_source
    mzp_ram_err_t held_q;
    wait_t corr_wait;
    wait_t uncorr_wait;
    logic [RAM_ERR_ADDR_W-1:0] newest_addr;
    logic served;
    logic refill;
    logic refill_uncorr;
    logic queue_new;

    assign served = pick_valid && (pick == SOURCE_W'(s));
    assign refill = served && ((corr_wait != '0) || (uncorr_wait != '0));
    assign refill_uncorr = uncorr_wait != '0;
    assign queue_new = in_err[s].valid && held_q.valid && !(served && !refill);
    assign held[s] = held_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_q <= '0;
        corr_wait <= '0;
        uncorr_wait <= '0;
        newest_addr <= '0;
      end else begin
        // Replace the held report once it is passed on, or take a new one into an empty hold
        if (refill) begin
          held_q.uncorr <= refill_uncorr;
          held_q.addr   <= 24'(newest_addr);
        end else if (served || !held_q.valid) begin
          held_q <= in_err[s];
        end

        // Count the waiting reports, stopping at the largest count
        if (refill && !refill_uncorr) begin
          corr_wait <= corr_wait - 1'b1 + wait_t'(queue_new && !in_err[s].uncorr);
        end else if (queue_new && !in_err[s].uncorr && corr_wait != '1) begin
          corr_wait <= corr_wait + 1'b1;
        end
        if (refill && refill_uncorr) begin
          uncorr_wait <= uncorr_wait - 1'b1 + wait_t'(queue_new && in_err[s].uncorr);
        end else if (queue_new && in_err[s].uncorr && uncorr_wait != '1) begin
          uncorr_wait <= uncorr_wait + 1'b1;
        end
        if (in_err[s].valid) newest_addr <= in_err[s].addr[RAM_ERR_ADDR_W-1:0];
      end
    end

    // Assertions
    a_corr_room :
    assert property (@(posedge clk) disable iff (!rst_n)
        queue_new && !in_err[s].uncorr |-> corr_wait != '1);
    a_uncorr_room :
    assert property (@(posedge clk) disable iff (!rst_n)
        queue_new && in_err[s].uncorr |-> uncorr_wait != '1);
    a_wait_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        (corr_wait != '0) || (uncorr_wait != '0) |-> held_q.valid);
  end

  // Assertions
  a_out_from_held :
  assert property (@(posedge clk) disable iff (!rst_n) out_err.valid |-> $past(pick_valid));

endmodule
