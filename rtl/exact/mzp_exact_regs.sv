// Exact match registers

module mzp_exact_regs (
    input  logic                  clk,
    input  logic                  rst_n,
    input  mzp_pkg::mzp_csr_req_t csr_req,
    output mzp_pkg::mzp_csr_rsp_t csr_rsp,

    // Events of this cycle
    input logic       lookup_done,
    input logic       lookup_hit,
    input logic       lookup_err,
    input logic       lookup_limit,
    input logic       count_dropped,
    input logic [4:0] lookups,
    input logic       init_done
);

  import mzp_pkg::*;

  localparam logic [11:0] REG_LOOKUPS = 12'h000;
  localparam logic [11:0] REG_HITS = 12'h004;
  localparam logic [11:0] REG_MISSES = 12'h008;
  localparam logic [11:0] REG_LIMITS = 12'h00C;
  localparam logic [11:0] REG_EXCEPTIONS = 12'h010;
  localparam logic [11:0] REG_COUNT_ERRORS = 12'h014;
  localparam logic [11:0] REG_STATUS = 12'h018;

  logic [31:0] lookup_count;
  logic [31:0] hit_count;
  logic [31:0] miss_count;
  logic [31:0] limit_count;
  logic [31:0] exception_count;
  logic [31:0] count_error_count;
  logic selected;
  logic decoded;
  logic [31:0] read_data;
  logic unused_wdata;

  // Count lookups by outcome
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_count      <= '0;
      hit_count         <= '0;
      miss_count        <= '0;
      limit_count       <= '0;
      exception_count   <= '0;
      count_error_count <= '0;
    end else begin
      if (lookup_done) lookup_count <= lookup_count + 1'b1;
      if (lookup_done && lookup_err) begin
        exception_count <= exception_count + 1'b1;
      end else if (lookup_done && lookup_hit) begin
        hit_count <= hit_count + 1'b1;
      end else if (lookup_done) begin
        miss_count <= miss_count + 1'b1;
      end
      if (lookup_done && lookup_limit) limit_count <= limit_count + 1'b1;
      if (count_dropped) count_error_count <= count_error_count + 1'b1;
    end
  end

  // Every register is read-only
  assign unused_wdata = ^csr_req.wdata;

  // Decode the register address
  assign selected = csr_req.valid && (csr_req.addr[15:12] == CSR_BLK_EXACT);

  always_comb begin
    decoded   = 1'b1;
    read_data = '0;
    case (csr_req.addr[11:0])
      REG_LOOKUPS: read_data = lookup_count;
      REG_HITS: read_data = hit_count;
      REG_MISSES: read_data = miss_count;
      REG_LIMITS: read_data = limit_count;
      REG_EXCEPTIONS: read_data = exception_count;
      REG_COUNT_ERRORS: read_data = count_error_count;
      REG_STATUS: read_data = {26'd0, lookups, init_done};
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
  a_limit_is_miss :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_done && lookup_limit |-> !lookup_hit && !lookup_err);
  a_lookups_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(lookups) <= 16);

endmodule
