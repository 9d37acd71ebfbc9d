// Resolution registers and counters

module mzp_resolve_regs #(
    parameter int unsigned LIVE_W = 8
) (
    input  logic                                                           clk,
    input  logic                                                           rst_n,
    input  mzp_pkg::mzp_csr_req_t                                          csr_req,
    output mzp_pkg::mzp_csr_rsp_t                                          csr_rsp,
    input  logic                                                           init_done,
    input  logic                  [                       LIVE_W-1:0]      live_count,
    input  logic                                                           copy_active,
    input  logic                  [mzp_resolve_pkg::NUM_OUTCOMES-1:0]      outcome,
    output logic                  [                             63:0][2:0] class_map,
    output logic                                                           noroute_to_proc,
    output logic                                                           exception_to_proc
);

  import mzp_pkg::*;
  import mzp_resolve_pkg::*;

  localparam logic [11:0] REG_STATUS = 12'h000;
  localparam logic [11:0] REG_NOROUTE_ACTION = 12'h004;
  localparam logic [11:0] REG_EXCEPTION_ACTION = 12'h008;
  localparam logic [11:0] REG_CLASS_MAP = 12'h010;
  localparam logic [11:0] REG_COUNTERS = 12'h100;
  localparam int unsigned MAP_REGS = 8;
  localparam int unsigned MAP_PER_REG = 8;

  logic [NUM_OUTCOMES-1:0][31:0] counters;
  logic hit;
  logic [11:0] offset;
  logic [31:0] read_data;
  logic decoded;
  logic [2:0] map_reg;

  assign hit = csr_req.valid && (csr_req.addr[15:12] == CSR_BLK_RESOLVE);
  assign offset = csr_req.addr[11:0];
  assign map_reg = 3'(offset[5:2] - 4'(REG_CLASS_MAP >> 2));

  // Decode a read
  always_comb begin
    read_data = '0;
    decoded   = 1'b1;
    if (offset == REG_STATUS) begin
      read_data[0] = init_done;
      read_data[1] = copy_active;
      read_data[15:8] = 8'(live_count);
    end else if (offset == REG_NOROUTE_ACTION) begin
      read_data[0] = noroute_to_proc;
    end else if (offset == REG_EXCEPTION_ACTION) begin
      read_data[0] = exception_to_proc;
    end else if ((offset >= REG_CLASS_MAP) && (offset < REG_CLASS_MAP + 12'(4 * MAP_REGS)) &&
                 (offset[1:0] == 2'b00)) begin
      for (int unsigned k = 0; k < MAP_PER_REG; k++) begin
        read_data[4*k+:3] = class_map[{map_reg, 3'(k)}];
      end
    end else if ((offset >= REG_COUNTERS) &&
                 (offset < REG_COUNTERS + 12'(4 * NUM_OUTCOMES)) && (offset[1:0] == 2'b00) &&
                 !STATS_OUTCOMES[offset[6:2]]) begin
      for (int unsigned n = 0; n < NUM_OUTCOMES; n++) begin
        if (offset[6:2] == 5'(n)) read_data = counters[n];
      end
    end else begin
      decoded = 1'b0;
    end
  end

  // Answer one cycle after the request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_rsp <= '0;
    end else begin
      csr_rsp.ack   <= hit;
      csr_rsp.err   <= hit && !decoded;
      csr_rsp.rdata <= (hit && !csr_req.we && decoded) ? read_data : '0;
    end
  end

  // Write the actions and the class map
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      noroute_to_proc   <= 1'b0;
      exception_to_proc <= 1'b0;
      for (int unsigned n = 0; n < 64; n++) class_map[n] <= 3'(n >> 3);
    end else if (hit && csr_req.we && decoded) begin
      if (offset == REG_NOROUTE_ACTION) noroute_to_proc <= csr_req.wdata[0];
      if (offset == REG_EXCEPTION_ACTION) exception_to_proc <= csr_req.wdata[0];
      if ((offset >= REG_CLASS_MAP) && (offset < REG_CLASS_MAP + 12'(4 * MAP_REGS))) begin
        for (int unsigned k = 0; k < MAP_PER_REG; k++) begin
          class_map[{map_reg, 3'(k)}] <= csr_req.wdata[4*k+:3];
        end
      end
    end
  end

  // Count the outcomes that the statistics engine leaves here; the credit event and a packet's
  // outcome may come in one cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counters <= '0;
    end else begin
      for (int unsigned n = 0; n < NUM_OUTCOMES; n++) begin
        if (outcome[n] && !STATS_OUTCOMES[n]) counters[n] <= counters[n] + 32'd1;
      end
    end
  end

  // Assertions
  a_one_result :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(outcome & PACKET_OUTCOMES));
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(csr_req.valid));

endmodule
