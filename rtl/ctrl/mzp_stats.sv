// Statistics engine

module mzp_stats #(
    parameter type csr_req_t = mzp_pkg::mzp_csr_req_t,
    parameter type csr_rsp_t = mzp_pkg::mzp_csr_rsp_t,
    parameter type upd_t = mzp_stats_pkg::mzp_stat_upd_t,
    parameter type evt_t = mzp_pkg::mzp_stat_evt_t,
    parameter type merged_t = mzp_stats_pkg::mzp_stat_merged_t,
    parameter int unsigned NUM_SRC = mzp_stats_pkg::NUM_TAPS,
    parameter int unsigned SRC_DEPTH = 8,
    parameter int unsigned NUM_EVT = mzp_stats_pkg::NUM_EVT,
    parameter int unsigned RAM_ID_BASE = mzp_pkg::RAMID_STATS_BASE
) (
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    input  logic                                                  run,
    input  mzp_pkg::mzp_ram_ctl_t                                 ram_ctl,
    output mzp_pkg::mzp_ram_err_t [mzp_stats_pkg::STAT_BANKS-1:0] ram_err,
    output logic                                                  init_done,
    input  csr_req_t                                              csr_req,
    output csr_rsp_t                                              csr_rsp,
    output logic                  [         mzp_pkg::NUM_IRQ-1:0] irq_evt,

    // Counter updates, one per source and cycle, never held back
    input logic [NUM_SRC-1:0] upd_valid,
    input upd_t [NUM_SRC-1:0] upd,

    // Unit counter events, one per counter and cycle, never held back
    input evt_t [NUM_EVT-1:0] evt
);

  import mzp_pkg::*;
  import mzp_stats_pkg::*;

  localparam int unsigned OFFSET_W = 12;
  localparam int unsigned BLOCK_MSB = CSR_ADDR_W - 1;
  localparam int unsigned BLOCK_LSB = CSR_ADDR_W - 4;
  localparam int unsigned BANKS = STAT_BANKS;
  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned WORD_AW = $clog2(STAT_BANK_WORDS);
  localparam int unsigned SRC_W = (NUM_SRC > 1) ? $clog2(NUM_SRC) : 1;
  localparam int unsigned EVT_CW = $clog2(NUM_EVT + 1);

  // Register offsets
  localparam logic [OFFSET_W-1:0] REG_STAT_READ = 12'h000;
  localparam logic [OFFSET_W-1:0] REG_STAT_STATUS = 12'h004;
  localparam logic [OFFSET_W-1:0] REG_STAT_PACKETS_LO = 12'h008;
  localparam logic [OFFSET_W-1:0] REG_STAT_PACKETS_HI = 12'h00C;
  localparam logic [OFFSET_W-1:0] REG_STAT_BYTES_LO = 12'h010;
  localparam logic [OFFSET_W-1:0] REG_STAT_BYTES_HI = 12'h014;
  localparam logic [OFFSET_W-1:0] REG_STAT_LOST = 12'h020;
  localparam logic [OFFSET_W-1:0] REG_STAT_BAD_INDEX = 12'h024;

  // Field positions
  localparam int unsigned READ_CLEAR_BIT = 16;

  logic [NUM_SRC-1:0] src_push;
  logic [NUM_SRC-1:0] src_ready;
  logic [NUM_SRC-1:0] src_valid;
  logic [NUM_SRC-1:0] src_pop;
  upd_t [NUM_SRC-1:0] src_head;
  logic [NUM_SRC-1:0][$clog2(SRC_DEPTH+1)-1:0] src_count;
  logic [NUM_SRC-1:0] in_map;

  logic [BANKS-1:0][SRC_W-1:0] pointer;
  logic [BANKS-1:0] bank_valid;
  logic [BANKS-1:0][SRC_W-1:0] bank_pick;
  logic [BANKS-1:0] bank_sw;
  logic [BANKS-1:0] bank_merged;
  logic [BANKS-1:0][WORD_AW-1:0] bank_addr;
  logic [BANKS-1:0][STAT_PEND_PKTS_W-1:0] bank_packets;
  logic [BANKS-1:0][STAT_PEND_BYTES_W-1:0] bank_bytes;
  logic merged_valid;
  logic merged_ready;
  merged_t merged;
  logic [EVT_CW-1:0] overflow_now;
  logic [BANKS-1:0] bank_init_done;
  logic [BANKS-1:0] bank_read_valid;
  logic [BANKS-1:0][63:0] bank_read_packets;
  logic [BANKS-1:0][63:0] bank_read_bytes;
  logic [BANKS-1:0] bank_read_err;

  logic [STAT_INDEX_W-1:0] read_index;
  logic read_clear;
  logic read_pending;
  logic read_busy;
  logic read_in_flight;
  logic read_failed;
  logic [63:0] snap_packets;
  logic [63:0] snap_bytes;
  logic [CSR_DATA_W-1:0] lost;
  logic [CSR_DATA_W-1:0] bad_index;

  logic csr_sel;
  logic csr_hit;
  logic csr_err;
  logic [CSR_DATA_W-1:0] csr_rdata;
  logic [OFFSET_W-1:0] offset;
  logic write;
  logic start_read;
  logic [$clog2(NUM_SRC+1)-1:0] lost_now;
  logic [$clog2(NUM_SRC+1)-1:0] bad_now;

  assign csr_sel = csr_req.valid && (csr_req.addr[BLOCK_MSB:BLOCK_LSB] == CSR_BLK_STATS);
  assign offset  = {csr_req.addr[OFFSET_W-1:2], 2'b00};

  // Decode and read, refusing a new read while one is in progress
  always_comb begin
    csr_hit   = 1'b1;
    csr_err   = 1'b0;
    csr_rdata = '0;
    case (offset)
      REG_STAT_READ: csr_rdata = 32'(read_index);
      REG_STAT_STATUS: csr_rdata = {30'd0, read_failed, read_busy};
      REG_STAT_PACKETS_LO: csr_rdata = snap_packets[31:0];
      REG_STAT_PACKETS_HI: csr_rdata = snap_packets[63:32];
      REG_STAT_BYTES_LO: csr_rdata = snap_bytes[31:0];
      REG_STAT_BYTES_HI: csr_rdata = snap_bytes[63:32];
      REG_STAT_LOST: csr_rdata = lost;
      REG_STAT_BAD_INDEX: csr_rdata = bad_index;
      default: csr_hit = 1'b0;
    endcase
    if (csr_req.we && offset == REG_STAT_READ && read_busy) csr_err = 1'b1;
  end

  assign write = csr_sel && csr_req.we && csr_hit && !csr_err;

  // Answer one cycle after the request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_rsp <= '0;
    end else begin
      csr_rsp <= '0;
      if (csr_sel) begin
        csr_rsp.ack <= 1'b1;
        csr_rsp.err <= !csr_hit || csr_err;
        if (!csr_req.we && csr_hit && !csr_err) csr_rsp.rdata <= csr_rdata;
      end
    end
  end

  assign irq_evt = '0;
  assign start_read = write && (offset == REG_STAT_READ);
  assign read_busy = read_pending || (|bank_sw) || (|bank_read_valid) || read_in_flight;

  // Queue each source's updates, and count those that find the queue full or leave the map
  for (genvar i = 0; i < NUM_SRC; i++) begin : g_src
    assign in_map[i]   = upd[i].index < STAT_INDEX_END;
    assign src_push[i] = upd_valid[i] && in_map[i] && src_ready[i];

    mzp_fifo #(
        .T    (upd_t),
        .DEPTH(SRC_DEPTH)
    ) u_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (src_push[i]),
        .in_ready (src_ready[i]),
        .in_data  (upd[i]),
        .out_valid(src_valid[i]),
        .out_ready(src_pop[i]),
        .out_data (src_head[i]),
        .count    (src_count[i])
    );
  end

  always_comb begin
    lost_now = '0;
    bad_now  = '0;
    for (int i = 0; i < NUM_SRC; i++) begin
      if (upd_valid[i] && !in_map[i]) bad_now = bad_now + 1'b1;
      if (upd_valid[i] && in_map[i] && !src_ready[i]) lost_now = lost_now + 1'b1;
    end
  end

  // Merge the unit events into one stream of counter updates
  mzp_stats_merge #(
      .evt_t   (evt_t),
      .merged_t(merged_t),
      .NUM_EVT (NUM_EVT)
  ) u_merge (
      .clk      (clk),
      .rst_n    (rst_n),
      .evt      (evt),
      .out_valid(merged_valid),
      .out_ready(merged_ready),
      .out      (merged),
      .overflow (overflow_now)
  );

  // Give each bank to the software read, else to its sources round robin, else to the merged
  // unit events. The port taps go first because their queues are short, and the pending counts
  // of the merge wait without loss.
  always_comb begin
    bank_valid  = '0;
    bank_pick   = '0;
    bank_sw     = '0;
    bank_merged = '0;
    src_pop     = '0;
    for (int b = 0; b < BANKS; b++) begin
      if (run && (&bank_init_done)) begin
        if (read_pending && read_index[WORD_AW+:BANK_W] == BANK_W'(b)) begin
          bank_sw[b] = 1'b1;
        end else begin
          for (int k = 2 * NUM_SRC - 1; k >= 0; k--) begin
            automatic int i = (k < NUM_SRC) ? k : k - NUM_SRC;
            if (src_valid[i] && src_head[i].index[WORD_AW+:BANK_W] == BANK_W'(b) &&
                k >= int'(pointer[b]) && k < int'(pointer[b]) + NUM_SRC) begin
              bank_valid[b] = 1'b1;
              bank_pick[b]  = SRC_W'(i);
            end
          end
          if (bank_valid[b]) begin
            src_pop[bank_pick[b]] = 1'b1;
          end else if (merged_valid && merged.index[WORD_AW+:BANK_W] == BANK_W'(b)) begin
            bank_merged[b] = 1'b1;
          end
        end
      end
    end
  end

  assign merged_ready = |bank_merged;

  // Select each bank's operation
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      bank_addr[b] = src_head[bank_pick[b]].index[WORD_AW-1:0];
      bank_packets[b] = STAT_PEND_PKTS_W'(src_head[bank_pick[b]].count);
      bank_bytes[b] = STAT_PEND_BYTES_W'(src_head[bank_pick[b]].bytes);
      if (bank_sw[b]) begin
        bank_addr[b] = read_index[WORD_AW-1:0];
        bank_packets[b] = '0;
        bank_bytes[b] = '0;
      end else if (bank_merged[b]) begin
        bank_addr[b] = merged.index[WORD_AW-1:0];
        bank_packets[b] = merged.packets;
        bank_bytes[b] = merged.bytes;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pointer <= '0;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        if (bank_valid[b]) begin
          pointer[b] <= (32'(bank_pick[b]) == NUM_SRC - 1) ? '0 : bank_pick[b] + 1'b1;
        end
      end
    end
  end

  // Counter banks
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    mzp_stats_bank #(
        .WORDS  (STAT_BANK_WORDS),
        .PKTS_W (STAT_PEND_PKTS_W),
        .BYTES_W(STAT_PEND_BYTES_W),
        .RAM_ID (RAM_ID_BASE + b)
    ) u_bank (
        .clk(clk),
        .rst_n(rst_n),
        .upd_valid(bank_valid[b] || bank_sw[b] || bank_merged[b]),
        .upd_addr(bank_addr[b]),
        .upd_packets(bank_packets[b]),
        .upd_bytes(bank_bytes[b]),
        .upd_read(bank_sw[b]),
        .upd_clear(bank_sw[b] && read_clear),
        .read_valid(bank_read_valid[b]),
        .read_packets(bank_read_packets[b]),
        .read_bytes(bank_read_bytes[b]),
        .read_err(bank_read_err[b]),
        .ram_ctl(ram_ctl),
        .ram_err(ram_err[b]),
        .init_done(bank_init_done[b])
    );
  end

  assign init_done = &bank_init_done;

  // Track the software read from its request to its snapshot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_index     <= '0;
      read_clear     <= 1'b0;
      read_pending   <= 1'b0;
      read_in_flight <= 1'b0;
      read_failed    <= 1'b0;
      snap_packets   <= '0;
      snap_bytes     <= '0;
      lost           <= '0;
      bad_index      <= '0;
    end else begin
      if (start_read) begin
        read_index  <= csr_req.wdata[STAT_INDEX_W-1:0];
        read_clear  <= csr_req.wdata[READ_CLEAR_BIT];
        read_failed <= 1'b0;
        if (csr_req.wdata[STAT_INDEX_W-1:0] < STAT_INDEX_END) begin
          read_pending <= 1'b1;
        end else begin
          read_failed <= 1'b1;
        end
      end
      if (|bank_sw) begin
        read_pending   <= 1'b0;
        read_in_flight <= 1'b1;
      end
      for (int b = 0; b < BANKS; b++) begin
        if (bank_read_valid[b]) begin
          read_in_flight <= 1'b0;
          read_failed    <= bank_read_err[b];
          snap_packets   <= bank_read_packets[b];
          snap_bytes     <= bank_read_bytes[b];
        end
      end
      if (lost != '1) lost <= lost + CSR_DATA_W'(lost_now) + CSR_DATA_W'(overflow_now);
      if (bad_index != '1) bad_index <= bad_index + CSR_DATA_W'(bad_now);
    end
  end

  // Assertions
  for (genvar i = 0; i < NUM_SRC; i++) begin : g_assert_src
    a_source_room :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(src_push[i] && !src_ready[i]) && 32'(src_count[i]) <= SRC_DEPTH);
  end
  a_rsp_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) csr_rsp.ack |=> !csr_rsp.ack);
  a_one_software_read :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(bank_sw));
  a_pop_has_entry :
  assert property (@(posedge clk) disable iff (!rst_n) (src_pop & ~src_valid) == '0);
  a_one_pop_per_bank :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      src_pop
  ) == $countones(
      bank_valid
  ));
  a_read_completes :
  assert property (@(posedge clk) disable iff (!rst_n) |bank_sw |-> ##[1:6] (|bank_read_valid));
  a_no_update_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) |(bank_valid | bank_merged) |-> init_done);
  a_one_operation_per_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((bank_valid & bank_merged) | (bank_sw & bank_merged) | (bank_sw & bank_valid)) == '0);
  a_merged_in_map :
  assert property (@(posedge clk) disable iff (!rst_n) merged_valid |-> merged.index < STAT_INDEX_END);

endmodule
