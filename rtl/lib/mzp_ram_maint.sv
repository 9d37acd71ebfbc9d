// RAM initialization, scrub and error injection

module mzp_ram_maint #(
    parameter int unsigned DATA_W = 32,
    parameter int unsigned DEPTH = 64,
    parameter int unsigned RAM_ID = 0,
    parameter bit SINGLE_PORT = 1'b1,
    parameter int unsigned INIT_DEPTH = DEPTH,
    parameter bit READ_REG = 1'b0,
    localparam int unsigned CODE_W = DATA_W + mzp_pkg::mzp_ecc_bits(DATA_W),
    localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk,
    input logic rst_n,
    input mzp_pkg::mzp_ram_ctl_t ctl,

    // Initialization
    output logic          init_active,
    output logic          init_done,
    output logic [AW-1:0] init_addr,

    // Functional accesses this cycle
    input logic          func_rd,
    input logic [AW-1:0] func_rd_addr,
    input logic          func_wr,
    input logic [AW-1:0] func_wr_addr,

    // Maintenance accesses this cycle
    output logic              maint_rd,
    output logic [    AW-1:0] maint_rd_addr,
    output logic              maint_wr,
    output logic [    AW-1:0] maint_wr_addr,
    output logic              maint_wr_encode,
    output logic [DATA_W-1:0] maint_wr_data,
    output logic [CODE_W-1:0] maint_wr_code,

    // Read data at the decoder, one or two cycles after the read
    input logic [CODE_W-1:0] rd_code,
    input logic [DATA_W-1:0] rd_data,
    input logic              rd_corr,

    // Scrub read result this cycle
    output logic          scrub_check,
    output logic [AW-1:0] scrub_check_addr
);

  import mzp_pkg::*;

  localparam int unsigned INIT_AW = (INIT_DEPTH > 1) ? $clog2(INIT_DEPTH) : 1;

  typedef enum logic [2:0] {
    INJ_IDLE,
    INJ_READ,
    INJ_FLIGHT,
    INJ_WAIT,
    INJ_WRITE
  } inj_state_e;

  logic [INIT_AW-1:0] init_count;

  logic scrub_want;
  logic [AW-1:0] scrub_addr;
  logic scrub_rd_q;
  logic [AW-1:0] scrub_rd_addr_q;
  logic scrub_busy;
  logic scrub_stale;
  logic wb_valid;
  logic [AW-1:0] wb_addr;
  logic [DATA_W-1:0] wb_data;

  inj_state_e inj_state;
  logic [AW-1:0] inj_addr;
  logic [CODE_W-1:0] inj_mask;
  logic [CODE_W-1:0] inj_code;
  logic inj_arm;
  logic [CODE_W-1:0] inj_arm_mask;

  logic wb_go;
  logic inj_wr_go;
  logic inj_rd_go;
  logic scrub_rd_go;
  logic any_wr;
  logic [AW-1:0] any_wr_addr;
  logic read_slot;
  logic write_slot;
  logic wb_killed;
  logic inj_killed;

  // Sequence initialization
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_active <= 1'b0;
      init_done   <= 1'b0;
      init_count  <= '0;
    end else if (ctl.init_start) begin
      init_active <= 1'b1;
      init_done   <= 1'b0;
      init_count  <= '0;
    end else if (init_active) begin
      if (init_count == INIT_AW'(INIT_DEPTH - 1)) begin
        init_active <= 1'b0;
        init_done   <= 1'b1;
      end
      init_count <= init_count + 1'b1;
    end
  end

  assign init_addr = AW'(init_count);

  // Decode an injection command
  assign inj_arm = init_done && ctl.inj_valid && (ctl.inj_ram == 8'(RAM_ID)) &&
      (ctl.inj_addr < 24'(DEPTH));

  // Decode the flipped bits, and flip nothing for an index past the codeword
  always_comb begin
    for (int unsigned b = 0; b < CODE_W; b++) begin
      inj_arm_mask[b] = (32'(ctl.inj_bit0) == b) || (ctl.inj_two && (32'(ctl.inj_bit1) == b));
    end
  end

  // Grant idle slots, writes first
  always_comb begin
    if (SINGLE_PORT) begin
      write_slot = init_done && !func_rd && !func_wr;
    end else begin
      write_slot = init_done && !func_wr;
    end
    // Only functional writes are forwarded, so a maintenance write yields to a read of its word
    wb_go = write_slot && wb_valid && !(func_rd && (func_rd_addr == wb_addr));
    inj_wr_go = write_slot && !wb_valid && (inj_state == INJ_WRITE) &&
        !(func_rd && (func_rd_addr == inj_addr));
    if (SINGLE_PORT) begin
      read_slot = write_slot && !wb_go && !inj_wr_go;
    end else begin
      read_slot = init_done && !func_rd;
    end
  end

  // Merge the writes of this cycle
  always_comb begin
    any_wr = func_wr || wb_go || inj_wr_go;
    if (func_wr) begin
      any_wr_addr = func_wr_addr;
    end else if (wb_go) begin
      any_wr_addr = wb_addr;
    end else begin
      any_wr_addr = inj_addr;
    end
  end

  // A read never shares its cycle with a write to the same word
  assign inj_rd_go = read_slot && (inj_state == INJ_READ) && !(any_wr && (any_wr_addr == inj_addr));
  assign scrub_rd_go = read_slot && !inj_rd_go && scrub_want && !scrub_busy && !wb_valid &&
      !(any_wr && (any_wr_addr == scrub_addr));

  assign maint_rd = inj_rd_go || scrub_rd_go;
  assign maint_rd_addr = inj_rd_go ? inj_addr : scrub_addr;
  assign maint_wr = wb_go || inj_wr_go;
  assign maint_wr_addr = wb_go ? wb_addr : inj_addr;
  assign maint_wr_encode = wb_go;
  assign maint_wr_data = wb_data;
  assign maint_wr_code = inj_code;

  // Drop a write-back or restart an injection when another write hits its word
  assign wb_killed = (func_wr && (func_wr_addr == wb_addr)) || (inj_wr_go && (inj_addr == wb_addr));
  assign inj_killed = (func_wr && (func_wr_addr == inj_addr)) || (wb_go && (wb_addr == inj_addr));

  // Run the scrub pointer and write-back
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_want      <= 1'b0;
      scrub_addr      <= '0;
      scrub_rd_q      <= 1'b0;
      scrub_rd_addr_q <= '0;
      wb_valid        <= 1'b0;
      wb_addr         <= '0;
      wb_data         <= '0;
    end else if (ctl.init_start || init_active) begin
      scrub_want <= 1'b0;
      scrub_addr <= '0;
      scrub_rd_q <= 1'b0;
      wb_valid   <= 1'b0;
    end else begin
      if (scrub_rd_go) begin
        scrub_want <= 1'b0;
        scrub_addr <= (scrub_addr == AW'(DEPTH - 1)) ? '0 : scrub_addr + 1'b1;
      end
      if (ctl.scrub_tick && init_done) scrub_want <= 1'b1;
      scrub_rd_q <= scrub_rd_go;
      if (scrub_rd_go) scrub_rd_addr_q <= scrub_addr;

      // Capture a corrected word for write-back
      if (scrub_check && rd_corr && !scrub_stale &&
          !(any_wr && (any_wr_addr == scrub_check_addr))) begin
        wb_valid <= 1'b1;
        wb_addr  <= scrub_check_addr;
        wb_data  <= rd_data;
      end else if (wb_go || wb_killed) begin
        wb_valid <= 1'b0;
      end
    end
  end

  // Carry the scrub read to the decoder, and mark it stale when its word is written on the way
  generate
    if (READ_REG) begin : g_scrub_reg
      logic scrub_late_q;
      logic [AW-1:0] scrub_late_addr_q;
      logic scrub_late_stale_q;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          scrub_late_q       <= 1'b0;
          scrub_late_addr_q  <= '0;
          scrub_late_stale_q <= 1'b0;
        end else if (ctl.init_start || init_active) begin
          scrub_late_q <= 1'b0;
        end else begin
          scrub_late_q <= scrub_rd_q;
          if (scrub_rd_q) begin
            scrub_late_addr_q  <= scrub_rd_addr_q;
            scrub_late_stale_q <= any_wr && (any_wr_addr == scrub_rd_addr_q);
          end
        end
      end

      assign scrub_busy = scrub_rd_q || scrub_late_q;
      assign scrub_check = scrub_late_q;
      assign scrub_check_addr = scrub_late_addr_q;
      assign scrub_stale = scrub_late_stale_q;
    end else begin : g_scrub_direct
      assign scrub_busy = scrub_rd_q;
      assign scrub_check = scrub_rd_q;
      assign scrub_check_addr = scrub_rd_addr_q;
      assign scrub_stale = 1'b0;
    end
  endgenerate

  // Run the injection
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inj_state <= INJ_IDLE;
      inj_addr  <= '0;
      inj_mask  <= '0;
      inj_code  <= '0;
    end else if (ctl.init_start || init_active) begin
      inj_state <= INJ_IDLE;
    end else if (inj_arm) begin
      inj_state <= INJ_READ;
      inj_addr  <= AW'(ctl.inj_addr);
      inj_mask  <= inj_arm_mask;
    end else begin
      case (inj_state)
        INJ_READ: begin
          if (inj_rd_go) inj_state <= READ_REG ? INJ_FLIGHT : INJ_WAIT;
        end
        INJ_FLIGHT: begin
          inj_state <= inj_killed ? INJ_READ : INJ_WAIT;
        end
        INJ_WAIT: begin
          if (inj_killed) begin
            inj_state <= INJ_READ;
          end else begin
            inj_state <= INJ_WRITE;
            inj_code  <= rd_code ^ inj_mask;
          end
        end
        INJ_WRITE: begin
          if (inj_killed) begin
            inj_state <= INJ_READ;
          end else if (inj_wr_go) begin
            inj_state <= INJ_IDLE;
          end
        end
        default: ;
      endcase
    end
  end

  // Assertions
  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) !(inj_rd_go && scrub_rd_go));
  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(wb_go && inj_wr_go));
  if (SINGLE_PORT) begin : g_single_assert
    a_single_port_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
        !((maint_rd || maint_wr) && (func_rd || func_wr)) && !(maint_rd && maint_wr));
  end else begin : g_two_assert
    a_two_port_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(maint_rd && func_rd) && !(maint_wr && func_wr));
  end
  if (!READ_REG) begin : g_direct_assert
    a_no_flight :
    assert property (@(posedge clk) disable iff (!rst_n) inj_state != INJ_FLIGHT);
  end
  a_one_scrub_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_rd_go |-> !scrub_busy && !wb_valid);
  a_idle_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) init_active |-> !maint_rd && !maint_wr);

endmodule
