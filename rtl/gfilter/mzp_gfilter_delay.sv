// Fixed delay line

module mzp_gfilter_delay #(
    parameter int unsigned WIDTH = 1,
    parameter int unsigned DELAY = 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] in_data,
    output logic [WIDTH-1:0] out_data
);

  generate
    if (DELAY == 0) begin : g_wire
      logic unused_clock;

      assign unused_clock = clk ^ rst_n;
      assign out_data = in_data;
    end else begin : g_shift
      logic [DELAY-1:0][WIDTH-1:0] stage_q;

      // Shift by one stage per cycle
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          stage_q <= '0;
        end else begin
          stage_q[0] <= in_data;
          for (int unsigned s = 1; s < DELAY; s++) stage_q[s] <= stage_q[s-1];
        end
      end

      assign out_data = stage_q[DELAY-1];

      // Assertions
      a_first_stage :
      assert property (@(posedge clk) disable iff (!rst_n) $past(
          rst_n
      ) |-> stage_q[0] == $past(
          in_data
      ));
    end
  endgenerate

endmodule
