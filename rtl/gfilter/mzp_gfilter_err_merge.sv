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

  // Hold each memory's report until it is passed on. A memory that reports again before that
  // replaces its held report, so only the newest report of each memory waits.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held    <= '{default: '0};
      last    <= '0;
      out_err <= '0;
    end else begin
      out_err <= '0;
      if (pick_valid) begin
        out_err <= held[pick];
        held[pick].valid <= 1'b0;
        last <= pick;
      end
      for (int s = 0; s < SOURCES; s++) begin
        if (in_err[s].valid) held[s] <= in_err[s];
      end
    end
  end

  // Assertions
  a_out_from_held :
  assert property (@(posedge clk) disable iff (!rst_n) out_err.valid |-> $past(pick_valid));

endmodule
