// Buffer manager link table and chain walk

module mzp_bufmgr_link #(
    parameter mzp_pkg::mzp_cfg_t CFG = mzp_pkg::MZP_CFG_DEFAULT,
    parameter type LINK_RD_T = mzp_pkg::mzp_link_rd_t,
    parameter type LINK_RSP_T = mzp_pkg::mzp_link_rsp_t,
    parameter int unsigned RAM_ID = 0
) (
    input logic clk,
    input logic rst_n,
    input logic run,
    input mzp_pkg::mzp_ram_ctl_t ram_ctl,
    output mzp_pkg::mzp_ram_err_t ram_err[2],
    output logic init_done,

    // Link writes of allocation
    input logic link_wr,
    input mzp_pkg::mzp_chunk_t link_wr_chunk,
    input mzp_pkg::mzp_chunk_t link_wr_next,

    // Link reads of output segmentation
    input  logic      link_rd_valid,
    output logic      link_rd_ready,
    input  LINK_RD_T  link_rd,
    output logic      link_rsp_valid,
    output LINK_RSP_T link_rsp,

    // Chains to free
    input  logic                 free_valid,
    output logic                 free_ready,
    input  mzp_pkg::mzp_chunk_t  free_head,
    input  mzp_pkg::mzp_nchunk_t free_nchunks,

    // Chunks back to the channel caches
    output logic [1:0] ret_valid,
    input logic [1:0] ret_ready,
    output mzp_pkg::mzp_chunk_t ret_chunk[2],

    // Chunks lost to an uncorrectable link word
    output logic leak_valid,
    output logic [mzp_pkg::NCHUNK_W:0] leak_nchunks
);

  import mzp_pkg::*;

  localparam int unsigned BANK_DEPTH = CFG.num_chunks / 2;
  localparam int unsigned BANK_AW = $clog2(BANK_DEPTH);

  logic [1:0] bank_init_done;
  logic [1:0] rd_en;
  logic [BANK_AW-1:0] rd_addr[2];
  logic [1:0] bank_rvalid;
  mzp_chunk_t bank_rdata[2];
  logic [1:0] bank_uncorr;
  logic [1:0] bank_corr;

  logic seg_rd;
  logic seg_rd_q;
  logic seg_bank_q;
  logic [1:0] seg_stream_q;

  localparam int unsigned NUM_WALKS = 2;

  typedef enum logic [1:0] {
    WALK_IDLE,
    WALK_STEP,
    WALK_LINK
  } walk_state_e;

  walk_state_e walk_state[NUM_WALKS];
  mzp_chunk_t walk_cur[NUM_WALKS];
  logic walk_bank[NUM_WALKS];
  mzp_nchunk_t walk_left[NUM_WALKS];
  logic [NUM_WALKS-1:0] walk_lost;
  logic [NUM_WALKS-1:0] walk_wants;
  logic [NUM_WALKS-1:0] walk_reads;
  logic [NUM_WALKS-1:0] walk_step;
  logic free_to;

  // Link banks, one per channel, indexed by chunk >> 1
  for (genvar b = 0; b < 2; b++) begin : g_bank
    mzp_ram_tp #(
        .DATA_W(CHUNK_W),
        .DEPTH (BANK_DEPTH),
        .RAM_ID(RAM_ID + b)
    ) u_links (
        .clk        (clk),
        .rst_n      (rst_n),
        .wr_en      (link_wr && (link_wr_chunk[0] == 1'(b))),
        .wr_addr    (link_wr_chunk[BANK_AW:1]),
        .wr_data    (link_wr_next),
        .rd_en      (rd_en[b]),
        .rd_addr    (rd_addr[b]),
        .rvalid     (bank_rvalid[b]),
        .rdata      (bank_rdata[b]),
        .rerr_corr  (bank_corr[b]),
        .rerr_uncorr(bank_uncorr[b]),
        .ctl        (ram_ctl),
        .err        (ram_err[b]),
        .init_done  (bank_init_done[b])
    );
  end

  assign init_done = &bank_init_done;

  // Serve segmentation reads first, one per cycle
  assign link_rd_ready = run && init_done;
  assign seg_rd = link_rd_valid && link_rd_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_rd_q     <= 1'b0;
      seg_bank_q   <= 1'b0;
      seg_stream_q <= '0;
    end else begin
      seg_rd_q <= seg_rd;
      if (seg_rd) begin
        seg_bank_q   <= link_rd.chunk[0];
        seg_stream_q <= link_rd.stream;
      end
    end
  end

  // Register the response, since the read data crosses the macro array and its decoder
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_rsp_valid <= 1'b0;
      link_rsp       <= '0;
    end else begin
      link_rsp_valid <= seg_rd_q;
      if (seg_rd_q) begin
        link_rsp.stream <= seg_stream_q;
        link_rsp.next   <= bank_rdata[seg_bank_q];
        link_rsp.err    <= bank_uncorr[seg_bank_q];
      end
    end
  end

  // Two walks share the banks and the caches. Each takes two cycles per chunk,
  // because its next link is registered before it is used as an address.
  always_comb begin
    for (int w = 0; w < NUM_WALKS; w++) begin
      walk_wants[w] = (walk_state[w] == WALK_STEP);
      walk_reads[w] = walk_wants[w] && (walk_left[w] != NCHUNK_W'(1));
    end
    rd_en = '0;
    rd_addr[0] = link_rd.chunk[BANK_AW:1];
    rd_addr[1] = link_rd.chunk[BANK_AW:1];
    ret_valid = '0;
    ret_chunk[0] = walk_cur[0];
    ret_chunk[1] = walk_cur[0];
    if (seg_rd) rd_en[link_rd.chunk[0]] = 1'b1;
    for (int w = 0; w < NUM_WALKS; w++) begin
      logic bank;
      bank = walk_cur[w][0];
      // The first walk wins a bank or a cache that both want
      walk_step[w] = walk_wants[w] && !ret_valid[bank] && ret_ready[bank] &&
          !(walk_reads[w] && rd_en[bank]);
      if (walk_wants[w] && !ret_valid[bank] && !(walk_reads[w] && rd_en[bank])) begin
        ret_valid[bank] = 1'b1;
        ret_chunk[bank] = walk_cur[w];
      end
      if (walk_step[w] && walk_reads[w]) begin
        rd_en[bank]   = 1'b1;
        rd_addr[bank] = walk_cur[w][BANK_AW:1];
      end
    end
  end

  // Hand a freed chain to an idle walk
  assign free_ready = run && init_done && (walk_state[0] == WALK_IDLE || walk_state[1] == WALK_IDLE);
  assign free_to = (walk_state[0] == WALK_IDLE) ? 1'b0 : 1'b1;

  for (genvar w = 0; w < NUM_WALKS; w++) begin : g_walk
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        walk_state[w] <= WALK_IDLE;
        walk_cur[w]   <= '0;
        walk_bank[w]  <= 1'b0;
        walk_left[w]  <= '0;
        walk_lost[w]  <= 1'b0;
      end else begin
        walk_lost[w] <= 1'b0;
        case (walk_state[w])
          WALK_IDLE: begin
            if (free_valid && free_ready && (free_to == 1'(w)) && (free_nchunks != '0)) begin
              walk_state[w] <= WALK_STEP;
              walk_cur[w]   <= free_head;
              walk_left[w]  <= free_nchunks;
            end
          end
          WALK_STEP: begin
            // Read the successor in the cycle the chunk goes back, before it can be reused
            if (walk_step[w]) begin
              if (walk_left[w] == NCHUNK_W'(1)) begin
                walk_state[w] <= WALK_IDLE;
              end else begin
                walk_state[w] <= WALK_LINK;
                walk_bank[w]  <= walk_cur[w][0];
                walk_left[w]  <= walk_left[w] - 1'b1;
              end
            end
          end
          WALK_LINK: begin
            // An uncorrectable link loses the rest of the chain
            if (bank_uncorr[walk_bank[w]]) begin
              walk_state[w] <= WALK_IDLE;
              walk_lost[w]  <= 1'b1;
            end else begin
              walk_state[w] <= WALK_STEP;
              walk_cur[w]   <= bank_rdata[walk_bank[w]];
            end
          end
          default: walk_state[w] <= WALK_IDLE;
        endcase
      end
    end
  end

  assign leak_valid = |walk_lost;
  assign leak_nchunks = (walk_lost[0] ? (NCHUNK_W + 1)'(walk_left[0]) : '0) +
      (walk_lost[1] ? (NCHUNK_W + 1)'(walk_left[1]) : '0);

  // Assertions
  a_link_rsp_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(link_rsp_valid));
  a_errors_with_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((bank_corr | bank_uncorr) & ~bank_rvalid) == '0);
  for (genvar w = 0; w < NUM_WALKS; w++) begin : g_walk_assert
    a_link_data_returns :
    assert property (@(posedge clk) disable iff (!rst_n)
        walk_state[w] == WALK_LINK |-> bank_rvalid[walk_bank[w]]);
    a_ret_on_channel :
    assert property (@(posedge clk) disable iff (!rst_n) ret_valid[w] |-> ret_chunk[w][0] == 1'(w));
  end
  a_walks_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_state[0] != WALK_IDLE && walk_state[1] != WALK_IDLE |-> walk_cur[0] != walk_cur[1]);
  a_link_rd_stable :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      link_rd_valid && !link_rd_ready
  ) |-> link_rd_valid && $stable(
      link_rd
  ));

endmodule
