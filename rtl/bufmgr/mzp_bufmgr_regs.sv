// Buffer manager registers

module mzp_bufmgr_regs #(
    parameter mzp_pkg::mzp_cfg_t CFG = mzp_pkg::MZP_CFG_DEFAULT,
    localparam int unsigned FREE_W = mzp_pkg::CHUNK_W + 1,
    localparam int unsigned CACHE_W = $clog2(CFG.free_cache_depth + 3),
    localparam int unsigned THRESH_W = (CACHE_W > 10) ? CACHE_W : 10,
    localparam int unsigned BEAT_W = $clog2(CFG.num_chunks / 64)
) (
    input logic clk,
    input logic rst_n,
    input mzp_pkg::mzp_csr_req_t csr_req,
    output mzp_pkg::mzp_csr_rsp_t csr_rsp,

    // Settings
    output logic [THRESH_W-1:0] fill_low,
    output logic [THRESH_W-1:0] spill_high,
    output logic [FREE_W-1:0] reserve[2],
    output logic [3:0] spill_retry,

    // Status
    input logic [FREE_W-1:0] free_count[2],
    input logic [CACHE_W-1:0] cached[2],
    input logic [FREE_W-1:0] ring_entries[2],
    input logic [BEAT_W:0] bad_beats[2],
    input logic [FREE_W-1:0] chained,
    input logic [FREE_W-1:0] leaked,
    input logic [1:0] spill_event,
    input logic [1:0] fill_event
);

  import mzp_pkg::*;

  localparam int unsigned EVT_W = 32;

  // Register offsets
  localparam logic [11:0] REG_FILL_LOW = 12'h000;
  localparam logic [11:0] REG_SPILL_HIGH = 12'h004;
  localparam logic [11:0] REG_RESERVE0 = 12'h008;
  localparam logic [11:0] REG_RESERVE1 = 12'h00C;
  localparam logic [11:0] REG_SPILL_RETRY = 12'h010;
  localparam logic [11:0] REG_FREE0 = 12'h020;
  localparam logic [11:0] REG_FREE1 = 12'h024;
  localparam logic [11:0] REG_CACHED0 = 12'h028;
  localparam logic [11:0] REG_CACHED1 = 12'h02C;
  localparam logic [11:0] REG_RING0 = 12'h030;
  localparam logic [11:0] REG_RING1 = 12'h034;
  localparam logic [11:0] REG_CHAINED = 12'h038;
  localparam logic [11:0] REG_LEAKED = 12'h03C;
  localparam logic [11:0] REG_SPILLS = 12'h040;
  localparam logic [11:0] REG_FILLS = 12'h044;
  localparam logic [11:0] REG_BAD_BEATS0 = 12'h054;
  localparam logic [11:0] REG_BAD_BEATS1 = 12'h058;

  localparam int unsigned RESERVE_DEFAULT = 256;

  logic hit;
  logic [11:0] offset;
  logic [31:0] rdata;
  logic decoded;
  logic [EVT_W-1:0] spills;
  logic [EVT_W-1:0] fills;

  assign hit = csr_req.valid && (csr_req.addr[15:12] == CSR_BLK_BUFMGR);
  assign offset = csr_req.addr[11:0];

  // Writable settings
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_low    <= THRESH_W'(CFG.free_cache_depth / 4);
      spill_high  <= THRESH_W'(CFG.free_cache_depth * 3 / 4);
      reserve[0]  <= FREE_W'(RESERVE_DEFAULT);
      reserve[1]  <= FREE_W'(RESERVE_DEFAULT);
      spill_retry <= 4'd3;
    end else if (hit && csr_req.we) begin
      case (offset)
        REG_FILL_LOW: fill_low <= csr_req.wdata[THRESH_W-1:0];
        REG_SPILL_HIGH: spill_high <= csr_req.wdata[THRESH_W-1:0];
        REG_RESERVE0: reserve[0] <= csr_req.wdata[FREE_W-1:0];
        REG_RESERVE1: reserve[1] <= csr_req.wdata[FREE_W-1:0];
        REG_SPILL_RETRY: spill_retry <= csr_req.wdata[3:0];
        default: ;
      endcase
    end
  end

  // Event counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spills <= '0;
      fills  <= '0;
    end else begin
      spills <= spills + EVT_W'(spill_event[0]) + EVT_W'(spill_event[1]);
      fills  <= fills + EVT_W'(fill_event[0]) + EVT_W'(fill_event[1]);
    end
  end

  // Read mux
  always_comb begin
    rdata   = '0;
    decoded = 1'b1;
    case (offset)
      REG_FILL_LOW: rdata = 32'(fill_low);
      REG_SPILL_HIGH: rdata = 32'(spill_high);
      REG_RESERVE0: rdata = 32'(reserve[0]);
      REG_RESERVE1: rdata = 32'(reserve[1]);
      REG_SPILL_RETRY: rdata = 32'(spill_retry);
      REG_FREE0: rdata = 32'(free_count[0]);
      REG_FREE1: rdata = 32'(free_count[1]);
      REG_CACHED0: rdata = 32'(cached[0]);
      REG_CACHED1: rdata = 32'(cached[1]);
      REG_RING0: rdata = 32'(ring_entries[0]);
      REG_RING1: rdata = 32'(ring_entries[1]);
      REG_CHAINED: rdata = 32'(chained);
      REG_LEAKED: rdata = 32'(leaked);
      REG_SPILLS: rdata = spills;
      REG_FILLS: rdata = fills;
      REG_BAD_BEATS0: rdata = 32'(bad_beats[0]);
      REG_BAD_BEATS1: rdata = 32'(bad_beats[1]);
      default: decoded = 1'b0;
    endcase
  end

  // Answer one cycle after the request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_rsp <= '0;
    end else begin
      csr_rsp.ack   <= hit;
      csr_rsp.err   <= hit && !decoded;
      csr_rsp.rdata <= (hit && !csr_req.we && decoded) ? rdata : '0;
    end
  end

  // Assertions
  a_rsp_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) csr_rsp.ack |=> !csr_rsp.ack || $past(hit));

endmodule
