// Route lookup old-or-new check

module mzp_route_update_check #(
    parameter int unsigned ROOT_BITS = 4,
    parameter int unsigned NODE_WORDS = 4,
    localparam mzp_pkg::mzp_cfg_t CFG = route_cfg(ROOT_BITS, NODE_WORDS),
    localparam int unsigned ROOT_WORDS = 1 << ROOT_BITS,
    localparam int unsigned LAST = (32 - ROOT_BITS) / 4 - 1,
    localparam int unsigned NUM_BANKS = 6,
    localparam int unsigned WINDOW = 8,
    localparam int unsigned COUNT_W = $clog2(WINDOW + 2) + 1,
    localparam int unsigned TAG_W = mzp_pkg::TAG_W,
    localparam int unsigned RESULT_W = $bits(mzp_pkg::mzp_route_result_t)
) (
    input logic clk,
    input logic rst_n,
    input logic req_valid,
    input mzp_pkg::mzp_route_req_t req,
    input logic rsp_ready,
    input logic tbl_req_valid,
    input mzp_pkg::mzp_tbl_req_t tbl_req,
    input logic [TAG_W-1:0] track
);

  import mzp_pkg::*;

  function automatic mzp_cfg_t route_cfg(int unsigned root_bits, int unsigned words);
    mzp_cfg_t cfg;
    cfg = MZP_CFG_DEFAULT;
    cfg.route_root_bits = root_bits;
    cfg.route_node_words = words;
    return cfg;
  endfunction

  // Answer of a walk: error, hit and result, and whether it met no pointer past the end
  typedef struct packed {
    logic clean;
    logic err;
    logic hit;
    mzp_route_result_t result;
  } answer_t;

  mzp_ram_ctl_t ram_ctl;
  mzp_ram_err_t [8:0] ram_err;
  logic init_done;
  mzp_csr_rsp_t csr_rsp;
  logic [NUM_IRQ-1:0] irq_evt;
  logic tbl_req_ready;
  logic tbl_rsp_valid;
  mzp_tbl_rsp_t tbl_rsp;
  logic tbl_barrier_done;
  logic req_ready;
  logic rsp_valid;
  mzp_route_rsp_t rsp;

  logic started = 1'b0;
  logic in_reset_q;
  logic [TAG_W-1:0] track_q;

  // Tables as written, and the word that the newest write replaced
  logic [33:0] root_table[ROOT_WORDS];
  logic [63:0] node_table[NUM_BANKS][NODE_WORDS];
  logic [RESULT_W-1:0] result_table[NODE_WORDS];
  logic [3:0] undo_target;
  logic [15:0] undo_addr;
  logic [63:0] undo_word;

  // Writes of the last WINDOW cycles, and those that may reach the tracked lookup
  logic [WINDOW-1:0] recent_writes;
  logic [COUNT_W-1:0] track_writes;
  logic track_busy;
  logic [(1<<TAG_W)-1:0] outstanding;
  logic [31:0] track_addr;

  logic write_fire;
  logic [3:0] write_target;
  logic [COUNT_W-1:0] writes_before;
  logic track_accept;
  logic track_answer;
  answer_t answer_new;
  answer_t answer_old;
  logic answer_is_new;
  logic answer_is_old;
  logic answer_ok;

  always_comb begin
    ram_ctl = '0;
    ram_ctl.init_start = rst_n && in_reset_q;
  end

  mzp_route #(
      .CFG(CFG)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .run             (1'b1),
      .ram_ctl         (ram_ctl),
      .ram_err         (ram_err),
      .init_done       (init_done),
      .csr_req         ('0),
      .csr_rsp         (csr_rsp),
      .irq_evt         (irq_evt),
      .tbl_req_valid   (tbl_req_valid),
      .tbl_req_ready   (tbl_req_ready),
      .tbl_req         (tbl_req),
      .tbl_rsp_valid   (tbl_rsp_valid),
      .tbl_rsp         (tbl_rsp),
      .tbl_barrier_req (1'b0),
      .tbl_barrier_done(tbl_barrier_done),
      .req_valid       (req_valid),
      .req_ready       (req_ready),
      .req             (req),
      .rsp_valid       (rsp_valid),
      .rsp_ready       (rsp_ready),
      .rsp             (rsp)
  );

  // Name the table of a window write, or none when it is past the end
  always_comb begin
    write_target = 4'hf;
    if (tbl_req.table_id == TBL_ROUTE_ROOT4) begin
      if (32'(tbl_req.addr) < ROOT_WORDS) write_target = 4'd0;
    end else if ((tbl_req.table_id >= TBL_ROUTE_BANK0) &&
                 (tbl_req.table_id < TBL_ROUTE_BANK0 + NUM_BANKS)) begin
      if (32'(tbl_req.addr) < NODE_WORDS) write_target = 4'(tbl_req.table_id - TBL_ROUTE_BANK0 + 2);
    end else if (tbl_req.table_id == TBL_ROUTE_RESULT) begin
      if (32'(tbl_req.addr) < NODE_WORDS) write_target = 4'd8;
    end
  end

  assign write_fire = tbl_req_valid && tbl_req_ready && tbl_req.we && (write_target != 4'hf);
  assign writes_before = COUNT_W'($countones(recent_writes)) + COUNT_W'(write_fire);
  assign track_accept = req_valid && req_ready && (req.tag == track);
  assign track_answer = rsp_valid && rsp_ready && (rsp.tag == track) && track_busy;

  // Read one word of the tables, with the newest write undone when asked
  function automatic logic [63:0] table_word(logic [3:0] target, logic [15:0] addr, logic undo);
    logic [63:0] word;
    if (target == 4'd0) word = 64'(root_table[addr[ROOT_BITS-1:0]]);
    else if (target == 4'd8) word = 64'(result_table[addr[$clog2(NODE_WORDS)-1:0]]);
    else word = node_table[target-2][addr[$clog2(NODE_WORDS)-1:0]];
    if (undo && (target == undo_target) && (addr == undo_addr)) word = undo_word;
    return word;
  endfunction

  // Walk the tables as the specification describes, for an IPv4 address
  function automatic answer_t walk(logic [31:0] addr, logic undo);
    answer_t answer;
    logic [63:0] word;
    logic best_valid;
    logic [15:0] best;
    logic [15:0] node;
    logic going;
    logic [3:0] stride;
    logic [14:0] internal;
    logic [15:0] external;
    logic [15:0] child_base;
    logic [15:0] result_base;
    int unsigned bit_index;
    answer = '0;
    answer.clean = 1'b1;
    word = table_word(4'd0, 16'(addr[31-:ROOT_BITS]), undo);
    best_valid = word[33];
    best = word[32:17];
    going = word[16];
    node = word[15:0];
    for (int unsigned level = 0; level <= LAST; level++) begin
      if (going && (32'(node) >= NODE_WORDS)) begin
        answer.clean = 1'b0;
        going = 1'b0;
      end
      if (going) begin
        word = table_word(4'(level % NUM_BANKS + 2), node, undo);
        stride = addr[31-ROOT_BITS-4*level-:4];
        internal = word[14:0];
        external = word[30:15];
        child_base = word[46:31];
        result_base = word[62:47];
        for (int unsigned length = 0; length < 4; length++) begin
          bit_index = (1 << length) - 1 + 32'(stride >> (4 - length));
          if (internal[bit_index]) begin
            best_valid = 1'b1;
            best = result_base + 16'($countones(internal & ((15'd1 << bit_index) - 1'b1)));
            if (32'(best) >= NODE_WORDS) answer.clean = 1'b0;
          end
        end
        if (external[stride]) begin
          node = child_base + 16'($countones(external & ((16'd1 << stride) - 1'b1)));
          if (level == LAST) begin
            best_valid = 1'b1;
            best = node;
            going = 1'b0;
          end
        end else begin
          going = 1'b0;
        end
      end
    end
    if (best_valid) begin
      if (32'(best) >= NODE_WORDS) begin
        answer.clean = 1'b0;
      end else begin
        answer.hit = 1'b1;
        answer.result = mzp_route_result_t'(table_word(4'd8, best, undo) [RESULT_W-1:0]);
      end
    end
    return answer;
  endfunction

  // Keep the tables, the tracked lookup and the writes that can reach it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_reset_q <= 1'b1;
      recent_writes <= '0;
      track_writes <= '0;
      track_busy <= 1'b0;
      undo_target <= 4'hf;
      undo_addr <= '0;
      undo_word <= '0;
    end else begin
      in_reset_q <= 1'b0;
      recent_writes <= {recent_writes[WINDOW-2:0], write_fire};
      if (write_fire) begin
        undo_target <= write_target;
        undo_addr   <= 16'(tbl_req.addr);
        undo_word   <= table_word(write_target, 16'(tbl_req.addr), 1'b0);
      end
      if (track_accept) begin
        track_busy <= 1'b1;
        track_writes <= writes_before;
        track_q <= track;
      end else if (track_answer) begin
        track_busy <= 1'b0;
      end else if (track_busy && write_fire && (track_writes != '1)) begin
        track_writes <= track_writes + 1'b1;
      end
    end
  end

  // Write the tables, which initialization clears
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int w = 0; w < ROOT_WORDS; w++) root_table[w] <= '0;
      for (int b = 0; b < NUM_BANKS; b++)
      for (int w = 0; w < NODE_WORDS; w++) node_table[b][w] <= '0;
      for (int w = 0; w < NODE_WORDS; w++) result_table[w] <= '0;
    end else if (write_fire) begin
      if (write_target == 4'd0) root_table[tbl_req.addr[ROOT_BITS-1:0]] <= tbl_req.wdata[33:0];
      else if (write_target == 4'd8) begin
        result_table[tbl_req.addr[$clog2(NODE_WORDS)-1:0]] <= tbl_req.wdata[RESULT_W-1:0];
      end else begin
        node_table[write_target-2][tbl_req.addr[$clog2(NODE_WORDS)-1:0]] <= tbl_req.wdata[63:0];
      end
    end
  end

  always_ff @(posedge clk) started <= 1'b1;

  // Compare the answer with the walks of the tables before and after the newest write
  always_comb begin
    answer_new = walk(track_addr, 1'b0);
    answer_old = walk(track_addr, 1'b1);
    answer_is_new = (rsp.err == answer_new.err) && (rsp.hit == answer_new.hit) &&
        (!rsp.hit || (rsp.result == answer_new.result));
    answer_is_old = (track_writes != '0) && (rsp.err == answer_old.err) &&
        (rsp.hit == answer_old.hit) && (!rsp.hit || (rsp.result == answer_old.result));
    answer_ok = !(answer_new.clean && answer_old.clean) || answer_is_new || answer_is_old;
  end

  always_ff @(posedge clk) if (track_accept) track_addr <= req.addr[127:96];

  // Note the tags in use
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      if (req_valid && req_ready) outstanding[req.tag] <= 1'b1;
      if (rsp_valid && rsp_ready) outstanding[rsp.tag] <= 1'b0;
    end
  end

  // Environment: IPv4 lookups with tags not in use, the tracked lookup reached by at most one
  // write, and no level-0 node that holds a prefix of the root's length
`ifdef FORMAL
  always_comb begin
    if (!started)
      assume (!rst_n);
      else assume (rst_n);
    if (started) assume (track == track_q);
    assume (!req_valid || !req.v6);
    assume (!req_valid || !outstanding[req.tag]);
    assume (!track_accept || track_busy || (writes_before <= COUNT_W'(1)));
    assume (!track_accept || !track_busy);
    assume (!(write_fire && track_busy && (track_writes != '0)));
    assume (!(write_fire && track_accept && (writes_before > COUNT_W'(1))));
    assume (!(tbl_req_valid && tbl_req.we && (tbl_req.table_id == TBL_ROUTE_BANK0) &&
              tbl_req.wdata[0]));
  end
`endif

  // Properties, in the one-expression form the proof tools take
  p_old_or_new :
  assert property (@(posedge clk) !(started && rst_n && track_answer) || answer_ok);

  // The same property as an implication, for the simulator
`ifndef FORMAL
  a_old_or_new :
  assert property (@(posedge clk) disable iff (!rst_n) track_answer |-> answer_ok);
`endif

endmodule
