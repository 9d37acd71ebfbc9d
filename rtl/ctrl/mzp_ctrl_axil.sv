// AXI4-Lite to register bus bridge

module mzp_ctrl_axil #(
    parameter type csr_req_t = mzp_pkg::mzp_csr_req_t,
    parameter type csr_rsp_t = mzp_pkg::mzp_csr_rsp_t,
    parameter int unsigned TIMEOUT = 16
) (
    input logic clk,
    input logic rst_n,

    // AXI4-Lite slave
    input  logic [mzp_pkg::CSR_ADDR_W-1:0] csr_awaddr,
    input  logic                           csr_awvalid,
    output logic                           csr_awready,
    input  logic [mzp_pkg::CSR_DATA_W-1:0] csr_wdata,
    input  logic [                    3:0] csr_wstrb,
    input  logic                           csr_wvalid,
    output logic                           csr_wready,
    output logic [                    1:0] csr_bresp,
    output logic                           csr_bvalid,
    input  logic                           csr_bready,
    input  logic [mzp_pkg::CSR_ADDR_W-1:0] csr_araddr,
    input  logic                           csr_arvalid,
    output logic                           csr_arready,
    output logic [mzp_pkg::CSR_DATA_W-1:0] csr_rdata,
    output logic [                    1:0] csr_rresp,
    output logic                           csr_rvalid,
    input  logic                           csr_rready,

    // Register bus
    output csr_req_t csr_req,
    input  csr_rsp_t csr_rsp
);

  import mzp_pkg::*;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam int unsigned WAIT_W = $clog2(TIMEOUT + 1);

  typedef enum logic [1:0] {
    AXIL_IDLE,
    AXIL_WAIT,
    AXIL_WRESP,
    AXIL_RRESP
  } axil_state_e;

  axil_state_e state;
  logic aw_have;
  logic w_have;
  logic read_turn;
  logic [CSR_ADDR_W-1:0] aw_addr;
  logic [CSR_DATA_W-1:0] w_data;
  logic w_full;
  logic [WAIT_W-1:0] wait_count;
  logic req_valid;
  logic req_we;
  logic [CSR_ADDR_W-1:0] req_addr;
  logic [CSR_DATA_W-1:0] req_wdata;
  logic resp_err;
  logic [CSR_DATA_W-1:0] resp_rdata;

  logic idle;
  logic read_ready;
  logic aw_ready;
  logic w_ready;
  logic take_read;
  logic take_aw;
  logic take_w;
  logic write_ready;
  logic timed_out;
  logic write_full;

  // Alternate reads and writes when both wait
  assign idle = (state == AXIL_IDLE);
  assign read_ready = idle && !aw_have && !w_have && (read_turn || !(csr_awvalid || csr_wvalid));
  assign take_read = read_ready && csr_arvalid;
  assign aw_ready = idle && !aw_have && !take_read;
  assign w_ready = idle && !w_have && !take_read;
  assign take_aw = aw_ready && csr_awvalid;
  assign take_w = w_ready && csr_wvalid;

  // Hold the readies low in reset, where the flops above ignore a transfer
  assign csr_arready = rst_n && read_ready;
  assign csr_awready = rst_n && aw_ready;
  assign csr_wready = rst_n && w_ready;

  assign write_ready = (aw_have || take_aw) && (w_have || take_w);

  assign write_full = w_have ? w_full : (csr_wstrb == '1);
  assign timed_out = (wait_count == WAIT_W'(TIMEOUT)) && !csr_rsp.ack;

  // Sequence one access at a time
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state      <= AXIL_IDLE;
      aw_have    <= 1'b0;
      w_have     <= 1'b0;
      read_turn  <= 1'b0;
      aw_addr    <= '0;
      w_data     <= '0;
      w_full     <= 1'b0;
      wait_count <= '0;
      req_valid  <= 1'b0;
      req_we     <= 1'b0;
      req_addr   <= '0;
      req_wdata  <= '0;
      resp_err   <= 1'b0;
      resp_rdata <= '0;
    end else begin
      req_valid <= 1'b0;
      case (state)
        AXIL_IDLE: begin
          if (take_aw) begin
            aw_have <= 1'b1;
            aw_addr <= csr_awaddr;
          end
          if (take_w) begin
            w_have <= 1'b1;
            w_data <= csr_wdata;
            w_full <= (csr_wstrb == '1);
          end

          // Issue a read or a complete write
          if (take_read) begin
            state      <= AXIL_WAIT;
            read_turn  <= 1'b0;
            wait_count <= '0;
            req_valid  <= 1'b1;
            req_we     <= 1'b0;
            req_addr   <= csr_araddr;
            req_wdata  <= '0;
          end else if (write_ready && !write_full) begin
            state     <= AXIL_WRESP;
            read_turn <= 1'b1;
            resp_err  <= 1'b1;
          end else if (write_ready) begin
            state      <= AXIL_WAIT;
            read_turn  <= 1'b1;
            wait_count <= '0;
            req_valid  <= 1'b1;
            req_we     <= 1'b1;
            req_addr   <= aw_have ? aw_addr : csr_awaddr;
            req_wdata  <= w_have ? w_data : csr_wdata;
          end
        end

        AXIL_WAIT: begin
          if (csr_rsp.ack || timed_out) begin
            state      <= req_we ? AXIL_WRESP : AXIL_RRESP;
            resp_err   <= !csr_rsp.ack || csr_rsp.err;
            resp_rdata <= (csr_rsp.ack && !csr_rsp.err && !req_we) ? csr_rsp.rdata : '0;
          end else begin
            wait_count <= wait_count + 1'b1;
          end
        end

        AXIL_WRESP: begin
          if (csr_bready) begin
            state   <= AXIL_IDLE;
            aw_have <= 1'b0;
            w_have  <= 1'b0;
          end
        end

        AXIL_RRESP: begin
          if (csr_rready) state <= AXIL_IDLE;
        end

        default: state <= AXIL_IDLE;
      endcase
    end
  end

  // Drive the register bus
  always_comb begin
    csr_req       = '0;
    csr_req.valid = req_valid;
    csr_req.we    = req_we;
    csr_req.addr  = req_addr;
    csr_req.wdata = req_wdata;
  end

  // Drive the responses
  assign csr_bvalid = (state == AXIL_WRESP);
  assign csr_bresp  = resp_err ? RESP_SLVERR : RESP_OKAY;
  assign csr_rvalid = (state == AXIL_RRESP);
  assign csr_rresp  = resp_err ? RESP_SLVERR : RESP_OKAY;
  assign csr_rdata  = resp_rdata;

  // Assertions
  a_req_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |=> !req_valid);
  a_req_in_wait :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> state == AXIL_WAIT);
  a_ack_when_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      csr_rsp.ack |-> state == AXIL_WAIT && !req_valid);
  a_wait_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) wait_count <= WAIT_W'(TIMEOUT));
  a_bvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      csr_bvalid && !csr_bready |=> csr_bvalid && $stable(
      csr_bresp
  ));
  a_rvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      csr_rvalid && !csr_rready |=> csr_rvalid && $stable(
      csr_rresp
  ) && $stable(
      csr_rdata
  ));
  a_partial_refused :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid && req_we |-> w_full);
  a_one_channel :
  assert property (@(posedge clk) disable iff (!rst_n) !(take_read && (take_aw || take_w)));

endmodule
