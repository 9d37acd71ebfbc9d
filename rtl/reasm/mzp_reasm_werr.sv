// Write-error flags of open packets

module mzp_reasm_werr #(
    parameter int unsigned PATH = 0,
    parameter int unsigned NUM_CTX = 256,
    localparam int unsigned AW = (NUM_CTX > 1) ? $clog2(NUM_CTX) : 1
) (
    input logic clk,
    input logic rst_n,

    // Failed writes, by packet
    input logic                          [1:0] err_valid,
    input mzp_reasm_pkg::mzp_reasm_tag_t       err_tag  [2],

    // Packet of the context stage, and the packet its context goes on with
    input  logic                            check_valid,
    input  logic [                  AW-1:0] check_ctx,
    input  logic [mzp_reasm_pkg::GEN_W-1:0] check_gen,
    input  logic [mzp_reasm_pkg::GEN_W-1:0] next_gen,
    output logic                            hit
);

  import mzp_reasm_pkg::*;

  logic [NUM_CTX-1:0] flag;
  logic [GEN_W-1:0] flag_gen[NUM_CTX];
  mzp_reasm_tag_t check_tag;

  // A failed write of this packet, flagged earlier or answered now
  assign check_tag = '{path: PATH_W'(PATH), ctx: CTX_W'(check_ctx), gen: check_gen};
  assign hit = (flag[check_ctx] && (flag_gen[check_ctx] == check_gen)) ||
      (err_valid[0] && (err_tag[0] == check_tag)) || (err_valid[1] && (err_tag[1] == check_tag));

  // Keep the newest generation per context
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flag <= '0;
      for (int i = 0; i < NUM_CTX; i++) flag_gen[i] <= '0;
    end else begin
      // Forget flags of older packets of a context that moves on
      if (check_valid && flag[check_ctx] && (flag_gen[check_ctx] != next_gen)) begin
        flag[check_ctx] <= 1'b0;
      end
      for (int c = 0; c < 2; c++) begin
        if (err_valid[c] && (32'(err_tag[c].path) == PATH) && (32'(err_tag[c].ctx) < NUM_CTX)) begin
          logic [GEN_W-1:0] diff;
          diff = err_tag[c].gen - flag_gen[AW'(err_tag[c].ctx)];
          if (!flag[AW'(err_tag[c].ctx)] || (diff != '0 && !diff[GEN_W-1])) begin
            flag[AW'(err_tag[c].ctx)] <= 1'b1;
            flag_gen[AW'(err_tag[c].ctx)] <= err_tag[c].gen;
          end
        end
      end
    end
  end

  // Assertions
  a_check_range :
  assert property (@(posedge clk) disable iff (!rst_n) check_valid |-> 32'(check_ctx) < NUM_CTX);

endmodule
