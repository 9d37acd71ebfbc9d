// Memory port registers

module mzp_memport_regs #(
    parameter mzp_pkg::mzp_cfg_t CFG = mzp_pkg::MZP_CFG_DEFAULT,
    parameter type CSR_REQ_T = mzp_pkg::mzp_csr_req_t,
    parameter type CSR_RSP_T = mzp_pkg::mzp_csr_rsp_t,
    localparam int unsigned NUM_CHANNELS = 2,
    localparam int unsigned NUM_STREAMS = mzp_pkg::NUM_RD_SRC,
    localparam int unsigned SHARE_W = $clog2(CFG.rob_beats) + 1,
    localparam int unsigned BATCH_W = 5,
    localparam int unsigned ADDR_W = mzp_pkg::MEM_ADDR_W
) (
    input  logic     clk,
    input  logic     rst_n,
    input  CSR_REQ_T csr_req,
    output CSR_RSP_T csr_rsp,

    // Settings
    output logic [NUM_CHANNELS-1:0][ ADDR_W-1:0] chunk_base,
    output logic [NUM_CHANNELS-1:0][ ADDR_W-1:0] ring_base,
    output logic [     BATCH_W-1:0]              rd_batch,
    output logic [     BATCH_W-1:0]              wr_batch,
    output logic [ NUM_STREAMS-1:0][SHARE_W-1:0] share,
    input  logic                                 share_pending,
    input  logic                                 share_bad,

    // Counter events
    input logic [NUM_CHANNELS-1:0] rd_beat_evt,
    input logic [NUM_CHANNELS-1:0] wr_beat_evt
);

  import mzp_pkg::*;

  localparam int unsigned OFFSET_W = 10;
  localparam logic [BATCH_W-1:0] BATCH_DEFAULT = BATCH_W'(16);
  localparam logic [SHARE_W-1:0] SHARE_LINE_DEFAULT = SHARE_W'(CFG.rob_beats * 3 / 8);
  localparam logic [SHARE_W-1:0] SHARE_FABRIC_DEFAULT = SHARE_W'(CFG.rob_beats * 3 / 8);
  localparam logic [SHARE_W-1:0] SHARE_PROC_DEFAULT =
      SHARE_W'(CFG.rob_beats - 2 * (CFG.rob_beats * 3 / 8));

  // Word offsets
  localparam logic [OFFSET_W-1:0] REG_CHUNK_BASE0 = 10'h000;
  localparam logic [OFFSET_W-1:0] REG_CHUNK_BASE1 = 10'h001;
  localparam logic [OFFSET_W-1:0] REG_RING_BASE0 = 10'h002;
  localparam logic [OFFSET_W-1:0] REG_RING_BASE1 = 10'h003;
  localparam logic [OFFSET_W-1:0] REG_BATCH = 10'h004;
  localparam logic [OFFSET_W-1:0] REG_SHARE_LINE = 10'h005;
  localparam logic [OFFSET_W-1:0] REG_SHARE_FABRIC = 10'h006;
  localparam logic [OFFSET_W-1:0] REG_SHARE_PROC = 10'h007;
  localparam logic [OFFSET_W-1:0] REG_STATUS = 10'h008;
  localparam logic [OFFSET_W-1:0] REG_RD_BEATS0 = 10'h010;
  localparam logic [OFFSET_W-1:0] REG_RD_BEATS1 = 10'h011;
  localparam logic [OFFSET_W-1:0] REG_WR_BEATS0 = 10'h012;
  localparam logic [OFFSET_W-1:0] REG_WR_BEATS1 = 10'h013;

  logic selected;
  logic write;
  logic [OFFSET_W-1:0] offset;
  logic [CSR_DATA_W-1:0] read_data;
  logic decoded;

  logic [NUM_CHANNELS-1:0][23:0] chunk_base_q;
  logic [NUM_CHANNELS-1:0][25:0] ring_base_q;
  logic [NUM_CHANNELS-1:0][31:0] rd_beats_q;
  logic [NUM_CHANNELS-1:0][31:0] wr_beats_q;

  // Decode the block
  assign selected = csr_req.valid && (csr_req.addr[15:12] == CSR_BLK_MEMPORT);
  assign write = selected && csr_req.we;
  assign offset = csr_req.addr[11:2];

  // Read mux
  always_comb begin
    decoded   = 1'b1;
    read_data = '0;
    case (offset)
      REG_CHUNK_BASE0: read_data = {chunk_base_q[0], 8'h00};
      REG_CHUNK_BASE1: read_data = {chunk_base_q[1], 8'h00};
      REG_RING_BASE0: read_data = {ring_base_q[0], 6'h00};
      REG_RING_BASE1: read_data = {ring_base_q[1], 6'h00};
      REG_BATCH: read_data = {19'h0, wr_batch, 3'h0, rd_batch};
      REG_SHARE_LINE: read_data = 32'(share[RD_LINE]);
      REG_SHARE_FABRIC: read_data = 32'(share[RD_FABRIC]);
      REG_SHARE_PROC: read_data = 32'(share[RD_PROC]);
      REG_STATUS: read_data = {30'h0, share_bad, share_pending};
      REG_RD_BEATS0: read_data = rd_beats_q[0];
      REG_RD_BEATS1: read_data = rd_beats_q[1];
      REG_WR_BEATS0: read_data = wr_beats_q[0];
      REG_WR_BEATS1: read_data = wr_beats_q[1];
      default: decoded = 1'b0;
    endcase
  end

  // Settings
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chunk_base_q <= '0;
      ring_base_q <= '0;
      rd_batch <= BATCH_DEFAULT;
      wr_batch <= BATCH_DEFAULT;
      share[RD_LINE] <= SHARE_LINE_DEFAULT;
      share[RD_FABRIC] <= SHARE_FABRIC_DEFAULT;
      share[RD_PROC] <= SHARE_PROC_DEFAULT;
    end else if (write) begin
      case (offset)
        REG_CHUNK_BASE0: chunk_base_q[0] <= csr_req.wdata[31:8];
        REG_CHUNK_BASE1: chunk_base_q[1] <= csr_req.wdata[31:8];
        REG_RING_BASE0: ring_base_q[0] <= csr_req.wdata[31:6];
        REG_RING_BASE1: ring_base_q[1] <= csr_req.wdata[31:6];
        REG_BATCH: begin
          rd_batch <= csr_req.wdata[BATCH_W-1:0];
          wr_batch <= csr_req.wdata[8+:BATCH_W];
        end
        REG_SHARE_LINE: share[RD_LINE] <= csr_req.wdata[SHARE_W-1:0];
        REG_SHARE_FABRIC: share[RD_FABRIC] <= csr_req.wdata[SHARE_W-1:0];
        REG_SHARE_PROC: share[RD_PROC] <= csr_req.wdata[SHARE_W-1:0];
        default: ;
      endcase
    end
  end

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_base
    assign chunk_base[c] = {chunk_base_q[c], 8'h00};
    assign ring_base[c]  = {ring_base_q[c], 6'h00};
  end

  // Count beats
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_beats_q <= '0;
      wr_beats_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (rd_beat_evt[c]) rd_beats_q[c] <= rd_beats_q[c] + 1'b1;
        if (wr_beat_evt[c]) wr_beats_q[c] <= wr_beats_q[c] + 1'b1;
      end
    end
  end

  // Answer one cycle after the request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_rsp <= '0;
    end else begin
      csr_rsp.ack   <= selected;
      csr_rsp.err   <= selected && !decoded;
      csr_rsp.rdata <= (selected && !csr_req.we && decoded) ? read_data : '0;
    end
  end

  // Assertions
  a_rsp_follows :
  assert property (@(posedge clk) disable iff (!rst_n) selected |=> csr_rsp.ack);
  a_rsp_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !csr_rsp.ack |-> csr_rsp == '0);

endmodule
