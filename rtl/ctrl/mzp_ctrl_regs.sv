// Control block general registers

module mzp_ctrl_regs #(
    parameter mzp_pkg::mzp_cfg_t CFG = mzp_pkg::MZP_CFG_DEFAULT,
    parameter type csr_req_t = mzp_pkg::mzp_csr_req_t
) (
    input logic clk,
    input logic rst_n,

    // Register access of this cycle, valid when it is for the block
    input  csr_req_t                           csr_req,
    output logic                               csr_hit,
    output logic     [mzp_pkg::CSR_DATA_W-1:0] csr_rdata,

    // Status and interrupts
    input  logic                        run,
    input  logic [mzp_pkg::NUM_IRQ-1:0] irq_set,
    output logic                        irq,

    // Scrub and injection
    output logic        scrub_tick,
    output logic        inj_valid,
    output logic [ 7:0] inj_ram,
    output logic [23:0] inj_addr,
    output logic [ 9:0] inj_bit0,
    output logic [ 9:0] inj_bit1,
    output logic        inj_two
);

  import mzp_pkg::*;

  localparam int unsigned OFFSET_W = 12;
  localparam int unsigned PERIOD_W = 24;

  // Register offsets
  localparam logic [OFFSET_W-1:0] REG_ID = 12'h000;
  localparam logic [OFFSET_W-1:0] REG_VERSION = 12'h004;
  localparam logic [OFFSET_W-1:0] REG_BUILD = 12'h008;
  localparam logic [OFFSET_W-1:0] REG_SCRATCH = 12'h00C;
  localparam logic [OFFSET_W-1:0] REG_STATUS = 12'h010;
  localparam logic [OFFSET_W-1:0] REG_IRQ_STATUS = 12'h020;
  localparam logic [OFFSET_W-1:0] REG_IRQ_ENABLE = 12'h024;
  localparam logic [OFFSET_W-1:0] REG_SCRUB_PERIOD = 12'h030;
  localparam logic [OFFSET_W-1:0] REG_INJ_CTRL = 12'h040;
  localparam logic [OFFSET_W-1:0] REG_INJ_ADDR = 12'h044;
  localparam logic [OFFSET_W-1:0] REG_INJ_BIT = 12'h048;

  // Constant values
  localparam logic [31:0] ID_VALUE = 32'h4D5A_5050;
  localparam logic [7:0] VERSION_MAJOR = 8'd1;
  localparam logic [7:0] VERSION_MINOR = 8'd0;
  localparam logic [PERIOD_W-1:0] SCRUB_PERIOD_RESET = 24'd64;
  localparam logic [9:0] BUILD_IFS = 10'(CFG.num_if);
  localparam logic [5:0] BUILD_PORTS = 6'(CFG.num_fab_ports);
  localparam logic [7:0] BUILD_FLOWS = 8'(CFG.num_flows >> 8);
  localparam logic [7:0] BUILD_RULES = 8'(CFG.num_rules >> 4);

  // Field positions
  localparam int unsigned INJ_GO_BIT = 31;
  localparam int unsigned INJ_TWO_BIT = 8;
  localparam int unsigned INJ_BIT1_LSB = 16;

  logic [CSR_DATA_W-1:0] scratch;
  logic [NUM_IRQ-1:0] irq_status;
  logic [NUM_IRQ-1:0] irq_enable;
  logic [PERIOD_W-1:0] scrub_period;
  logic [PERIOD_W-1:0] scrub_count;

  logic [OFFSET_W-1:0] offset;
  logic write;
  logic [NUM_IRQ-1:0] irq_clear;
  logic [NUM_IRQ-1:0] irq_status_next;
  logic [NUM_IRQ-1:0] irq_enable_next;

  assign offset = {csr_req.addr[OFFSET_W-1:2], 2'b00};
  assign write  = csr_req.valid && csr_req.we;

  // Decode and read
  always_comb begin
    csr_hit   = 1'b1;
    csr_rdata = '0;
    case (offset)
      REG_ID: csr_rdata = ID_VALUE;
      REG_VERSION: csr_rdata = {16'd0, VERSION_MAJOR, VERSION_MINOR};
      REG_BUILD: csr_rdata = {BUILD_RULES, BUILD_FLOWS, BUILD_PORTS, BUILD_IFS};
      REG_SCRATCH: csr_rdata = scratch;
      REG_STATUS: csr_rdata = {30'd0, run, run};
      REG_IRQ_STATUS: csr_rdata = 32'(irq_status);
      REG_IRQ_ENABLE: csr_rdata = 32'(irq_enable);
      REG_SCRUB_PERIOD: csr_rdata = 32'(scrub_period);
      REG_INJ_CTRL: csr_rdata = {23'd0, inj_two, inj_ram};
      REG_INJ_ADDR: csr_rdata = {8'd0, inj_addr};
      REG_INJ_BIT: csr_rdata = {6'd0, inj_bit1, 6'd0, inj_bit0};
      default: csr_hit = 1'b0;
    endcase
  end

  // Set on events, clear on writes of one, and let an event win
  assign irq_clear = (write && offset == REG_IRQ_STATUS) ? csr_req.wdata[NUM_IRQ-1:0] : '0;
  assign irq_status_next = (irq_status & ~irq_clear) | irq_set;
  assign irq_enable_next = (write && offset == REG_IRQ_ENABLE) ?
      csr_req.wdata[NUM_IRQ-1:0] : irq_enable;

  // Update the interrupt state and its output together
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status <= '0;
      irq_enable <= '0;
      irq        <= 1'b0;
    end else begin
      irq_status <= irq_status_next;
      irq_enable <= irq_enable_next;
      irq        <= |(irq_status_next & irq_enable_next);
    end
  end

  // Write the plain registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scratch      <= '0;
      scrub_period <= SCRUB_PERIOD_RESET;
      inj_ram      <= '0;
      inj_two      <= 1'b0;
      inj_addr     <= '0;
      inj_bit0     <= '0;
      inj_bit1     <= '0;
      inj_valid    <= 1'b0;
    end else begin
      inj_valid <= 1'b0;
      if (write) begin
        case (offset)
          REG_SCRATCH: scratch <= csr_req.wdata;
          REG_SCRUB_PERIOD: scrub_period <= csr_req.wdata[PERIOD_W-1:0];
          REG_INJ_CTRL: begin
            inj_ram   <= csr_req.wdata[7:0];
            inj_two   <= csr_req.wdata[INJ_TWO_BIT];
            inj_valid <= csr_req.wdata[INJ_GO_BIT];
          end
          REG_INJ_ADDR: inj_addr <= csr_req.wdata[23:0];
          REG_INJ_BIT: begin
            inj_bit0 <= csr_req.wdata[9:0];
            inj_bit1 <= csr_req.wdata[INJ_BIT1_LSB+:10];
          end
          default: ;
        endcase
      end
    end
  end

  // Tick the scrub once per period while the units run
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_count <= '0;
      scrub_tick  <= 1'b0;
    end else if (!run || scrub_period == '0) begin
      scrub_count <= '0;
      scrub_tick  <= 1'b0;
    end else if (scrub_count >= scrub_period - 1'b1) begin
      scrub_count <= '0;
      scrub_tick  <= 1'b1;
    end else begin
      scrub_count <= scrub_count + 1'b1;
      scrub_tick  <= 1'b0;
    end
  end

  // Assertions
  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status & irq_enable));
  a_inj_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) inj_valid |=> !inj_valid);
  a_scrub_only_running :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_tick |-> $past(run));
  a_scrub_count_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      scrub_period != '0 |-> scrub_count < scrub_period || $changed(
      scrub_period
  ));

endmodule
