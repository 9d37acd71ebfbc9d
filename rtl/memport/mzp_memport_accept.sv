// Memory port read acceptance

module mzp_memport_accept #(
    parameter type CHUNK_RD_T = mzp_pkg::mzp_chunk_rd_t,
    parameter type RING_RD_T = mzp_pkg::mzp_ring_rd_t,
    parameter int unsigned SLOT_W = 8,
    parameter int unsigned RING_SLOTS = 2,
    localparam int unsigned NUM_CHANNELS = 2,
    localparam int unsigned NUM_STREAMS = mzp_pkg::NUM_RD_SRC,
    localparam int unsigned NUM_REQUESTERS = NUM_STREAMS + 1,
    localparam int unsigned ADDR_W = mzp_pkg::MEM_ADDR_W
) (
    input logic clk,
    input logic rst_n,
    input logic run,
    input logic [NUM_CHANNELS-1:0][ADDR_W-1:0] chunk_base,
    input logic [NUM_CHANNELS-1:0][ADDR_W-1:0] ring_base,

    // Requesters
    input  logic      [NUM_STREAMS-1:0] chunk_rd_valid,
    output logic      [NUM_STREAMS-1:0] chunk_rd_ready,
    input  CHUNK_RD_T                   chunk_rd      [NUM_STREAMS],
    input  logic                        ring_rd_valid,
    output logic                        ring_rd_ready,
    input  RING_RD_T                    ring_rd,

    // Landing space of the reorder buffer and of the ring slots
    output logic [ NUM_STREAMS-1:0][       1:0] request_len,
    input  logic [ NUM_STREAMS-1:0]             land_ok,
    input  logic [ NUM_STREAMS-1:0][SLOT_W-1:0] land_slot,
    input  logic [NUM_CHANNELS-1:0][       1:0] ring_used,
    input  logic [NUM_CHANNELS-1:0]             ring_tail,
    output logic [NUM_CHANNELS-1:0]             reserve_valid,
    output logic [NUM_CHANNELS-1:0][       1:0] grant_index,

    // Accepted read of each channel
    output logic [NUM_CHANNELS-1:0]             accept,
    input  logic [NUM_CHANNELS-1:0]             chan_rd_ready,
    output logic [NUM_CHANNELS-1:0][ADDR_W-1:0] chan_rd_addr,
    output logic [NUM_CHANNELS-1:0][       1:0] chan_rd_len,
    output logic [NUM_CHANNELS-1:0]             chan_rd_ring,
    output logic [NUM_CHANNELS-1:0][       1:0] chan_rd_stream,
    output logic [NUM_CHANNELS-1:0][SLOT_W-1:0] chan_rd_slot
);

  import mzp_pkg::*;

  localparam int unsigned REQ_RING = NUM_STREAMS;

  logic [NUM_CHANNELS-1:0][NUM_REQUESTERS-1:0] candidate;
  logic [NUM_CHANNELS-1:0][NUM_REQUESTERS-1:0] grant;
  logic [NUM_CHANNELS-1:0][1:0] rr_q;
  CHUNK_RD_T granted_rd[NUM_CHANNELS];
  logic [NUM_CHANNELS-1:0][1:0] granted_len;
  logic [NUM_CHANNELS-1:0][SLOT_W-1:0] granted_slot;

  // Find the requesters of each channel that have landing space
  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      request_len[s] = chunk_rd[s].last_beat - chunk_rd[s].first_beat;
    end
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        candidate[c][s] = chunk_rd_valid[s] && (chunk_rd[s].chunk[0] == 1'(c)) && land_ok[s];
      end
      candidate[c][REQ_RING] = ring_rd_valid && (ring_rd.chan == 1'(c)) &&
          (ring_used[c] < 2'(RING_SLOTS));
    end
  end

  // Accept one read per channel, round robin over the requesters
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      grant[c] = '0;
      grant_index[c] = '0;
      for (int k = NUM_REQUESTERS - 1; k >= 0; k--) begin
        automatic logic [1:0] r = rr_q[c] + 2'(k);
        if (candidate[c][r]) begin
          grant[c] = '0;
          grant[c][r] = 1'b1;
          grant_index[c] = r;
        end
      end
      accept[c] = run && chan_rd_ready[c] && (grant[c] != '0);
      if (!accept[c]) grant[c] = '0;
      reserve_valid[c] = accept[c] && (grant_index[c] != 2'(REQ_RING));
    end
  end

  always_comb begin
    chunk_rd_ready = '0;
    ring_rd_ready  = 1'b0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      chunk_rd_ready = chunk_rd_ready | grant[c][NUM_STREAMS-1:0];
      ring_rd_ready  = ring_rd_ready | grant[c][REQ_RING];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (accept[c]) rr_q[c] <= grant_index[c] + 1'b1;
      end
    end
  end

  // Build the read of each channel
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      granted_rd[c]   = chunk_rd[0];
      granted_len[c]  = request_len[0];
      granted_slot[c] = land_slot[0];
      for (int s = 1; s < NUM_STREAMS; s++) begin
        if (grant_index[c] == 2'(s)) begin
          granted_rd[c]   = chunk_rd[s];
          granted_len[c]  = request_len[s];
          granted_slot[c] = land_slot[s];
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      chan_rd_ring[c]   = (grant_index[c] == 2'(REQ_RING));
      chan_rd_stream[c] = grant_index[c];
      if (chan_rd_ring[c]) begin
        chan_rd_addr[c] = ring_base[c] + ADDR_W'({ring_rd.ring_beat, 6'h00});
        chan_rd_len[c]  = '0;
        chan_rd_slot[c] = SLOT_W'(ring_tail[c]);
      end else begin
        chan_rd_addr[c] = chunk_base[c] + ADDR_W'({
          granted_rd[c].chunk[CHUNK_W-1:1], granted_rd[c].first_beat, 6'h00
        });
        chan_rd_len[c] = granted_len[c];
        chan_rd_slot[c] = granted_slot[c];
      end
    end
  end

  // Assertions
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_assert_chan
    a_one_grant :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant[c]));
    a_grant_ready :
    assert property (@(posedge clk) disable iff (!rst_n) accept[c] |-> run && chan_rd_ready[c]);
  end

endmodule
