// Single-port RAM with SECDED

module mzp_ram_sp #(
    parameter int unsigned DATA_W = 32,
    parameter int unsigned DEPTH = 64,
    parameter int unsigned RAM_ID = 0,
    // Register the codeword ahead of the decoder for macros too slow to decode in their own cycle.
    // Read data and error flags then come two cycles after the request instead of one.
    parameter bit READ_REG = 1'b0,
    // Register the scrub and injection commands in the wrapper. Clear it where the caller
    // registers one copy of the commands for several wrappers.
    parameter bit CTL_REG = 1'b1,
    localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               req,
    input  logic                               we,
    input  logic                  [    AW-1:0] addr,
    input  logic                  [DATA_W-1:0] wdata,
    output logic                               rvalid,
    output logic                  [DATA_W-1:0] rdata,
    output logic                               rerr_corr,
    output logic                               rerr_uncorr,
    input  mzp_pkg::mzp_ram_ctl_t              ctl,
    output mzp_pkg::mzp_ram_err_t              err,
    output logic                               init_done
);

  import mzp_pkg::*;
  import mzp_sram_pkg::*;

  localparam int unsigned CHECK_W = mzp_ecc_bits(DATA_W);
  localparam int unsigned CODE_W = DATA_W + CHECK_W;
  localparam bit FLOPS = use_flops(DEPTH, CODE_W);
  localparam mzp_sram_shape_t SHAPE = pick_1p(DEPTH, CODE_W);
  localparam int unsigned INIT_DEPTH = (FLOPS || DEPTH < SHAPE.depth) ? DEPTH : SHAPE.depth;
  localparam int unsigned READ_LATENCY = 1 + 32'(READ_REG);

  logic init_active;
  logic [AW-1:0] init_addr;
  logic func_rd;
  logic func_wr;
  logic maint_rd;
  logic [AW-1:0] maint_rd_addr;
  logic maint_wr;
  logic [AW-1:0] maint_wr_addr;
  logic [CODE_W-1:0] maint_wr_code;
  logic scrub_check;
  logic [AW-1:0] scrub_check_addr;

  logic [CODE_W-1:0] enc_code;
  logic mem_en;
  logic mem_we;
  logic [AW-1:0] mem_addr;
  logic [CODE_W-1:0] mem_wdata;
  logic [CODE_W-1:0] mem_rdata;
  logic [CODE_W-1:0] dec_code;
  logic [DATA_W-1:0] dec_data;
  logic [CODE_W-1:0] dec_fixed;
  logic dec_corr;
  logic dec_uncorr;

  logic rd_q;
  logic [AW-1:0] rd_addr_q;
  logic dec_rd;
  logic [AW-1:0] dec_rd_addr;

  // Functional accesses wait for initialization
  assign func_rd = req && !we && !init_active;
  assign func_wr = req && we && !init_active;

  mzp_ram_maint #(
      .DATA_W     (DATA_W),
      .DEPTH      (DEPTH),
      .RAM_ID     (RAM_ID),
      .SINGLE_PORT(1'b1),
      .INIT_DEPTH (INIT_DEPTH),
      .READ_REG   (READ_REG),
      .CTL_REG    (CTL_REG)
  ) u_maint (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctl             (ctl),
      .init_active     (init_active),
      .init_done       (init_done),
      .init_addr       (init_addr),
      .func_rd         (func_rd),
      .func_rd_addr    (addr),
      .func_wr         (func_wr),
      .func_wr_addr    (addr),
      .maint_rd        (maint_rd),
      .maint_rd_addr   (maint_rd_addr),
      .maint_wr        (maint_wr),
      .maint_wr_addr   (maint_wr_addr),
      .maint_wr_code   (maint_wr_code),
      .rd_code         (dec_code),
      .rd_fixed        (dec_fixed),
      .rd_corr         (dec_corr),
      .scrub_check     (scrub_check),
      .scrub_check_addr(scrub_check_addr)
  );

  // Encode functional write data
  mzp_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data(wdata),
      .code(enc_code)
  );

  // Pick the access of this cycle
  always_comb begin
    mem_en   = 1'b0;
    mem_we   = 1'b0;
    mem_addr = addr;
    if (init_active) begin
      mem_en   = 1'b1;
      mem_we   = 1'b1;
      mem_addr = init_addr;
    end else if (func_rd || func_wr) begin
      mem_en = 1'b1;
      mem_we = func_wr;
    end else if (maint_wr) begin
      mem_en   = 1'b1;
      mem_we   = 1'b1;
      mem_addr = maint_wr_addr;
    end else if (maint_rd) begin
      mem_en   = 1'b1;
      mem_addr = maint_rd_addr;
    end
  end

  // Pick the write data by the functional write alone, which keeps the late maintenance grant
  // off the data pins.
  always_comb begin
    if (init_active) begin
      mem_wdata = '0;
    end else if (func_wr) begin
      mem_wdata = enc_code;
    end else begin
      mem_wdata = maint_wr_code;
    end
  end

  // Hold the codewords in flops or in macros
  generate
    if (FLOPS) begin : g_flops
      logic [CODE_W-1:0] mem[DEPTH];

      // Write or read one word
      always_ff @(posedge clk) begin
        if (mem_en && mem_we) begin
          mem[mem_addr] <= mem_wdata;
        end else if (mem_en) begin
          mem_rdata <= mem[mem_addr];
        end
      end

    end else begin : g_macros
      mzp_ram_sp_store #(
          .WIDTH(CODE_W),
          .DEPTH(DEPTH)
      ) u_store (
          .clk     (clk),
          .en      (mem_en),
          .we      (mem_we),
          .all_rows(init_active),
          .addr    (mem_addr),
          .wdata   (mem_wdata),
          .rdata   (mem_rdata)
      );
    end
  endgenerate

  // Track the functional read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_q      <= 1'b0;
      rd_addr_q <= '0;
    end else begin
      rd_q <= func_rd;
      if (func_rd) rd_addr_q <= addr;
    end
  end

  // Give the decoder a cycle of its own when asked
  generate
    if (READ_REG) begin : g_read_reg
      logic mem_rd_q;
      logic [CODE_W-1:0] code_q;

      // Register the codeword of a read from any source
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          mem_rd_q    <= 1'b0;
          dec_rd      <= 1'b0;
          dec_rd_addr <= '0;
        end else begin
          mem_rd_q <= mem_en && !mem_we;
          dec_rd   <= rd_q;
          if (rd_q) dec_rd_addr <= rd_addr_q;
        end
      end

      always_ff @(posedge clk) begin
        if (mem_rd_q) code_q <= mem_rdata;
      end

      assign dec_code = code_q;
    end else begin : g_read_direct
      assign dec_code = mem_rdata;
      assign dec_rd = rd_q;
      assign dec_rd_addr = rd_addr_q;
    end
  endgenerate

  mzp_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .code  (dec_code),
      .data  (dec_data),
      .fixed (dec_fixed),
      .corr  (dec_corr),
      .uncorr(dec_uncorr)
  );

  assign rvalid = dec_rd;
  assign rdata = dec_data;
  assign rerr_corr = dec_rd && dec_corr;
  assign rerr_uncorr = dec_rd && dec_uncorr;

  // Report errors of functional and scrub reads
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err <= '0;
    end else begin
      err.valid  <= (dec_rd || scrub_check) && (dec_corr || dec_uncorr);
      err.uncorr <= dec_uncorr;
      err.addr   <= 24'(dec_rd ? dec_rd_addr : scrub_check_addr);
    end
  end

  // Assertions
  a_no_access_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) init_active |-> !req)
  else $error("mzp_ram_sp %0d: access during initialization", RAM_ID);
  a_addr_range :
  assert property (@(posedge clk) disable iff (!rst_n) req |-> (32'(addr) < DEPTH));
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({req, ctl}));
  a_read_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(dec_rd && scrub_check));
  a_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n) func_rd |-> ##READ_LATENCY rvalid);

endmodule
