// Context RAMs of one path

module mzp_reasm_ctxram #(
    parameter type state_t = logic [7:0],
    parameter int unsigned NUM_CTX = 256,
    parameter int unsigned NUM_STG = 3,
    parameter int unsigned NUM_HDR = 9,
    parameter bit HAS_BANK0 = 1'b1,
    parameter int unsigned RAM_ID_STATE = 0,
    parameter int unsigned RAM_ID_AUX = 1,
    localparam int unsigned AW = (NUM_CTX > 1) ? $clog2(NUM_CTX) : 1,
    localparam int unsigned SLOT_BITS = mzp_pkg::SLOT_BYTES * 8
) (
    input logic clk,
    input logic rst_n,

    // Read of the issue stage
    input logic          rd_en,
    input logic [AW-1:0] rd_ctx,

    // Writes of the context stage
    input logic                                wr_ctx_valid,
    input logic   [     AW-1:0]                wr_ctx,
    input logic                                st_wr,
    input state_t                              st_wdata,
    input logic   [NUM_STG-1:0]                stg_wr,
    input logic   [NUM_STG-1:0][SLOT_BITS-1:0] stg_wdata,
    input logic   [NUM_HDR-1:0]                hdr_wr,
    input logic   [NUM_HDR-1:0][SLOT_BITS-1:0] hdr_wdata,

    // Allocated chunks
    input logic                                                      slot_wr,
    input logic                           [mzp_reasm_pkg::CTX_W-1:0] slot_wr_ctx,
    input mzp_reasm_pkg::mzp_reasm_slot_t                            slot_wr_data,

    // Words of the context stage, two cycles after the read
    output logic                                                        rvalid,
    output state_t                                                      st,
    output logic                                                        st_uncorr,
    output mzp_reasm_pkg::mzp_reasm_slot_t                              slot,
    output logic                                                        slot_uncorr,
    output logic                           [NUM_STG-1:0][SLOT_BITS-1:0] stg,
    output logic                           [NUM_STG-1:0]                stg_uncorr,
    output logic                           [NUM_HDR-1:0][SLOT_BITS-1:0] hdr,
    output logic                           [NUM_HDR-1:0]                hdr_uncorr,

    input  mzp_pkg::mzp_ram_ctl_t ram_ctl,
    output mzp_pkg::mzp_ram_err_t ram_err  [2],
    output logic                  init_done
);

  import mzp_pkg::*;
  import mzp_reasm_pkg::*;

  localparam int unsigned STATE_W = $bits(state_t);
  localparam int unsigned SLOT_W = $bits(mzp_reasm_slot_t);
  localparam int unsigned NUM_AUX = 1 + NUM_STG + NUM_HDR;

  logic [AW-1:0] rd_ctx_q;
  logic fwd;
  logic fwd_old;

  logic [AW-1:0] wq_ctx;
  logic wq_st_wr;
  state_t wq_st;
  logic [NUM_STG-1:0] wq_stg_wr;
  logic [NUM_STG-1:0][SLOT_BITS-1:0] wq_stg;
  logic [NUM_HDR-1:0] wq_hdr_wr;
  logic [NUM_HDR-1:0][SLOT_BITS-1:0] wq_hdr;

  logic st_rvalid;
  state_t st_ram;
  logic st_ram_uncorr;
  logic unused_st_corr;
  logic st_init_done;

  logic slot_rvalid;
  mzp_reasm_slot_t slot_ram;
  logic slot_ram_uncorr;
  logic unused_slot_corr;

  logic [NUM_STG-1:0][SLOT_BITS-1:0] stg_ram;
  logic [NUM_STG-1:0] stg_rvalid;
  logic [NUM_STG-1:0] stg_ram_uncorr;
  logic [NUM_HDR-1:0][SLOT_BITS-1:0] hdr_ram;
  logic [NUM_HDR-1:0] hdr_rvalid;
  logic [NUM_HDR-1:0] hdr_ram_uncorr;

  logic [NUM_AUX-1:0] aux_init_done;
  mzp_ram_err_t aux_err[NUM_AUX];

  // Register the writes of the context stage
  // The context stage decides its writes late in the cycle, too late for the macros' write
  // enables, so the RAMs are written a cycle later. Both writes that a read can miss, the one of
  // the context stage and the registered one, are forwarded below.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wq_ctx <= '0;
      wq_st_wr <= 1'b0;
      wq_stg_wr <= '0;
      wq_hdr_wr <= '0;
    end else begin
      wq_ctx <= wr_ctx;
      wq_st_wr <= st_wr;
      wq_stg_wr <= stg_wr;
      wq_hdr_wr <= hdr_wr;
    end
  end

  always_ff @(posedge clk) begin
    wq_st  <= st_wdata;
    wq_stg <= stg_wdata;
    wq_hdr <= hdr_wdata;
  end

  // Register the scrub and injection commands once for every wrapper here
  logic ctl_scrub_tick;
  logic ctl_inj_valid;
  mzp_ram_ctl_t ctl_word;
  mzp_ram_ctl_t ram_ctl_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_scrub_tick <= 1'b0;
      ctl_inj_valid  <= 1'b0;
    end else begin
      ctl_scrub_tick <= ram_ctl.scrub_tick;
      ctl_inj_valid  <= ram_ctl.inj_valid;
    end
  end

  always_ff @(posedge clk) begin
    ctl_word <= ram_ctl;
  end

  always_comb begin
    ram_ctl_q = ctl_word;
    ram_ctl_q.init_start = ram_ctl.init_start;
    ram_ctl_q.scrub_tick = ctl_scrub_tick;
    ram_ctl_q.inj_valid = ctl_inj_valid;
  end

  // Remember whose words are on the RAM outputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rd_ctx_q <= '0;
    else if (rd_en) rd_ctx_q <= rd_ctx;
  end

  mzp_ram_tp #(
      .DATA_W (STATE_W),
      .DEPTH  (NUM_CTX),
      .RAM_ID (RAM_ID_STATE),
      .CTL_REG(1'b0)
  ) u_state (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_en      (wq_st_wr),
      .wr_addr    (wq_ctx),
      .wr_data    (wq_st),
      .rd_en      (rd_en),
      .rd_addr    (rd_ctx),
      .rvalid     (st_rvalid),
      .rdata      (st_ram),
      .rerr_corr  (unused_st_corr),
      .rerr_uncorr(st_ram_uncorr),
      .ctl        (ram_ctl_q),
      .err        (ram_err[0]),
      .init_done  (st_init_done)
  );

  mzp_ram_tp #(
      .DATA_W (SLOT_W),
      .DEPTH  (NUM_CTX),
      .RAM_ID (RAM_ID_AUX),
      .CTL_REG(1'b0),
      .MACRO  (NUM_CTX >= 64)
  ) u_slot (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_en      (slot_wr),
      .wr_addr    (AW'(slot_wr_ctx)),
      .wr_data    (slot_wr_data),
      .rd_en      (rd_en),
      .rd_addr    (rd_ctx),
      .rvalid     (slot_rvalid),
      .rdata      (slot_ram),
      .rerr_corr  (unused_slot_corr),
      .rerr_uncorr(slot_ram_uncorr),
      .ctl        (ram_ctl_q),
      .err        (aux_err[0]),
      .init_done  (aux_init_done[0])
  );

  for (genvar b = 0; b < NUM_STG; b++) begin : g_stg
    logic unused_corr;
    mzp_ram_tp #(
        .DATA_W (SLOT_BITS),
        .DEPTH  (NUM_CTX),
        .RAM_ID (RAM_ID_AUX),
        .CTL_REG(1'b0)
    ) u_stg (
        .clk        (clk),
        .rst_n      (rst_n),
        .wr_en      (wq_stg_wr[b]),
        .wr_addr    (wq_ctx),
        .wr_data    (wq_stg[b]),
        .rd_en      (rd_en),
        .rd_addr    (rd_ctx),
        .rvalid     (stg_rvalid[b]),
        .rdata      (stg_ram[b]),
        .rerr_corr  (unused_corr),
        .rerr_uncorr(stg_ram_uncorr[b]),
        .ctl        (ram_ctl_q),
        .err        (aux_err[1+b]),
        .init_done  (aux_init_done[1+b])
    );
  end

  for (genvar b = 0; b < NUM_HDR; b++) begin : g_hdr
    if (b == 0 && !HAS_BANK0) begin : g_none
      assign hdr_ram[b] = '0;
      assign hdr_rvalid[b] = 1'b1;
      assign hdr_ram_uncorr[b] = 1'b0;
      assign aux_err[1+NUM_STG+b] = '0;
      assign aux_init_done[1+NUM_STG+b] = 1'b1;

      a_no_bank0_write :
      assert property (@(posedge clk) disable iff (!rst_n) !hdr_wr[b]);
    end else begin : g_bank
      logic unused_corr;
      mzp_ram_tp #(
          .DATA_W (SLOT_BITS),
          .DEPTH  (NUM_CTX),
          .RAM_ID (RAM_ID_AUX),
          .CTL_REG(1'b0)
      ) u_hdr (
          .clk        (clk),
          .rst_n      (rst_n),
          .wr_en      (wq_hdr_wr[b]),
          .wr_addr    (wq_ctx),
          .wr_data    (wq_hdr[b]),
          .rd_en      (rd_en),
          .rd_addr    (rd_ctx),
          .rvalid     (hdr_rvalid[b]),
          .rdata      (hdr_ram[b]),
          .rerr_corr  (unused_corr),
          .rerr_uncorr(hdr_ram_uncorr[b]),
          .ctl        (ram_ctl_q),
          .err        (aux_err[1+NUM_STG+b]),
          .init_done  (aux_init_done[1+NUM_STG+b])
      );
    end
  end

  assign init_done = st_init_done && (&aux_init_done);

  // Report the first auxiliary RAM with an error
  always_comb begin
    ram_err[1] = '0;
    for (int i = NUM_AUX - 1; i >= 0; i--) begin
      if (aux_err[i].valid) ram_err[1] = aux_err[i];
    end
  end

  // Register the words, with the two newest writes forwarded
  // The macros' read data arrives late in the cycle, so the decoded words are registered and the
  // context stage works on them a cycle later. The RAM itself forwards a write of the read
  // cycle. The registered write and the context stage's write of the cycle after the read are
  // merged here, the newer first, so the context stage always sees the newest word.
  assign fwd = wr_ctx_valid && (wr_ctx == rd_ctx_q);
  assign fwd_old = (wq_ctx == rd_ctx_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rvalid <= 1'b0;
      st_uncorr <= 1'b0;
      slot_uncorr <= 1'b0;
      stg_uncorr <= '0;
      hdr_uncorr <= '0;
    end else begin
      rvalid <= st_rvalid && slot_rvalid && (&stg_rvalid) && (&hdr_rvalid);
      st_uncorr <= st_ram_uncorr && !(fwd && st_wr) && !(fwd_old && wq_st_wr);
      slot_uncorr <= slot_ram_uncorr && !(slot_wr && (AW'(slot_wr_ctx) == rd_ctx_q));
      for (int b = 0; b < NUM_STG; b++) begin
        stg_uncorr[b] <= stg_ram_uncorr[b] && !(fwd && stg_wr[b]) && !(fwd_old && wq_stg_wr[b]);
      end
      for (int b = 0; b < NUM_HDR; b++) begin
        hdr_uncorr[b] <= hdr_ram_uncorr[b] && !(fwd && hdr_wr[b]) && !(fwd_old && wq_hdr_wr[b]);
      end
    end
  end

  always_ff @(posedge clk) begin
    st   <= (fwd && st_wr) ? st_wdata : (fwd_old && wq_st_wr) ? wq_st : st_ram;
    slot <= (slot_wr && (AW'(slot_wr_ctx) == rd_ctx_q)) ? slot_wr_data : slot_ram;
    for (int b = 0; b < NUM_STG; b++) begin
      stg[b] <= (fwd && stg_wr[b]) ? stg_wdata[b] : (fwd_old && wq_stg_wr[b]) ? wq_stg[b] : stg_ram[b];
    end
    for (int b = 0; b < NUM_HDR; b++) begin
      hdr[b] <= (fwd && hdr_wr[b]) ? hdr_wdata[b] : (fwd_old && wq_hdr_wr[b]) ? wq_hdr[b] : hdr_ram[b];
    end
  end

  // Assertions
  a_wr_range :
  assert property (@(posedge clk) disable iff (!rst_n) wr_ctx_valid |-> 32'(wr_ctx) < NUM_CTX);
  a_rd_range :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> 32'(rd_ctx) < NUM_CTX);
  a_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n) slot_wr |-> 32'(slot_wr_ctx) < NUM_CTX);
  a_wr_with_ctx :
  assert property (@(posedge clk) disable iff (!rst_n)
      (st_wr || (|stg_wr) || (|hdr_wr)) |-> wr_ctx_valid);

endmodule
