// Two-port RAM with SECDED

module mzp_ram_tp #(
    parameter int unsigned DATA_W = 32,
    parameter int unsigned DEPTH = 64,
    parameter int unsigned RAM_ID = 0,
    // Register the codeword ahead of the decoder for macros too slow to decode in their own cycle.
    // Read data, forwarded data and error flags then come two cycles after the request.
    parameter bit READ_REG = 1'b0,
    // Register the scrub and injection commands in the wrapper. Clear it where the caller
    // registers one copy of the commands for several wrappers.
    parameter bit CTL_REG = 1'b1,
    // Hold the array in macros even where it is small enough for flops, because macros are
    // denser than flops at a few thousand bits
    parameter bit MACRO = 1'b0,
    // Forward a write to a read of the same address in the same cycle. Clear it where the caller
    // never reads the word it writes, which drops a word of flops.
    parameter bit FORWARD = 1'b1,
    localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               wr_en,
    input  logic                  [    AW-1:0] wr_addr,
    input  logic                  [DATA_W-1:0] wr_data,
    input  logic                               rd_en,
    input  logic                  [    AW-1:0] rd_addr,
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
  localparam bit FLOPS = !MACRO && use_flops(DEPTH, CODE_W);
  localparam mzp_sram_shape_t SHAPE = pick_2p(DEPTH, CODE_W);
  localparam int unsigned INIT_DEPTH = (FLOPS || DEPTH < SHAPE.depth) ? DEPTH : SHAPE.depth;
  localparam int unsigned READ_LATENCY = 1 + 32'(READ_REG);
  // A one-word array in flops is read straight from them, and they already hold a write of the
  // read cycle
  localparam bit ONE_WORD = FLOPS && (DEPTH == 1);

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
  logic mem_wr_en;
  logic [AW-1:0] mem_wr_addr;
  logic [CODE_W-1:0] mem_wr_data;
  logic mem_rd_en;
  logic [AW-1:0] mem_rd_addr;
  logic [CODE_W-1:0] mem_rd_data;
  logic [CODE_W-1:0] dec_code;
  logic [DATA_W-1:0] dec_data;
  logic [CODE_W-1:0] dec_fixed;
  logic dec_corr;
  logic dec_uncorr;

  logic rd_q;
  logic [AW-1:0] rd_addr_q;
  logic forward_q;
  logic [DATA_W-1:0] forward_data_q;
  logic dec_rd;
  logic [AW-1:0] dec_rd_addr;
  logic dec_forward;
  logic [DATA_W-1:0] dec_forward_data;

  // Functional accesses wait for initialization
  assign func_rd = rd_en && !init_active;
  assign func_wr = wr_en && !init_active;

  mzp_ram_maint #(
      .DATA_W     (DATA_W),
      .DEPTH      (DEPTH),
      .RAM_ID     (RAM_ID),
      .SINGLE_PORT(1'b0),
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
      .func_rd_addr    (rd_addr),
      .func_wr         (func_wr),
      .func_wr_addr    (wr_addr),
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
      .data(wr_data),
      .code(enc_code)
  );

  // Pick the write of this cycle
  always_comb begin
    mem_wr_en   = func_wr || maint_wr || init_active;
    mem_wr_addr = wr_addr;
    mem_wr_data = enc_code;
    if (init_active) begin
      mem_wr_addr = init_addr;
      mem_wr_data = '0;
    end else if (!func_wr) begin
      mem_wr_addr = maint_wr_addr;
      mem_wr_data = maint_wr_code;
    end
  end

  // Pick the read of this cycle
  assign mem_rd_en   = func_rd || maint_rd;
  assign mem_rd_addr = func_rd ? rd_addr : maint_rd_addr;

  // Hold the codewords in flops or in macros
  generate
    if (FLOPS) begin : g_flops
      logic [CODE_W-1:0] mem[DEPTH];

      // Write one word
      always_ff @(posedge clk) begin
        if (mem_wr_en) mem[mem_wr_addr] <= mem_wr_data;
      end

      // Read one word
      if (ONE_WORD) begin : g_word
        logic unused_rd;
        assign unused_rd   = mem_rd_en ^ mem_rd_addr[0];
        assign mem_rd_data = mem[0];
      end else begin : g_array
        always_ff @(posedge clk) begin
          if (mem_rd_en) mem_rd_data <= mem[mem_rd_addr];
        end
      end

    end else begin : g_macros
      mzp_ram_tp_store #(
          .WIDTH(CODE_W),
          .DEPTH(DEPTH)
      ) u_store (
          .clk        (clk),
          .wr_en      (mem_wr_en),
          .wr_all_rows(init_active),
          .wr_addr    (mem_wr_addr),
          .wr_data    (mem_wr_data),
          .rd_en      (mem_rd_en),
          .rd_addr    (mem_rd_addr),
          .rd_data    (mem_rd_data)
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
      if (func_rd) rd_addr_q <= rd_addr;
    end
  end

  // Forward a same-cycle write
  generate
    if (FORWARD && !ONE_WORD) begin : g_forward
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          forward_q      <= 1'b0;
          forward_data_q <= '0;
        end else begin
          forward_q <= func_rd && func_wr && (rd_addr == wr_addr);
          if (func_rd && func_wr) forward_data_q <= wr_data;
        end
      end
    end else if (ONE_WORD) begin : g_word_forward
      assign forward_q = 1'b0;
      assign forward_data_q = '0;
    end else begin : g_no_forward
      assign forward_q = 1'b0;
      assign forward_data_q = '0;

      a_no_collision :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(func_rd && func_wr && (rd_addr == wr_addr)))
      else $error("mzp_ram_tp %0d: read of the address written in the same cycle", RAM_ID);
    end
  endgenerate

  // Give the decoder a cycle of its own when asked
  generate
    if (READ_REG) begin : g_read_reg
      logic mem_rd_q;
      logic [CODE_W-1:0] code_q;

      // Register the codeword of a read from either source, and delay the forwarded word with it
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          mem_rd_q         <= 1'b0;
          dec_rd           <= 1'b0;
          dec_rd_addr      <= '0;
          dec_forward      <= 1'b0;
          dec_forward_data <= '0;
        end else begin
          mem_rd_q    <= mem_rd_en;
          dec_rd      <= rd_q;
          dec_forward <= forward_q;
          if (rd_q) begin
            dec_rd_addr      <= rd_addr_q;
            dec_forward_data <= forward_data_q;
          end
        end
      end

      always_ff @(posedge clk) begin
        if (mem_rd_q) code_q <= mem_rd_data;
      end

      assign dec_code = code_q;
    end else begin : g_read_direct
      assign dec_code = mem_rd_data;
      assign dec_rd = rd_q;
      assign dec_rd_addr = rd_addr_q;
      assign dec_forward = forward_q;
      assign dec_forward_data = forward_data_q;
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
  assign rdata = dec_forward ? dec_forward_data : dec_data;
  assign rerr_corr = dec_rd && !dec_forward && dec_corr;
  assign rerr_uncorr = dec_rd && !dec_forward && dec_uncorr;

  // Report errors of functional and scrub reads
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err <= '0;
    end else begin
      err.valid  <= ((dec_rd && !dec_forward) || scrub_check) && (dec_corr || dec_uncorr);
      err.uncorr <= dec_uncorr;
      err.addr   <= 24'(dec_rd ? dec_rd_addr : scrub_check_addr);
    end
  end

  // Assertions
  a_no_access_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) init_active |-> !rd_en && !wr_en)
  else $error("mzp_ram_tp %0d: access during initialization", RAM_ID);
  a_wr_addr_range :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en |-> (32'(wr_addr) < DEPTH));
  a_rd_addr_range :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> (32'(rd_addr) < DEPTH));
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({rd_en, wr_en, ctl}));
  a_read_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(dec_rd && scrub_check));
  a_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n) func_rd |-> ##READ_LATENCY rvalid);

endmodule
