// Control block bench classes

package ctrl_tb_pkg;

  `include "ctrl_reg_table.svh"

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // Register offsets and fields, as the register reference gives them
  localparam logic [15:0] ID = 16'h0000;
  localparam logic [15:0] SCRATCH = 16'h000C;
  localparam logic [15:0] STATUS = 16'h0010;
  localparam logic [15:0] IRQ_STATUS = 16'h0020;
  localparam logic [15:0] IRQ_ENABLE = 16'h0024;
  localparam logic [15:0] SCRUB_PERIOD = 16'h0030;
  localparam logic [15:0] INJ_CTRL = 16'h0040;
  localparam logic [15:0] INJ_ADDR = 16'h0044;
  localparam logic [15:0] INJ_BIT = 16'h0048;
  localparam logic [15:0] ECC_FIRST = 16'h0050;
  localparam logic [15:0] ECC_CLEAR = 16'h0054;
  localparam logic [15:0] TBL_ID = 16'h0100;
  localparam logic [15:0] TBL_ADDR = 16'h0104;
  localparam logic [15:0] TBL_CMD = 16'h0108;
  localparam logic [15:0] TBL_STATUS = 16'h010C;
  localparam logic [15:0] SEQ_PUSH = 16'h0110;
  localparam logic [15:0] SEQ_STATUS = 16'h0114;
  localparam logic [15:0] SEQ_CTRL = 16'h0118;
  localparam logic [15:0] SEQ_BARRIERS = 16'h011C;
  localparam logic [15:0] SEQ_ERR = 16'h0120;
  localparam logic [15:0] TBL_DATA = 16'h0140;
  localparam logic [15:0] ECC_COUNT = 16'h0200;
  localparam logic [31:0] ID_VALUE = 32'h4D5A_5050;
  localparam logic [31:0] STATUS_INIT_DONE = 32'h1;
  localparam logic [31:0] STATUS_LINK_UP = 32'h2;
  localparam logic [31:0] TBL_BUSY = 32'h1;
  localparam logic [31:0] TBL_ERR = 32'h2;
  localparam logic [31:0] SEQ_OP_WRITE = 32'h0;
  localparam logic [31:0] SEQ_OP_BARRIER = 32'h1;
  localparam logic [31:0] SEQ_HALTED = 32'h100;
  localparam logic [31:0] SEQ_OVERFLOW = 32'h200;
  localparam logic [31:0] SEQ_BARRIER_BUSY = 32'h400;
  localparam logic [31:0] SEQ_FULL = 32'h800;
  localparam logic [31:0] SEQ_COUNT_MASK = 32'hF;
  localparam logic [31:0] SEQ_RESUME = 32'h1;
  localparam logic [31:0] SEQ_FLUSH = 32'h2;
  localparam int unsigned SEQ_DEPTH = 7;
  localparam int unsigned BUS_TIMEOUT = 16;

  string test_label = "ctrl";

  // Stop at the first failed check with the verdict line
  function automatic void check(bit ok, string what);
    if (!ok) begin
      $display("FAIL %s: %s", test_label, what);
      $fatal(1, "FAIL %s", test_label);
    end
  endfunction

  function automatic int reg_index(logic [15:0] offset);
    for (int i = 0; i < CTRL_REG_COUNT; i++) begin
      if (CTRL_REG_OFFSET[i] == offset) return i;
    end
    return -1;
  endfunction

  task automatic finish();
    $display("PASS %s", test_label);
    $finish;
  endtask

  // AXI4-Lite master that drives at the falling edge and samples before the rising one
  class axil_master;
    virtual ctrl_axil_if vif;
    int unsigned max_wait = 200;

    function new(virtual ctrl_axil_if vif);
      this.vif = vif;
    endfunction

    task idle();
      vif.awvalid = 1'b0;
      vif.wvalid  = 1'b0;
      vif.bready  = 1'b0;
      vif.arvalid = 1'b0;
      vif.rready  = 1'b0;
      vif.awaddr  = '0;
      vif.wdata   = '0;
      vif.wstrb   = '0;
      vif.araddr  = '0;
    endtask

    // Wait for the falling edge and let combinational logic settle
    task settle();
      @(negedge vif.clk);
      #1;
    endtask

    task read(input logic [15:0] addr, output logic [31:0] data, output logic [1:0] resp);
      int unsigned cycles = 0;
      settle();
      vif.araddr  = addr;
      vif.arvalid = 1'b1;
      vif.rready  = 1'b1;
      #1;
      while (!vif.arready) begin
        settle();
        check(++cycles < max_wait, $sformatf("read 0x%04h accepted", addr));
        if (cycles >= max_wait) return;
      end
      settle();
      vif.arvalid = 1'b0;
      #1;
      while (!vif.rvalid) begin
        settle();
        check(++cycles < max_wait, $sformatf("read 0x%04h answered", addr));
        if (cycles >= max_wait) return;
      end
      data = vif.rdata;
      resp = vif.rresp;
      settle();
      vif.rready = 1'b0;
    endtask

    task write(input logic [15:0] addr, input logic [31:0] data, output logic [1:0] resp,
               input logic [3:0] strb = 4'hF);
      int unsigned cycles = 0;
      bit aw_done = 0;
      bit w_done = 0;
      settle();
      vif.awaddr  = addr;
      vif.awvalid = 1'b1;
      vif.wdata   = data;
      vif.wstrb   = strb;
      vif.wvalid  = 1'b1;
      vif.bready  = 1'b1;
      #1;
      while (!(aw_done && w_done)) begin
        if (vif.awready) aw_done = 1;
        if (vif.wready) w_done = 1;
        settle();
        if (aw_done) vif.awvalid = 1'b0;
        if (w_done) vif.wvalid = 1'b0;
        #1;
        check(++cycles < max_wait, $sformatf("write 0x%04h accepted", addr));
        if (cycles >= max_wait) return;
      end
      while (!vif.bvalid) begin
        settle();
        check(++cycles < max_wait, $sformatf("write 0x%04h answered", addr));
        if (cycles >= max_wait) return;
      end
      resp = vif.bresp;
      settle();
      vif.bready = 1'b0;
    endtask

    // Read and compare with an expected value
    task expect_read(logic [15:0] addr, logic [31:0] expected,
                     logic [1:0] expected_resp = RESP_OKAY);
      logic [31:0] data;
      logic [ 1:0] resp;
      read(addr, data, resp);
      check(resp === expected_resp, $sformatf(
            "read 0x%04h resp %0d, expected %0d", addr, resp, expected_resp));
      check(data === expected, $sformatf(
            "read 0x%04h = 0x%08h, expected 0x%08h", addr, data, expected));
    endtask

    task expect_write(logic [15:0] addr, logic [31:0] data, logic [1:0] expected_resp = RESP_OKAY,
                      logic [3:0] strb = 4'hF);
      logic [1:0] resp;
      write(addr, data, resp, strb);
      check(resp === expected_resp, $sformatf(
            "write 0x%04h resp %0d, expected %0d", addr, resp, expected_resp));
    endtask

    task read_value(logic [15:0] addr, output logic [31:0] data);
      logic [1:0] resp;
      read(addr, data, resp);
      check(resp === RESP_OKAY, $sformatf("read 0x%04h resp %0d", addr, resp));
    endtask
  endclass

  // Register model built from the register reference
  class reg_model;
    logic [31:0] value[CTRL_REG_COUNT];

    function new();
      for (int i = 0; i < CTRL_REG_COUNT; i++) value[i] = CTRL_REG_RESET[i];
    endfunction

    function logic [31:0] readable(int i);
      return CTRL_REG_RW[i] | CTRL_REG_RO[i] | CTRL_REG_W1C[i] | CTRL_REG_W1S[i];
    endfunction

    function logic [31:0] predict_read(int i);
      return value[i] & readable(i);
    endfunction

    function void predict_write(int i, logic [31:0] data);
      value[i] = (value[i] & ~CTRL_REG_RW[i]) | (data & CTRL_REG_RW[i]);
      value[i] = value[i] & ~(data & CTRL_REG_W1C[i]);
      value[i] = value[i] | (data & CTRL_REG_W1S[i]);
    endfunction

    function void set(logic [15:0] offset, logic [31:0] data);
      int i = reg_index(offset);
      if (i >= 0) value[i] = data;
    endfunction

    function logic [31:0] get(logic [15:0] offset);
      int i = reg_index(offset);
      return (i >= 0) ? value[i] : '0;
    endfunction
  endclass

endpackage
