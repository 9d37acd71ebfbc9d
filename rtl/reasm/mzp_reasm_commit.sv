// Finish checks, chunk write issue and in-order commit

module mzp_reasm_commit #(
    parameter mzp_pkg::mzp_cfg_t CFG = mzp_pkg::MZP_CFG_DEFAULT,
    parameter type chunk_wr_t = mzp_pkg::mzp_chunk_wr_t,
    parameter type wr_rsp_t = mzp_pkg::mzp_wr_rsp_t,
    parameter type hdr_rec_t = mzp_pkg::mzp_hdr_rec_t,
    parameter int unsigned TAG_DEPTH = 64,
    parameter int unsigned RAM_ID = 0
) (
    input logic clk,
    input logic rst_n,

    // Finished packets of each path
    input logic fin_valid[mzp_reasm_pkg::NUM_PATHS],
    output logic fin_ready[mzp_reasm_pkg::NUM_PATHS],
    input mzp_reasm_pkg::mzp_reasm_fin_t fin[mzp_reasm_pkg::NUM_PATHS],
    input logic [mzp_reasm_pkg::MARK_W-1:0] fin_mark[mzp_reasm_pkg::NUM_PATHS],

    // Chunk writes of each path
    input logic path_wr_valid[mzp_reasm_pkg::NUM_PATHS],
    output logic path_wr_ready[mzp_reasm_pkg::NUM_PATHS],
    input mzp_reasm_pkg::mzp_reasm_wr_t path_wr[mzp_reasm_pkg::NUM_PATHS],
    input logic path_wr_valid1[mzp_reasm_pkg::NUM_PATHS],
    output logic path_wr_ready1[mzp_reasm_pkg::NUM_PATHS],
    input mzp_reasm_pkg::mzp_reasm_wr_t path_wr1[mzp_reasm_pkg::NUM_PATHS],
    input logic [mzp_reasm_pkg::MARK_W-1:0] path_wr_popped[mzp_reasm_pkg::NUM_PATHS],

    // Beat 0 of each committed packet, into its path's write queue
    input  logic                         path_beat0_room[mzp_reasm_pkg::NUM_PATHS],
    output logic                         path_beat0_push[mzp_reasm_pkg::NUM_PATHS],
    output mzp_reasm_pkg::mzp_reasm_wr_t beat0_wr,

    // Memory port, one write stream per channel
    output logic      chunk_wr_valid[2],
    input  logic      chunk_wr_ready[2],
    output chunk_wr_t chunk_wr      [2],
    input  logic      wr_rsp_valid  [2],
    input  wr_rsp_t   wr_rsp        [2],

    // Failed writes, by packet
    output logic                          [1:0] err_valid,
    output mzp_reasm_pkg::mzp_reasm_tag_t       err_tag  [2],

    // Chains to release
    output logic                  rel_valid,
    input  logic                  rel_ready,
    output mzp_pkg::mzp_release_t rel,

    // Committed header records
    output logic     hdr_rec_valid,
    input  logic     hdr_rec_ready,
    output hdr_rec_t hdr_rec,

    // Events for the counters
    output logic [1:0] drop_valid,
    output mzp_reasm_pkg::mzp_reasm_reason_e drop_reason[2],
    output logic [mzp_reasm_pkg::DLEN_W-1:0] drop_bytes[2],
    output logic commit_event,

    input  mzp_pkg::mzp_ram_ctl_t ram_ctl,
    output mzp_pkg::mzp_ram_err_t ram_err,
    output logic                  init_done
);

  import mzp_pkg::*;
  import mzp_reasm_pkg::*;

  localparam int unsigned DEPTH = CFG.commit_depth;
  localparam int unsigned SW = $clog2(DEPTH);
  localparam int unsigned NUM_SRC = NUM_PATHS + 1;
  localparam int unsigned SRC_NONE = NUM_PATHS;
  localparam int unsigned TCW = $clog2(TAG_DEPTH + 1);
  localparam int unsigned REC_W = $bits(mzp_hdr_rec_t);

  typedef struct packed {
    logic fin;
    logic [SW-1:0] slot;
    mzp_reasm_tag_t tag;
  } wtag_t;

  // A dropped chain, held until the packet's writes have left its path's queue
  typedef struct packed {
    mzp_release_t rel;
    logic behind;
    logic [PATH_W-1:0] path;
    logic [MARK_W-1:0] mark;
  } crel_t;

  typedef struct packed {
    mzp_reasm_tag_t tag;
    logic snap_valid;
    logic [MARK_W-1:0] snap0;
    logic [MARK_W-1:0] snap1;
    logic failed;
    mzp_chunk_t head;
    mzp_nchunk_t nchunks;
    logic [DLEN_W-1:0] len;
  } meta_t;

  // Give a write its strobes
  function automatic chunk_wr_t expand(mzp_reasm_cw_t w);
    chunk_wr_t out;
    out.data  = w.data;
    out.strb  = first_bytes(w.nbytes);
    out.beat  = w.beat;
    out.chunk = w.chunk;
    return out;
  endfunction

  function automatic logic err_hit(mzp_reasm_tag_t tag, logic [1:0] valid, mzp_reasm_tag_t tags[2]);
    return (valid[0] && (tags[0] == tag)) || (valid[1] && (tags[1] == tag));
  endfunction

  // ---------------------------------------------------------------------------
  // Finish stage 1: pick a path and add up the IPv4 header

  logic [1:0] fin_rr;
  logic [1:0] fin_pick;
  logic fin_any;
  logic f1_valid;
  logic f1_take;
  logic f1_advance;
  mzp_reasm_fin_t fin_sel;
  mzp_reasm_fin_t f1;
  logic [MARK_W-1:0] f1_mark;
  logic [3:0][18:0] sum_now;
  logic len_bad_now;
  logic [3:0][18:0] f1_sum;
  logic f1_len_bad;
  logic f1_hdr_fail;
  logic [20:0] sum_all;
  logic [16:0] fold1;
  logic [15:0] fold2;

  always_comb begin
    fin_any  = 1'b0;
    fin_pick = fin_rr;
    for (int i = NUM_PATHS - 1; i >= 0; i--) begin
      logic [1:0] p;
      p = 2'((32'(fin_rr) + 32'(i)) % NUM_PATHS);
      if (fin_valid[p]) begin
        fin_any  = 1'b1;
        fin_pick = p;
      end
    end
  end

  assign f1_take = fin_any && (!f1_valid || f1_advance);
  assign fin_sel = fin[fin_pick];

  always_comb begin
    for (int i = 0; i < NUM_PATHS; i++) fin_ready[i] = f1_take && (fin_pick == 2'(i));
  end

  // Add the header words the IHL covers, in four groups
  always_comb begin
    logic [5:0] words;
    words = 6'({fin_sel.hdr[3:0], 1'b0});
    for (int g = 0; g < 4; g++) begin
      sum_now[g] = '0;
      for (int w = 0; w < 8; w++) begin
        if (6'(g * 8 + w) < words) begin
          sum_now[g] = sum_now[g] +
              19'({fin_sel.hdr[8*(2*(g*8+w))+:8], fin_sel.hdr[8*(2*(g*8+w)+1)+:8]});
        end
      end
    end
  end

  assign len_bad_now = (DLEN_W'({fin_sel.hdr[3:0], 2'b00}) > fin_sel.len);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f1_valid <= 1'b0;
      fin_rr   <= '0;
    end else begin
      if (f1_take) begin
        f1_valid <= 1'b1;
        fin_rr   <= (fin_pick == 2'(NUM_PATHS - 1)) ? '0 : fin_pick + 1'b1;
      end else if (f1_advance) begin
        f1_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (f1_take) begin
      f1 <= fin_sel;
      f1.failed <= fin_sel.failed || err_hit(fin_sel.tag, err_valid, err_tag);
      f1_mark <= fin_mark[fin_pick];
      f1_sum <= sum_now;
      f1_len_bad <= len_bad_now;
    end else if (f1_valid && err_hit(f1.tag, err_valid, err_tag)) begin
      f1.failed <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Finish stage 2: commit or drop

  logic f1_failed_now;
  logic [SW:0] cq_wr;
  logic [SW:0] cq_rd;
  logic cq_full;
  logic beat0_room;
  logic crel_space_ok;
  logic f2_commit;
  logic f2_drop;
  meta_t meta[DEPTH];
  logic [DEPTH-1:0] meta_valid;
  logic [6:0] beat0_bytes;

  // Fold the group sums and check the IPv4 header of a line packet
  assign sum_all = 21'(f1_sum[0]) + 21'(f1_sum[1]) + 21'(f1_sum[2]) + 21'(f1_sum[3]);
  assign fold1 = 17'(sum_all[15:0]) + 17'(sum_all[20:16]);
  assign fold2 = fold1[15:0] + 16'(fold1[16]);
  assign f1_hdr_fail = (32'(f1.tag.path) == PATH_LINE) && (f1.hdr[7:4] == 4'd4) &&
      ((fold2 != 16'hFFFF) || f1_len_bad);

  assign f1_failed_now = f1.failed || err_hit(f1.tag, err_valid, err_tag);
  assign cq_full = (cq_wr - cq_rd) == (SW + 1)'(DEPTH);
  // Pick the room of the packet's own write queue
  always_comb begin
    case (f1.tag.path)
      PATH_W'(PATH_LINE): beat0_room = path_beat0_room[PATH_LINE];
      PATH_W'(PATH_FAB): beat0_room = path_beat0_room[PATH_FAB];
      default: beat0_room = path_beat0_room[PATH_PROC];
    endcase
  end

  assign f1_advance = f1_valid && !cq_full && beat0_room && crel_space_ok;
  assign f2_drop = f1_advance && f1_hdr_fail;
  assign f2_commit = f1_advance && !f1_hdr_fail;

  // Beat 0 carries the IH and the first 48 datagram bytes
  assign beat0_bytes = (f1.len >= DLEN_W'(MEM_STRB_W - IH_BYTES)) ? 7'(MEM_STRB_W) :
      7'(IH_BYTES) + 7'(f1.len);

  mzp_ih_t ih_out;
  always_comb begin
    ih_out = f1.ih_in;
    if (32'(f1.tag.path) == PATH_LINE) begin
      ih_out = '0;
      ih_out.cmd = CMD_INGRESS;
      ih_out.in_if = IF_W'(f1.tag.ctx);
    end
    ih_out.len = LEN_W'(f1.len);
    ih_out.src = (32'(f1.tag.path) == PATH_LINE) ? SRC_LINE :
        (32'(f1.tag.path) == PATH_FAB) ? SRC_FABRIC : SRC_PROC;
    ih_out.in_port = f1.in_port;
    ih_out.timestamp = f1.timestamp;
  end

  // Send beat 0 behind the packet's writes in its path's queue
  assign beat0_wr = '{
          wr: '{
              data: {f1.hdr[(MEM_STRB_W-IH_BYTES)*8-1:0], ih_out},
              nbytes: beat0_bytes,
              beat: 2'd0,
              chunk: f1.head
          },
          tag: f1.tag,
          beat0: 1'b1,
          slot: CQ_SLOT_W'(cq_wr[SW-1:0])
      };

  always_comb begin
    for (int p = 0; p < NUM_PATHS; p++) path_beat0_push[p] = f2_commit && (32'(f1.tag.path) == p);
  end

  // ---------------------------------------------------------------------------
  // Channel arbiters with an output register each

  logic [NUM_SRC-1:0] src_valid;
  mzp_reasm_wr_t src_wr[NUM_SRC];
  logic [SW-1:0] src_slot[NUM_SRC];
  logic [NUM_SRC-1:0] src_grant;
  logic [1:0][NUM_SRC-1:0] grant;
  logic [1:0][1:0] rr;
  logic [1:0] out_valid;
  chunk_wr_t out_wr[2];
  wtag_t out_tag[2];
  logic [1:0] load;
  logic [1:0] ch_free;
  logic [1:0] second;
  logic [1:0][1:0] second_src;
  logic [1:0] issued;
  logic [MARK_W-1:0] issued_count[2];
  logic [MARK_W-1:0] done_count[2];
  logic [1:0] tag_in_ready;
  logic [1:0] tag_out_valid;
  wtag_t tag_head[2];
  logic [TCW-1:0] tag_count[2];

  always_comb begin
    for (int s = 0; s < NUM_PATHS; s++) begin
      src_valid[s] = path_wr_valid[s];
      src_wr[s] = path_wr[s];
      src_slot[s] = SW'(path_wr[s].slot);
    end
    // Keep a fourth, idle source so that the two-bit round robin wraps by itself
    src_valid[SRC_NONE] = 1'b0;
    src_wr[SRC_NONE] = path_wr[0];
    src_slot[SRC_NONE] = '0;
  end

  // Round robin among the sources whose head goes to this channel
  always_comb begin
    logic [1:0] s;
    grant = '0;
    s = '0;
    for (int c = 0; c < 2; c++) begin
      load[c] = 1'b0;
      ch_free[c] = (!out_valid[c] || chunk_wr_ready[c]) && (32'(tag_count[c]) + 2 <= TAG_DEPTH);
      if (ch_free[c]) begin
        for (int i = NUM_SRC - 1; i >= 0; i--) begin
          s = 2'(rr[c] + 2'(i));
          if (src_valid[s] && (src_wr[s].wr.chunk[0] == 1'(c))) begin
            grant[c] = '0;
            grant[c][s] = 1'b1;
            load[c] = 1'b1;
          end
        end
      end
    end
    src_grant = grant[0] | grant[1];
  end

  // Let a path's second write take the channel its head left free
  always_comb begin
    second = '0;
    second_src = '0;
    for (int c = 0; c < 2; c++) begin
      for (int p = 0; p < NUM_PATHS; p++) begin
        if (ch_free[c] && !load[c] && grant[1-c][p] && path_wr_valid1[p] &&
            (path_wr1[p].wr.chunk[0] == 1'(c))) begin
          second[c] = 1'b1;
          second_src[c] = 2'(p);
        end
      end
    end
  end

  always_comb begin
    for (int s = 0; s < NUM_PATHS; s++) begin
      path_wr_ready[s] = src_grant[s];
      path_wr_ready1[s] = (second[0] && (second_src[0] == 2'(s))) ||
          (second[1] && (second_src[1] == 2'(s)));
    end
  end

  for (genvar c = 0; c < 2; c++) begin : g_chan
    logic [1:0] pick;
    always_comb begin
      pick = '0;
      for (int s = 0; s < NUM_SRC; s++) if (grant[c][s]) pick = 2'(s);
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        out_valid[c] <= 1'b0;
        rr[c] <= '0;
        out_tag[c] <= '0;
        issued_count[c] <= '0;
        done_count[c] <= '0;
      end else begin
        if (load[c]) begin
          out_valid[c] <= 1'b1;
          rr[c] <= pick + 1'b1;
          out_tag[c] <= '{fin: src_wr[pick].beat0, slot: src_slot[pick], tag: src_wr[pick].tag};
        end else if (second[c]) begin
          out_valid[c] <= 1'b1;
          out_tag[c] <= '{
              fin: path_wr1[second_src[c]].beat0,
              slot: SW'(path_wr1[second_src[c]].slot),
              tag: path_wr1[second_src[c]].tag
          };
        end else if (chunk_wr_ready[c]) begin
          out_valid[c] <= 1'b0;
        end
        issued_count[c] <= issued_count[c] + MARK_W'(issued[c]);
        done_count[c]   <= done_count[c] + MARK_W'(wr_rsp_valid[c]);
      end
    end

    always_ff @(posedge clk) begin
      if (load[c]) out_wr[c] <= expand(src_wr[pick].wr);
      else if (second[c]) out_wr[c] <= expand(path_wr1[second_src[c]].wr);
    end

    assign issued[c] = out_valid[c] && chunk_wr_ready[c];
    assign chunk_wr_valid[c] = out_valid[c];
    assign chunk_wr[c] = out_wr[c];

    // Responses return in issue order on each channel
    mzp_fifo #(
        .T    (wtag_t),
        .DEPTH(TAG_DEPTH)
    ) u_tags (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (issued[c]),
        .in_ready (tag_in_ready[c]),
        .in_data  (out_tag[c]),
        .out_valid(tag_out_valid[c]),
        .out_ready(wr_rsp_valid[c]),
        .out_data (tag_head[c]),
        .count    (tag_count[c])
    );

    assign err_valid[c] = wr_rsp_valid[c] && wr_rsp[c].err;
    assign err_tag[c]   = tag_head[c].tag;

    // Compare against a copy, which both simulators sample alike for a wide struct
    chunk_wr_t held_wr_q;
    logic held_q;
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) held_q <= 1'b0;
      else held_q <= out_valid[c] && !chunk_wr_ready[c];
    end
    always_ff @(posedge clk) held_wr_q <= out_wr[c];

    a_wr_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        held_q |-> out_valid[c] && (out_wr[c] == held_wr_q));
  end

  // ---------------------------------------------------------------------------
  // Commit queue

  logic rec_wr;
  mzp_hdr_rec_t rec_wdata;
  logic rec_rd;
  logic rec_rvalid;
  mzp_hdr_rec_t rec_rdata;
  logic unused_rec_corr;
  logic rec_uncorr;
  logic [SW-1:0] head_slot;
  logic crel_space_ok_head;
  logic [2:0] crel_space;
  logic head_ready;
  logic head_commit;
  logic head_drop;
  logic [1:0] out_count;
  logic rec_inflight;
  logic out_push;
  logic out_pop;
  mzp_hdr_rec_t out_q[2];
  logic out_rd_ptr;
  logic out_wr_ptr;
  logic ecc_drop;
  mzp_chunk_t rd_head;
  mzp_nchunk_t rd_nchunks;
  logic [DLEN_W-1:0] rd_len;

  // Write the free slot whenever a packet waits, so that the check does not gate the RAM's
  // write enable. A dropped packet leaves the slot free for the next one.
  assign rec_wr = f1_valid && !cq_full;
  assign rec_wdata = '{hdr: f1.hdr, ih: ih_out, head: f1.head, nchunks: f1.nchunks};

  // The free slot and the head meet only in an empty queue, which reads nothing, or a full one,
  // which writes nothing
  mzp_ram_tp #(
      .DATA_W (REC_W),
      .DEPTH  (DEPTH),
      .RAM_ID (RAM_ID),
      .FORWARD(1'b0)
  ) u_rec (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_en      (rec_wr),
      .wr_addr    (cq_wr[SW-1:0]),
      .wr_data    (rec_wdata),
      .rd_en      (rec_rd),
      .rd_addr    (cq_rd[SW-1:0]),
      .rvalid     (rec_rvalid),
      .rdata      (rec_rdata),
      .rerr_corr  (unused_rec_corr),
      .rerr_uncorr(rec_uncorr),
      .ctl        (ram_ctl),
      .err        (ram_err),
      .init_done  (init_done)
  );

  assign head_slot = cq_rd[SW-1:0];

  // The head commits once both channels have answered every write up to its beat 0
  assign head_ready = (cq_wr != cq_rd) && meta[head_slot].snap_valid && mark_reached(
      done_count[0], meta[head_slot].snap0
  ) && mark_reached(
      done_count[1], meta[head_slot].snap1
  );

  // A record read may need the release queue in its return cycle. So a drop waits for that
  // cycle to pass, and a commit keeps room for its own release beside two others.
  assign head_drop = head_ready && meta[head_slot].failed && crel_space_ok_head && !rec_inflight;
  assign head_commit = head_ready && !meta[head_slot].failed && (crel_space >= 3'd3) &&
      ((32'(out_count) + 32'(rec_inflight)) < 2);
  assign rec_rd = head_commit;

  logic crel_out_valid;
  crel_t crel_in0;
  crel_t crel_in1;
  crel_t crel_head;
  logic [MARK_W-1:0] crel_popped;

  // Drop a record read with an uncorrectable error and release its chain from the flop copy
  assign ecc_drop = rec_rvalid && rec_uncorr;
  assign crel_in0 = '{
          rel: '{direct: 1'b1, nchunks: f1.nchunks, head: f1.head},
          behind: 1'b1,
          path: f1.tag.path,
          mark: f1_mark
      };
  assign crel_in1 = '{
          rel:
          ecc_drop
          ?
          '{direct: 1'b1, nchunks: rd_nchunks, head: rd_head}
          : '{direct: 1'b1, nchunks: meta[head_slot].nchunks, head: meta[head_slot].head},
          behind: 1'b0,
          path: '0,
          mark: '0
      };
  assign crel_space_ok = (crel_space >= 3'd2);
  assign crel_space_ok_head = (crel_space >= 3'd2);

  mzp_reasm_fifo2 #(
      .T    (crel_t),
      .DEPTH(4)
  ) u_crel (
      .clk      (clk),
      .rst_n    (rst_n),
      .push0    (f2_drop),
      .data0    (crel_in0),
      .push1    (head_drop || ecc_drop),
      .data1    (crel_in1),
      .out_valid(crel_out_valid),
      .out_ready(rel_ready && rel_valid),
      .out_data (crel_head),
      .space    (crel_space)
  );

  // A header drop waits for the writes its path still holds
  always_comb begin
    case (crel_head.path)
      PATH_W'(PATH_LINE): crel_popped = path_wr_popped[PATH_LINE];
      PATH_W'(PATH_FAB): crel_popped = path_wr_popped[PATH_FAB];
      default: crel_popped = path_wr_popped[PATH_PROC];
    endcase
  end

  assign rel_valid = crel_out_valid && (!crel_head.behind || mark_reached(
      crel_popped, crel_head.mark
  ));
  assign rel = crel_head.rel;

  // Track commit entries and mark failed writes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cq_wr <= '0;
      cq_rd <= '0;
      meta_valid <= '0;
      for (int i = 0; i < DEPTH; i++) meta[i] <= '0;
    end else begin
      for (int i = 0; i < DEPTH; i++) begin
        if (meta_valid[i] && err_hit(meta[i].tag, err_valid, err_tag)) meta[i].failed <= 1'b1;
      end
      for (int c = 0; c < 2; c++) begin
        if (issued[c] && out_tag[c].fin) begin
          meta[out_tag[c].slot].snap_valid <= 1'b1;
          meta[out_tag[c].slot].snap0 <= issued_count[0] + MARK_W'(issued[0]) +
              MARK_W'(c == 1 && out_valid[0] && !issued[0]);
          meta[out_tag[c].slot].snap1 <= issued_count[1] + MARK_W'(issued[1]) +
              MARK_W'(c == 0 && out_valid[1] && !issued[1]);
        end
      end
      if (f2_commit) begin
        meta[cq_wr[SW-1:0]] <= '{
            tag: f1.tag,
            snap_valid: 1'b0,
            snap0: '0,
            snap1: '0,
            failed: f1_failed_now,
            head: f1.head,
            nchunks: f1.nchunks,
            len: f1.len
        };
        meta_valid[cq_wr[SW-1:0]] <= 1'b1;
        cq_wr <= cq_wr + 1'b1;
      end
      if (head_drop || head_commit) begin
        meta_valid[cq_rd[SW-1:0]] <= 1'b0;
        cq_rd <= cq_rd + 1'b1;
      end
    end
  end

  // Two-entry output queue fed by the record RAM
  assign out_push = rec_rvalid && !rec_uncorr;
  assign out_pop = hdr_rec_valid && hdr_rec_ready;
  assign hdr_rec_valid = (out_count != '0);
  assign hdr_rec = out_q[out_rd_ptr];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_count <= '0;
      out_rd_ptr <= 1'b0;
      out_wr_ptr <= 1'b0;
      rec_inflight <= 1'b0;
      rd_head <= '0;
      rd_nchunks <= '0;
      rd_len <= '0;
    end else begin
      rec_inflight <= rec_rd;
      if (rec_rd) begin
        rd_head <= meta[head_slot].head;
        rd_nchunks <= meta[head_slot].nchunks;
        rd_len <= meta[head_slot].len;
      end
      if (out_push) out_wr_ptr <= !out_wr_ptr;
      if (out_pop) out_rd_ptr <= !out_rd_ptr;
      out_count <= out_count + 2'(out_push) - 2'(out_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (out_push) out_q[out_wr_ptr] <= rec_rdata;
  end

  assign drop_valid = {head_drop || ecc_drop, f2_drop};
  assign drop_reason[0] = DROP_HDR;
  assign drop_reason[1] = ecc_drop ? DROP_ECC : DROP_WRERR;
  assign drop_bytes[0] = f1.len;
  assign drop_bytes[1] = ecc_drop ? rd_len : meta[head_slot].len;
  assign commit_event = out_push;

  // ---------------------------------------------------------------------------
  // Assertions

  a_tag_fifo_accepts :
  assert property (@(posedge clk) disable iff (!rst_n) issued[0] |-> tag_in_ready[0]);
  a_tag_fifo_accepts1 :
  assert property (@(posedge clk) disable iff (!rst_n) issued[1] |-> tag_in_ready[1]);
  a_rsp_expected0 :
  assert property (@(posedge clk) disable iff (!rst_n) wr_rsp_valid[0] |-> tag_out_valid[0])
  else $error("write response on channel 0 without a write");
  a_rsp_expected1 :
  assert property (@(posedge clk) disable iff (!rst_n) wr_rsp_valid[1] |-> tag_out_valid[1])
  else $error("write response on channel 1 without a write");
  a_rec_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      hdr_rec_valid && !hdr_rec_ready |=> hdr_rec_valid && $stable(
      hdr_rec
  ));
  a_rel_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rel_valid && !rel_ready |=> rel_valid && $stable(
      rel
  ));
  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) out_push |-> out_count < 2'd2 || out_pop);
  a_rec_latency :
  assert property (@(posedge clk) disable iff (!rst_n) rec_rvalid == rec_inflight);
  a_one_head_release :
  assert property (@(posedge clk) disable iff (!rst_n) !(head_drop && ecc_drop));
  a_one_channel :
  assert property (@(posedge clk) disable iff (!rst_n) !(|(grant[0] & grant[1])));
  a_second_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(second[0] && second[1]));
  a_second_free :
  assert property (@(posedge clk) disable iff (!rst_n) second[0] |-> !load[0]);

endmodule
