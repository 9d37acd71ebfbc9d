// Output segmentation registers

module mzp_oseg_regs #(
    parameter type CSR_REQ_T = mzp_pkg::mzp_csr_req_t,
    parameter type CSR_RSP_T = mzp_pkg::mzp_csr_rsp_t,
    localparam int unsigned PORT_W = mzp_pkg::PORT_W,
    localparam int unsigned NUM_COUNTERS = 12,
    parameter logic [NUM_COUNTERS-1:0] COUNTED = '1
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  CSR_REQ_T                    csr_req,
    output CSR_RSP_T                    csr_rsp,
    output logic     [      PORT_W-1:0] port_id,
    input  logic     [NUM_COUNTERS-1:0] count_evt
);

  import mzp_pkg::*;

  localparam int unsigned OFFSET_W = 10;
  localparam logic [OFFSET_W-1:0] REG_PORT_ID = 10'h000;
  localparam logic [OFFSET_W-1:0] REG_COUNTER0 = 10'h004;

  logic selected;
  logic [OFFSET_W-1:0] offset;
  logic [CSR_DATA_W-1:0] read_data;
  logic decoded;
  logic [NUM_COUNTERS-1:0][CSR_DATA_W-1:0] counter_q;

  // Decode the block
  assign selected = csr_req.valid && (csr_req.addr[15:12] == CSR_BLK_OSEG);
  assign offset   = csr_req.addr[11:2];

  // Read mux
  always_comb begin
    decoded   = 1'b0;
    read_data = '0;
    if (offset == REG_PORT_ID) begin
      decoded   = 1'b1;
      read_data = CSR_DATA_W'(port_id);
    end
    for (int unsigned i = 0; i < NUM_COUNTERS; i++) begin
      if (COUNTED[i] && offset == REG_COUNTER0 + OFFSET_W'(i)) begin
        decoded   = 1'b1;
        read_data = counter_q[i];
      end
    end
  end

  // Own port number
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_id <= '0;
    end else if (selected && csr_req.we && (offset == REG_PORT_ID)) begin
      port_id <= csr_req.wdata[PORT_W-1:0];
    end
  end

  // Event counters, wrapping, with the retired slots left out
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NUM_COUNTERS; i++) begin
        if (COUNTED[i] && count_evt[i]) counter_q[i] <= counter_q[i] + 1'b1;
      end
    end
  end

  // Answer one cycle after the request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_rsp <= '0;
    end else begin
      csr_rsp <= '0;
      if (selected) begin
        csr_rsp.ack   <= 1'b1;
        csr_rsp.err   <= !decoded;
        csr_rsp.rdata <= (csr_req.we || !decoded) ? '0 : read_data;
      end
    end
  end

  // Assertions
  a_ack_follows_request :
  assert property (@(posedge clk) disable iff (!rst_n) selected |=> csr_rsp.ack);
  a_ack_only_requested :
  assert property (@(posedge clk) disable iff (!rst_n) !selected |=> !csr_rsp.ack);
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(csr_req.valid));

endmodule
