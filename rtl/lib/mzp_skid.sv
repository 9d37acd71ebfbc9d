// Two-entry skid buffer

module mzp_skid #(
    parameter type T = logic [7:0]
) (
    input  logic clk,
    input  logic rst_n,
    input  logic in_valid,
    output logic in_ready,
    input  T     in_data,
    output logic out_valid,
    input  logic out_ready,
    output T     out_data
);

  T main_data;
  T skid_data;
  logic main_valid;
  logic skid_valid;

  assign out_valid = main_valid;
  assign out_data  = main_data;
  assign in_ready  = !skid_valid;

  // Fill the output register first and park the overflow in the skid register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_valid <= 1'b0;
      skid_valid <= 1'b0;
    end else begin
      if (!main_valid || out_ready) begin
        main_valid <= skid_valid || in_valid;
        skid_valid <= 1'b0;
      end else if (in_valid && !skid_valid) begin
        skid_valid <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!main_valid || out_ready) begin
      main_data <= skid_valid ? skid_data : in_data;
    end
    if (in_valid && in_ready && main_valid && !out_ready) skid_data <= in_data;
  end

  // Assertions
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));
  a_in_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && !in_ready |=> in_valid && $stable(
      in_data
  ));
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({in_valid, out_ready}));

endmodule
