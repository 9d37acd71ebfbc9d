// General filter registers

module mzp_gfilter_regs #(
    parameter int unsigned NUM_RULES = 256,
    parameter int unsigned OUTSTANDING_W = 7
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  mzp_pkg::mzp_csr_req_t csr_req,
    output mzp_pkg::mzp_csr_rsp_t csr_rsp,

    // Events of this cycle
    input logic lookup_done,
    input logic lookup_excl_hit,
    input logic lookup_mon_hit,
    input logic lookup_err,

    // State
    input logic                     active_bank,
    input logic                     init_done,
    input logic [OUTSTANDING_W-1:0] outstanding
);

  import mzp_pkg::*;

  localparam logic [11:0] REG_LOOKUPS = 12'h000;
  localparam logic [11:0] REG_EXCL_HITS = 12'h004;
  localparam logic [11:0] REG_MON_HITS = 12'h008;
  localparam logic [11:0] REG_ERRORS = 12'h00C;
  localparam logic [11:0] REG_BANK = 12'h010;
  localparam logic [11:0] REG_STATUS = 12'h014;
  localparam logic [11:0] REG_RULES = 12'h018;

  logic [31:0] lookups;
  logic [31:0] excl_hits;
  logic [31:0] mon_hits;
  logic [31:0] errors;
  logic selected;
  logic decoded;
  logic [31:0] read_data;
  logic unused_wdata;

  // Count answered lookups by outcome
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookups   <= '0;
      excl_hits <= '0;
      mon_hits  <= '0;
      errors    <= '0;
    end else begin
      if (lookup_done) lookups <= lookups + 1'b1;
      if (lookup_done && lookup_excl_hit) excl_hits <= excl_hits + 1'b1;
      if (lookup_done && lookup_mon_hit) mon_hits <= mon_hits + 1'b1;
      if (lookup_done && lookup_err) errors <= errors + 1'b1;
    end
  end

  // Every register is read-only
  assign unused_wdata = ^csr_req.wdata;

  // Decode the register address
  assign selected = csr_req.valid && (csr_req.addr[15:12] == CSR_BLK_GFILTER);

  always_comb begin
    decoded   = 1'b1;
    read_data = '0;
    case (csr_req.addr[11:0])
      REG_LOOKUPS: read_data = lookups;
      REG_EXCL_HITS: read_data = excl_hits;
      REG_MON_HITS: read_data = mon_hits;
      REG_ERRORS: read_data = errors;
      REG_BANK: read_data = 32'(active_bank);
      REG_STATUS: read_data = 32'({outstanding, init_done});
      REG_RULES: read_data = 32'(NUM_RULES);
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
  a_hits_need_lookup :
  assert property (@(posedge clk) disable iff (!rst_n)
      (lookup_excl_hit || lookup_mon_hit) && lookup_done |-> !lookup_err);

endmodule
