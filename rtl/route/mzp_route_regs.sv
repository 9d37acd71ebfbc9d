// Route lookup registers

module mzp_route_regs #(
    parameter int unsigned WALKS = 24
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  mzp_pkg::mzp_csr_req_t csr_req,
    output mzp_pkg::mzp_csr_rsp_t csr_rsp,

    // Events of this cycle
    input logic       lookup_done,
    input logic       lookup_hit,
    input logic       lookup_err,
    input logic [3:0] corrections,
    input logic [4:0] walks,
    input logic       init_done
);

  import mzp_pkg::*;

  localparam logic [11:0] REG_LOOKUPS = 12'h000;
  localparam logic [11:0] REG_HITS = 12'h004;
  localparam logic [11:0] REG_MISSES = 12'h008;
  localparam logic [11:0] REG_EXCEPTIONS = 12'h00C;
  localparam logic [11:0] REG_CORRECTED = 12'h010;
  localparam logic [11:0] REG_STATUS = 12'h014;

  logic [31:0] lookups;
  logic [31:0] hits;
  logic [31:0] misses;
  logic [31:0] exceptions;
  logic [31:0] corrected;
  logic selected;
  logic [31:0] read_data;
  logic decoded;
  logic unused_wdata;

  // Count lookups by outcome
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookups    <= '0;
      hits       <= '0;
      misses     <= '0;
      exceptions <= '0;
      corrected  <= '0;
    end else begin
      if (lookup_done) lookups <= lookups + 1'b1;
      if (lookup_done && lookup_err) begin
        exceptions <= exceptions + 1'b1;
      end else if (lookup_done && lookup_hit) begin
        hits <= hits + 1'b1;
      end else if (lookup_done) begin
        misses <= misses + 1'b1;
      end
      corrected <= corrected + 32'(corrections);
    end
  end

  // Every register is read-only
  assign unused_wdata = ^csr_req.wdata;

  // Decode the register address
  assign selected = csr_req.valid && (csr_req.addr[15:12] == CSR_BLK_ROUTE);

  always_comb begin
    decoded   = 1'b1;
    read_data = '0;
    case (csr_req.addr[11:0])
      REG_LOOKUPS: read_data = lookups;
      REG_HITS: read_data = hits;
      REG_MISSES: read_data = misses;
      REG_EXCEPTIONS: read_data = exceptions;
      REG_CORRECTED: read_data = corrected;
      REG_STATUS: read_data = {26'd0, walks, init_done};
      default: decoded = 1'b0;
    endcase
  end

  // Answer one cycle later
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_rsp <= '0;
    end else begin
      csr_rsp.ack   <= selected;
      csr_rsp.err   <= selected && !decoded;
      csr_rsp.rdata <= (selected && !csr_req.we) ? read_data : '0;
    end
  end

  // Assertions
  a_ack_follows :
  assert property (@(posedge clk) disable iff (!rst_n) selected |=> csr_rsp.ack);
  a_no_stray_ack :
  assert property (@(posedge clk) disable iff (!rst_n) !selected |=> !csr_rsp.ack);
  a_walks_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(walks) <= WALKS);

endmodule
