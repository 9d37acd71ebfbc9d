// RAM initialization, scrub and error injection

module mzp_ram_maint #(
    parameter int unsigned DATA_W = 32,
    parameter int unsigned DEPTH = 64,
    parameter int unsigned RAM_ID = 0,
    parameter bit SINGLE_PORT = 1'b1,
    parameter int unsigned INIT_DEPTH = DEPTH,
    parameter bit READ_REG = 1'b0,
    parameter bit CTL_REG = 1'b1,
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
    output logic [CODE_W-1:0] maint_wr_code,

    // Read data at the decoder, one or two cycles after the read
    input logic [CODE_W-1:0] rd_code,
    input logic [CODE_W-1:0] rd_fixed,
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

  logic scrub_tick_q;
  logic inj_valid_q;
  logic [7:0] inj_ram_q;
  logic [23:0] inj_addr_q;
  logic [9:0] inj_bit0_q;
  logic [9:0] inj_bit1_q;
  logic inj_two_q;

  logic scrub_want;
  logic [AW-1:0] scrub_addr;
  logic scrub_rd_q;
  logic [AW-1:0] scrub_rd_addr_q;
  logic scrub_busy;
  logic scrub_stale;
  logic wb_valid;
  logic [AW-1:0] wb_addr;
  logic [CODE_W-1:0] hold_code;

  inj_state_e inj_state;
  logic [AW-1:0] inj_addr;
  logic [9:0] inj_bit0;
  logic [9:0] inj_bit1;
  logic inj_two;
  logic [CODE_W-1:0] inj_mask;
  logic inj_idle;
  logic inj_arm;

  logic func_rd_on_wb;
  logic func_rd_on_inj;
  logic func_wr_on_wb;
  logic func_wr_on_inj;
  logic func_wr_on_scrub;
  logic func_wr_on_check;
  logic wb_go;
  logic inj_wr_go;
  logic inj_rd_go;
  logic scrub_rd_go;
  logic wb_capture;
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

  // Register the scrub and injection commands before any logic, because they cross the die
  // from the control block. Both take effect one cycle after the command, and a caller that
  // clears CTL_REG gives them registered.
  if (CTL_REG) begin : g_ctl_reg
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        scrub_tick_q <= 1'b0;
        inj_valid_q  <= 1'b0;
      end else begin
        scrub_tick_q <= ctl.scrub_tick;
        inj_valid_q  <= ctl.inj_valid;
      end
    end

    always_ff @(posedge clk) begin
      inj_ram_q  <= ctl.inj_ram;
      inj_addr_q <= ctl.inj_addr;
      inj_bit0_q <= ctl.inj_bit0;
      inj_bit1_q <= ctl.inj_bit1;
      inj_two_q  <= ctl.inj_two;
    end
  end else begin : g_ctl_given
    assign scrub_tick_q = ctl.scrub_tick;
    assign inj_valid_q  = ctl.inj_valid;
    assign inj_ram_q    = ctl.inj_ram;
    assign inj_addr_q   = ctl.inj_addr;
    assign inj_bit0_q   = ctl.inj_bit0;
    assign inj_bit1_q   = ctl.inj_bit1;
    assign inj_two_q    = ctl.inj_two;
  end

  // Decode an injection command
  assign inj_arm = init_done && inj_valid_q && (inj_ram_q == 8'(RAM_ID)) &&
      (inj_addr_q < 24'(DEPTH));

  // Decode the flipped bits from the held indexes, and flip nothing for an index past the
  // codeword. Holding the indexes rather than the mask saves a codeword of flops per RAM.
  always_comb begin
    for (int unsigned b = 0; b < CODE_W; b++) begin
      inj_mask[b] = (32'(inj_bit0) == b) || (inj_two && (32'(inj_bit1) == b));
    end
  end

  // Compare the functional addresses with the maintenance words
  assign func_rd_on_wb = func_rd && (func_rd_addr == wb_addr);
  assign func_rd_on_inj = func_rd && (func_rd_addr == inj_addr);
  assign func_wr_on_wb = func_wr && (func_wr_addr == wb_addr);
  assign func_wr_on_inj = func_wr && (func_wr_addr == inj_addr);
  assign func_wr_on_scrub = func_wr && (func_wr_addr == scrub_addr);
  assign func_wr_on_check = func_wr && (func_wr_addr == scrub_check_addr);

  // The scrub and the injection take turns, so that one codeword register serves both
  assign inj_idle = (inj_state == INJ_IDLE);

  // Grant idle slots, writes first. A single-port slot is idle only without a functional
  // access, so its grants compare no functional address. A two-port read never shares its
  // cycle with a write to the same word, and at most one writer goes in a cycle, so each is
  // compared alone to keep the late functional address to one compare.
  always_comb begin
    if (SINGLE_PORT) begin
      write_slot = init_done && !func_rd && !func_wr;
      wb_go = write_slot && wb_valid;
      inj_wr_go = write_slot && !wb_valid && (inj_state == INJ_WRITE);
      read_slot = write_slot && !wb_go && !inj_wr_go;
      inj_rd_go = read_slot && (inj_state == INJ_READ) && !scrub_busy && !wb_valid;
      scrub_rd_go = read_slot && inj_idle && scrub_want && !scrub_busy && !wb_valid;
    end else begin
      write_slot = init_done && !func_wr;
      // Only functional writes are forwarded, so a maintenance write yields to a read of its word
      wb_go = write_slot && wb_valid && !func_rd_on_wb;
      inj_wr_go = write_slot && !wb_valid && (inj_state == INJ_WRITE) && !func_rd_on_inj;
      read_slot = init_done && !func_rd;
      inj_rd_go = read_slot && (inj_state == INJ_READ) && !scrub_busy && !wb_valid &&
          !func_wr_on_inj;
      scrub_rd_go = read_slot && inj_idle && scrub_want && !scrub_busy && !wb_valid &&
          !func_wr_on_scrub;
    end
  end

  assign maint_rd = inj_rd_go || scrub_rd_go;
  assign maint_rd_addr = inj_rd_go ? inj_addr : scrub_addr;
  assign maint_wr = wb_go || inj_wr_go;
  assign maint_wr_addr = wb_valid ? wb_addr : inj_addr;
  assign maint_wr_code = hold_code;

  // Drop a write-back or restart an injection when another write hits its word
  assign wb_killed = func_wr_on_wb;
  assign inj_killed = func_wr_on_inj;

  // Write back a corrected scrub word that no write has reached
  assign wb_capture = scrub_check && rd_corr && !scrub_stale && !func_wr_on_check;

  // Run the scrub pointer and write-back
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_want      <= 1'b0;
      scrub_addr      <= '0;
      scrub_rd_q      <= 1'b0;
      scrub_rd_addr_q <= '0;
      wb_valid        <= 1'b0;
      wb_addr         <= '0;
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
      if (scrub_tick_q && init_done) scrub_want <= 1'b1;
      scrub_rd_q <= scrub_rd_go;
      if (scrub_rd_go) scrub_rd_addr_q <= scrub_addr;

      // Capture a write-back
      if (scrub_check) wb_addr <= scrub_check_addr;
      if (wb_capture) begin
        wb_valid <= 1'b1;
      end else if (wb_go || wb_killed) begin
        wb_valid <= 1'b0;
      end
    end
  end

  // Keep the corrected codeword of every scrub read, or the flipped word of an injection, so
  // that the encoder serves functional writes alone. The two never overlap: a scrub read waits
  // for an idle injection, and an injection read waits for the scrub to finish.
  always_ff @(posedge clk) begin
    if (scrub_check) hold_code <= rd_fixed;
    else if (inj_state == INJ_WAIT) hold_code <= rd_code ^ inj_mask;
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
            scrub_late_stale_q <= func_wr && (func_wr_addr == scrub_rd_addr_q);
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
      inj_bit0  <= '0;
      inj_bit1  <= '0;
      inj_two   <= 1'b0;
    end else if (ctl.init_start || init_active) begin
      inj_state <= INJ_IDLE;
    end else if (inj_arm) begin
      inj_state <= INJ_READ;
      inj_addr  <= AW'(inj_addr_q);
      inj_bit0  <= inj_bit0_q;
      inj_bit1  <= inj_bit1_q;
      inj_two   <= inj_two_q;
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
  a_error_report_fits :
  assert property (@(posedge clk) AW <= RAM_ERR_ADDR_W && RAM_ID < NUM_RAM_IDS);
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
  a_check_without_write_back :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_check |-> !wb_valid);
  a_one_holder :
  assert property (@(posedge clk) disable iff (!rst_n)
      (wb_valid || scrub_check) |-> (inj_state inside {INJ_IDLE, INJ_READ}));
  a_one_scrub_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_rd_go |-> !scrub_busy && !wb_valid);
  a_idle_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) init_active |-> !maint_rd && !maint_wr);

endmodule
