// Line scheduler finish-tag calendar

module mzp_linesched_cal #(
    parameter mzp_pkg::mzp_cfg_t CFG = mzp_pkg::MZP_CFG_DEFAULT,
    parameter int unsigned RAM_ID_BASE = mzp_pkg::RAMID_LINESCHED_BASE,
    parameter int unsigned RAM_ID_AHEAD = mzp_pkg::RAMID_LINESCHED_EXT_BASE + 1,
    localparam int unsigned NUM_IF = CFG.num_if,
    localparam int unsigned NUM_CL = CFG.num_flows + CFG.num_if,
    localparam int unsigned CL_W = $clog2(NUM_CL),
    localparam int unsigned IF_IDX_W = (NUM_IF > 1) ? $clog2(NUM_IF) : 1,
    localparam int unsigned NUM_RAMS = 5
) (
    input  logic                                                                 clk,
    input  logic                                                                 rst_n,
    input  mzp_pkg::mzp_ram_ctl_t                                                ram_ctl,
    output mzp_pkg::mzp_ram_err_t [NUM_RAMS-1:0]                                 ram_err,
    output logic                                                                 init_done,
    input  logic                  [  NUM_IF-1:0][mzp_linesched_pkg::SHIFT_W-1:0] shift,
    output logic                  [  NUM_IF-1:0]                                 nonempty,

    // Commands, one at a time
    input  logic                                                       cmd_valid,
    output logic                                                       cmd_ready,
    input  mzp_linesched_pkg::cal_op_e                                 cmd_op,
    input  logic                       [                 IF_IDX_W-1:0] cmd_iface,
    input  logic                       [                     CL_W-1:0] cmd_client,
    input  logic                       [mzp_linesched_pkg::FTAG_W-1:0] cmd_tag,
    input  logic                       [           mzp_pkg::LEN_W-1:0] cmd_len,
    input  logic                       [mzp_linesched_pkg::BNUM_W-1:0] cmd_bnum,
    input  logic                                                       cmd_poison,

    // Result of a pop
    output logic                                                       pop_valid,
    output logic                                                       pop_found,
    output logic                       [                     CL_W-1:0] pop_client,
    output logic                       [mzp_linesched_pkg::FTAG_W-1:0] pop_tag,
    output logic                       [mzp_linesched_pkg::INVW_W-1:0] pop_inv_weight,
    output logic                       [           mzp_pkg::LEN_W-1:0] pop_len,
    output logic                       [                          1:0] pop_count,
    output mzp_linesched_pkg::be_drr_t                                 pop_drr,

    // Lengths held ahead of the flow being popped, read a cycle after the request is granted
    output logic                      lens_req,
    output logic                      lens_peek,
    output logic [          CL_W-1:0] lens_flow,
    input  logic                      lens_grant,
    input  logic [               1:0] lens_count,
    input  logic [mzp_pkg::LEN_W-1:0] lens_head_len,
    input  logic [mzp_pkg::LEN_W-1:0] lens_next_len,
    input  logic [mzp_pkg::LEN_W-1:0] lens_third_len,
    input  logic                      lens_stale,
    input  logic                      lens_uncorr,

    // Round-robin state of the best-effort queues, written by an advance
    input mzp_linesched_pkg::be_drr_t drr_in,

    // The cached interface holds one client and no command is under way
    output logic                alone,
    output logic [IF_IDX_W-1:0] alone_iface,

    // The last command put its client at the head of the first bucket, so the next pop returns it
    output logic                lead,
    output logic [IF_IDX_W-1:0] lead_iface,
    output logic [    CL_W-1:0] lead_client,

    // Interfaces whose calendar state was found uncorrectable, and the event of marking one
    output logic [  NUM_IF-1:0] broken,
    output logic                broken_evt,
    output logic [IF_IDX_W-1:0] broken_iface,

    // Flow parameter table
    input  logic            par_wr_en,
    input  logic [CL_W-1:0] par_wr_addr,
    input  logic [    31:0] par_wr_data,
    input  logic            par_rd_en,
    output logic            par_rd_ready,
    input  logic [CL_W-1:0] par_rd_addr,
    output logic            par_rd_valid,
    output logic [    31:0] par_rd_data,
    output logic            par_rd_uncorr
);

  import mzp_pkg::*;
  import mzp_linesched_pkg::*;

  localparam int unsigned SPAN_W = BNUM_W - DIGIT_W;
  localparam int unsigned BANKS = LEVELS + 1;
  localparam int unsigned NUM_BUCKETS = NUM_IF * BANKS * BUCKETS;
  localparam logic [1:0] LEVEL_NEXT = 2'd3;
  localparam int unsigned BKT_W = $clog2(NUM_BUCKETS);
  localparam int unsigned COUNT_W = CL_W + 1;


  typedef struct packed {
    logic [IF_W-1:0]   iface;
    logic [INVW_W-1:0] inv_weight;
  } flow_par_t;

  // A flow put back by its own pop also carries the tag of its packet after next, so that its next
  // pop needs no product before it is placed. It is kept in a RAM of its own beside the flow
  // state, which keeps the flow word's decoder short on the way into the head RAM.
  typedef struct packed {
    logic known;
    logic [FTAG_W-1:0] tag;
  } ahead_t;

  typedef struct packed {
    logic [LEN_W-1:0] len;
    logic in_cal;
    logic linked;
    logic [CL_W-1:0] next;
    logic [FTAG_W-1:0] tag;
  } flow_state_t;

  typedef struct packed {
    be_drr_t drr;
    logic [COUNT_W-1:0] count;
    logic [BNUM_W-1:0] cursor;
    logic [FTAG_W-1:0] vtime;
    logic [LEVELS-1:0][BUCKETS-1:0] occ;
    logic half;
    logic [SPAN_W-1:0] next_span;
    logic [BUCKETS-1:0] occ_next;
  } iface_state_t;

  typedef enum logic [4:0] {
    S_IDLE,
    S_LOAD,
    S_ACT_FLOW,
    S_ACT_IS,
    S_ACT_TAG,
    S_PLACE,
    S_PICK,
    S_POP_HEAD,
    S_POP_READ,
    S_POP_FLOW,
    S_MOVE_HEAD,
    S_MOVE_READ,
    S_MOVE_FLOW,
    S_MOVE_PLACE,
    S_MOVE_LINK,
    S_ADVANCE,
    S_DROP,
    S_AGAIN
  } cal_state_e;

  cal_state_e state;
  cal_state_e step;
  logic accept;
  logic accept_hit;
  logic [IF_IDX_W-1:0] cur_iface;
  logic [CL_W-1:0] cur_client;
  logic [FTAG_W-1:0] cur_tag;
  cal_op_e op_q;
  logic [IF_IDX_W-1:0] iface_q;
  // Bucket width shift of the command's interface, taken with it to keep the table off the
  // placement path
  logic [SHIFT_W-1:0] shift_q;
  logic [CL_W-1:0] client_q;
  logic [FTAG_W-1:0] tag_q;
  logic [LEN_W-1:0] len_q;
  logic [INVW_W-1:0] inv_weight_q;
  logic again_q;
  logic again_fast;
  logic fast_q;
  logic again_hold;
  logic [FTAG_W-1:0] again_base_q;
  logic peek_q;
  logic poison_q;
  logic [LEN_W-1:0] third_q;
  logic third_known_q;
  logic [LEN_W+INVW_W-1:0] ahead_charge;
  cal_slot_t slot_q;
  logic [CL_W-1:0] move_next_q;
  logic move_more_q;

  // Cached word of the last interface, always written through
  iface_state_t is_q;
  iface_state_t is_d;
  logic is_we;
  logic is_wb;
  logic [IF_IDX_W-1:0] is_wb_addr;
  logic [IF_IDX_W-1:0] is_if_q;
  logic is_hit_q;

  // RAM ports
  logic flow_rd;
  logic [CL_W-1:0] flow_rd_addr;
  logic flow_wr;
  logic [CL_W-1:0] flow_wr_addr;
  flow_state_t flow_wdata;
  flow_state_t flow_rdata;
  logic head_rd;
  logic [BKT_W-1:0] head_rd_addr;
  logic head_wr;
  logic [BKT_W-1:0] head_wr_addr;
  logic [CL_W-1:0] head_wdata;
  logic [CL_W-1:0] head_wdata_ram;
  ahead_t ahead_wdata;
  ahead_t ahead_rdata;
  ahead_t ahead_word;
  logic ahead_uncorr;
  logic [CL_W-1:0] head_rdata;
  logic is_rd;
  iface_state_t is_rdata;
  logic eng_par_rd;
  logic [CL_W-1:0] eng_par_addr;
  flow_par_t par_rdata;
  logic par_uncorr;
  logic flow_uncorr;
  logic head_uncorr;
  logic is_uncorr;
  logic [NUM_IF-1:0] nonempty_q;

  // Commands of broken interfaces
  logic cmd_broken;
  logic bad;
  logic [IF_IDX_W-1:0] bad_iface;
  logic bad_q;
  logic [IF_IDX_W-1:0] bad_iface_q;

  // Placement and search
  logic [BNUM_W-1:0] place_bnum;
  cal_slot_t place_slot;
  logic place_busy;
  logic place_claim;
  logic [SPAN_W-1:0] place_span;
  logic [DIGIT_W-1:0] first0;
  logic [DIGIT_W-1:0] first1;
  logic [DIGIT_W-1:0] first2;
  logic [DIGIT_W-1:0] first_next;
  logic switch_ok;
  logic open_joins_next;
  logic [IF_IDX_W-1:0] act_iface;
  logic [LEN_W+INVW_W-1:0] act_charge;
  logic [FTAG_W-1:0] act_tag;
  logic pop_flow;
  logic pop_empty;
  logic popped_valid;
  logic [FTAG_W-1:0] popped_tag;
  logic [FTAG_W-1:0] vtime_now;
  logic [DIGIT_W-1:0] lead_bucket_q;

  // Link of an insert or move into an occupied bucket. The head is written in the cycle after its
  // read while the next command starts, and the flow word with the old head a cycle later, which
  // keeps the head RAM's output off the flow RAM's input.
  logic link_start;
  logic link_pend;
  logic link_bad;
  logic flow_pend;
  logic link_linked;
  logic link_in_cal;
  logic leave;
  logic leave_q;
  // Flow word of the last read, kept every cycle so that no select sits on the RAM's output
  logic [FTAG_W-1:0] read_tag;
  logic [LEN_W-1:0] read_len;
  logic [CL_W-1:0] link_next;
  logic link_ahead_known;
  logic [LEN_W+INVW_W-1:0] link_ahead_charge;
  logic [IF_IDX_W-1:0] link_iface;
  logic [BKT_W-1:0] link_addr;
  logic [CL_W-1:0] link_client;
  logic [FTAG_W-1:0] link_tag;
  logic [LEN_W-1:0] link_len;

  // Later of two tags, modulo 2^40
  function automatic logic [FTAG_W-1:0] later(logic [FTAG_W-1:0] a, logic [FTAG_W-1:0] b);
    return ($signed(b - a) > 0) ? b : a;
  endfunction

  // Level 0 and the next span take turns in two banks of buckets, which the half bit swaps
  function automatic logic [BKT_W-1:0] bucket_addr(logic [IF_IDX_W-1:0] iface, logic half,
                                                   cal_slot_t slot);
    logic [1:0] bank;
    bank = slot.level;
    if (slot.level == 2'd0 && half) bank = LEVEL_NEXT;
    if (slot.level == LEVEL_NEXT && half) bank = 2'd0;
    return BKT_W'(iface) * BKT_W'(BANKS * BUCKETS) + BKT_W'(bank) * BKT_W'(BUCKETS) +
        BKT_W'(slot.bucket);
  endfunction

  // A command that reads the flow parameters waits while the table window reads them, and one that
  // writes the flow or head RAM in its first cycle waits for a pending link
  assign cmd_ready = (state == S_IDLE) && init_done &&
      !((cmd_op == CAL_ACTIVATE || cmd_op == CAL_RESUME || cmd_op == CAL_DROP) && par_rd_en) &&
      !((link_pend || flow_pend) &&
        (cmd_op == CAL_REINSERT || cmd_op == CAL_RETIRE || cmd_op == CAL_DROP));

  // A pop or reinsert on the cached interface does its first step in the cycle it is accepted
  assign accept = cmd_valid && cmd_ready;
  assign cmd_broken = broken[cmd_iface] &&
      (cmd_op == CAL_POP || cmd_op == CAL_REINSERT || cmd_op == CAL_ADVANCE);
  assign accept_hit = accept && is_hit_q && (is_if_q == cmd_iface) && !cmd_broken &&
      (cmd_op == CAL_POP || cmd_op == CAL_REINSERT || cmd_op == CAL_ADVANCE);
  always_comb begin
    step = state;
    if (accept_hit) begin
      case (cmd_op)
        CAL_POP: step = S_PICK;
        CAL_ADVANCE: step = S_ADVANCE;
        default: step = S_PLACE;
      endcase
    end
  end
  assign cur_iface  = (state == S_IDLE) ? cmd_iface : iface_q;
  assign cur_client = (state == S_IDLE) ? cmd_client : client_q;

  // Place the tag being inserted or moved
  always_comb begin
    logic [FTAG_W-1:0] tag;
    if (state == S_IDLE) tag = cmd_tag;
    else tag = tag_q;
    cur_tag = tag;

    // A command brings its bucket number, so that no shift is on the path of its first step
    if (state == S_IDLE) place_bnum = cmd_bnum;
    else place_bnum = BNUM_W'(tag_q >> shift_q);
  end

  mzp_linesched_cal_find u_find (
      .cursor         (is_q.cursor),
      .occ            (is_q.occ),
      .next_span      (is_q.next_span),
      .occ_next       (is_q.occ_next),
      .place_bnum     (place_bnum),
      .place_slot     (place_slot),
      .place_span     (place_span),
      .place_claim    (place_claim),
      .place_busy     (place_busy),
      .first0         (first0),
      .first1         (first1),
      .first2         (first2),
      .first_next     (first_next),
      .switch_ok      (switch_ok),
      .open_joins_next(open_joins_next)
  );

  // Take the lengths of a popped reserved flow in the cycle of its flow word. A flow without a
  // length left comes from a flushed queue and leaves the calendar without a dequeue.
  assign pop_flow = (32'(client_q) < CFG.num_flows);
  assign lens_peek = (state == S_ACT_IS) && pop_flow && !broken[iface_q];
  assign lens_req = ((state == S_POP_READ) && pop_flow) || lens_peek;
  assign lens_flow = client_q;
  assign pop_empty = pop_flow && (lens_count == '0);

  // Take the tag that the entry carries unless the flow's lengths were cleared since it was made
  assign again_fast = ahead_rdata.known && !lens_stale;
  assign again_hold = (state == S_PLACE) && again_q && !fast_q;
  assign ahead_charge = (LEN_W + INVW_W)'(third_q) * (LEN_W + INVW_W)'(inv_weight_q);

  // Start a flow that became backlogged at max(F, V) plus its head, and one that waited for its
  // next length at F plus that length
  assign act_charge = (LEN_W + INVW_W)'(len_q) * (LEN_W + INVW_W)'(inv_weight_q);
  assign act_tag = ((op_q != CAL_RESUME && $signed(
      tag_q - is_q.vtime
  ) < 0) ? is_q.vtime : tag_q) + FTAG_W'(act_charge);

  // Best-effort aggregates belong to their own interface whatever the table says
  assign act_iface = (32'(client_q) >= CFG.num_flows) ? IF_IDX_W'(32'(client_q) - CFG.num_flows) :
      par_rdata.iface[IF_IDX_W-1:0];

  // Move V up to the tag of the last pop a cycle later, which keeps the comparison off the path
  // from the flow RAM
  assign vtime_now = popped_valid ? later(is_q.vtime, popped_tag) : is_q.vtime;

  // Sequence each command
  always_comb begin
    is_d = is_q;
    is_d.vtime = vtime_now;
    is_we = popped_valid;
    flow_rd = 1'b0;
    flow_rd_addr = client_q;
    flow_wr = 1'b0;
    flow_wr_addr = client_q;
    flow_wdata = '0;
    head_rd = 1'b0;
    head_rd_addr = '0;
    head_wr = 1'b0;
    head_wr_addr = '0;
    head_wdata = client_q;
    is_rd = 1'b0;
    eng_par_rd = 1'b0;
    eng_par_addr = client_q;

    // Link the insert ahead of the old head of its bucket. The head is written even when its read
    // came back uncorrectable, which keeps the decoder off the write enable, and the interface is
    // marked broken.
    if (link_pend) begin
      head_wr = 1'b1;
      head_wr_addr = link_addr;
      head_wdata = link_client;
    end
    if (flow_pend) begin
      flow_wr = 1'b1;
      flow_wr_addr = link_client;
      flow_wdata.tag = leave_q ? read_tag : link_tag;
      flow_wdata.len = leave_q ? read_len : link_len;
      flow_wdata.in_cal = link_in_cal;
      flow_wdata.linked = link_linked;
      flow_wdata.next = link_linked ? link_next : '0;
    end

    case (step)
      S_IDLE: begin
        if (accept) begin
          if (cmd_op == CAL_ACTIVATE || cmd_op == CAL_RESUME || cmd_op == CAL_DROP) begin
            flow_rd = 1'b1;
            flow_rd_addr = cmd_client;
            eng_par_rd = 1'b1;
            eng_par_addr = cmd_client;
          end else if (cmd_op == CAL_RETIRE) begin
            flow_wr = 1'b1;
            flow_wr_addr = cmd_client;
            flow_wdata.tag = cmd_tag;
          end else if (!(is_hit_q && is_if_q == cmd_iface) && !cmd_broken) begin
            is_rd = 1'b1;
          end
        end
      end
      S_ACT_IS: begin
        if (!(is_hit_q && is_if_q == iface_q) && !broken[iface_q]) is_rd = 1'b1;
      end
      S_PLACE: begin
        if (again_hold) begin
          // Form the product first
        end else if (place_busy) begin
          head_rd = 1'b1;
          head_rd_addr = bucket_addr(cur_iface, is_q.half, place_slot);
          is_d.count = is_q.count + 1'b1;
          is_we = 1'b1;
        end else begin
          head_wr = 1'b1;
          head_wr_addr = bucket_addr(cur_iface, is_q.half, place_slot);
          head_wdata = cur_client;
          flow_wr = !(again_q && state == S_PLACE);
          flow_wr_addr = cur_client;
          flow_wdata.tag = cur_tag;
          flow_wdata.len = (state == S_IDLE) ? cmd_len : len_q;
          flow_wdata.in_cal = 1'b1;
          if (place_slot.level == LEVEL_NEXT) is_d.occ_next[place_slot.bucket] = 1'b1;
          else is_d.occ[place_slot.level][place_slot.bucket] = 1'b1;
          if (place_claim) is_d.next_span = place_span;
          is_d.count = is_q.count + 1'b1;
          is_we = 1'b1;
        end
      end
      S_PICK: begin
        if (is_q.occ[0] != '0) begin
          head_rd = 1'b1;
          head_rd_addr = bucket_addr(cur_iface, is_q.half, '{level: 2'd0, bucket: first0});
        end else if (switch_ok) begin
          // Make the next span current and pop its first bucket
          head_rd = 1'b1;
          head_rd_addr =
              bucket_addr(cur_iface, is_q.half, '{level: LEVEL_NEXT, bucket: first_next});
          is_d.cursor = {is_q.next_span, DIGIT_W'(0)};
          is_d.occ[0] = is_q.occ_next;
          is_d.occ_next = '0;
          is_d.half = !is_q.half;
          is_we = 1'b1;
        end else if (is_q.occ[1] != '0) begin
          // Open the next span of level 1 and move its flows down
          head_rd = 1'b1;
          head_rd_addr = bucket_addr(cur_iface, is_q.half, '{level: 2'd1, bucket: first1});
          is_d.cursor = {is_q.cursor[BNUM_W-1:2*DIGIT_W], first1, DIGIT_W'(0)};
          is_d.occ[1][first1] = 1'b0;
          is_we = 1'b1;
        end else if (is_q.occ[2] != '0) begin
          head_rd = 1'b1;
          head_rd_addr = bucket_addr(cur_iface, is_q.half, '{level: 2'd2, bucket: first2});
          is_d.cursor = {first2, DIGIT_W'(0), DIGIT_W'(0)};
          is_d.occ[2][first2] = 1'b0;
          if (open_joins_next) begin
            is_d.occ[0] = is_q.occ_next;
            is_d.occ_next = '0;
            is_d.half = !is_q.half;
          end
          is_we = 1'b1;
        end
      end
      S_POP_READ: begin
        flow_rd = 1'b1;
        flow_rd_addr = client_q;
        eng_par_rd = 1'b1;
        eng_par_addr = client_q;
      end
      S_POP_FLOW: begin
        // Write the head back whether or not another client follows, because a head word of an
        // empty bucket is never read, and the enable then stays off the RAM's output
        head_wr = 1'b1;
        head_wr_addr = bucket_addr(iface_q, is_q.half, slot_q);
        if (!flow_rdata.linked) is_d.occ[0][slot_q.bucket] = 1'b0;
        is_d.cursor = {is_q.cursor[BNUM_W-1:DIGIT_W], slot_q.bucket};
        is_d.count = is_q.count - 1'b1;
        is_we = 1'b1;
      end
      S_MOVE_READ: begin
        flow_rd = 1'b1;
        flow_rd_addr = client_q;
      end
      S_ADVANCE: begin
        is_d.vtime = later(vtime_now, cur_tag);
        is_d.drr = drr_in;
        is_we = 1'b1;
      end
      S_MOVE_PLACE: begin
        if (place_busy) begin
          head_rd = 1'b1;
          head_rd_addr = bucket_addr(iface_q, is_q.half, place_slot);
        end else begin
          head_wr = 1'b1;
          head_wr_addr = bucket_addr(iface_q, is_q.half, place_slot);
          flow_wr = 1'b1;
          flow_wdata.tag = tag_q;
          flow_wdata.len = len_q;
          flow_wdata.in_cal = 1'b1;
          if (place_slot.level == LEVEL_NEXT) is_d.occ_next[place_slot.bucket] = 1'b1;
          else is_d.occ[place_slot.level][place_slot.bucket] = 1'b1;
          if (place_claim) is_d.next_span = place_span;
          is_we = 1'b1;
          if (move_more_q) begin
            flow_rd = 1'b1;
            flow_rd_addr = move_next_q;
          end
        end
      end
      S_MOVE_LINK: begin
        if (move_more_q) begin
          flow_rd = 1'b1;
          flow_rd_addr = move_next_q;
        end
      end
      default: ;
    endcase
  end

  // Advance the command
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= S_IDLE;
      op_q <= CAL_POP;
      iface_q <= '0;
      shift_q <= '0;
      client_q <= '0;
      tag_q <= '0;
      len_q <= '0;
      inv_weight_q <= '0;
      again_q <= 1'b0;
      peek_q <= 1'b0;
      poison_q <= 1'b0;
      third_q <= '0;
      again_base_q <= '0;
      fast_q <= 1'b0;
      third_known_q <= 1'b0;
      slot_q <= '0;
      move_next_q <= '0;
      move_more_q <= 1'b0;
      is_q <= '0;
      is_wb <= 1'b0;
      is_wb_addr <= '0;
      is_if_q <= '0;
      is_hit_q <= 1'b0;
      pop_valid <= 1'b0;
      pop_found <= 1'b0;
      pop_client <= '0;
      pop_tag <= '0;
      pop_inv_weight <= '0;
      pop_len <= '0;
      pop_count <= '0;
      pop_drr <= '0;
      popped_valid <= 1'b0;
      popped_tag <= '0;
    end else begin
      pop_valid <= 1'b0;
      if (state == S_PLACE && !again_hold) again_q <= 1'b0;

      // Keep the second length that an activation found in the store
      peek_q <= lens_peek && lens_grant;
      if (peek_q) begin
        third_q <= lens_next_len;
        third_known_q <= (lens_count >= 2'd2);
      end
      popped_valid <= (state == S_POP_FLOW);
      if (state == S_POP_FLOW) popped_tag <= flow_rdata.tag;
      if (is_we) is_q <= is_d;
      is_wb <= is_we;
      is_wb_addr <= is_if_q;
      if (accept) begin
        poison_q <= cmd_poison;
        op_q <= cmd_op;
        iface_q <= cmd_iface;
        shift_q <= shift[cmd_iface];
        client_q <= cmd_client;
        tag_q <= cmd_tag;
        len_q <= cmd_len;
      end
      case (step)
        S_IDLE: begin
          if (accept) begin
            if (cmd_op == CAL_ACTIVATE || cmd_op == CAL_RESUME) begin
              state <= S_ACT_FLOW;
            end else if (cmd_op == CAL_DROP) begin
              state <= S_DROP;
            end else if (cmd_op == CAL_RETIRE) begin
              state <= S_IDLE;
            end else if (cmd_broken) begin
              // Drop the command, and answer a pop with nothing
              state <= S_IDLE;
              pop_valid <= (cmd_op == CAL_POP);
              pop_found <= 1'b0;
            end else begin
              state <= S_LOAD;
              is_if_q <= cmd_iface;
              is_hit_q <= 1'b1;
            end
          end
        end
        S_LOAD: begin
          is_q <= is_rdata;
          if (op_q == CAL_POP) state <= S_PICK;
          else if (op_q == CAL_ACTIVATE || op_q == CAL_RESUME) state <= S_ACT_TAG;
          else if (op_q == CAL_ADVANCE) state <= S_ADVANCE;
          else state <= S_PLACE;
        end
        S_ACT_FLOW: begin
          // A flow already in the calendar or waiting for its next length keeps its place
          if (flow_rdata.in_cal && op_q == CAL_ACTIVATE) begin
            state <= S_IDLE;
          end else begin
            iface_q <= act_iface;
            inv_weight_q <= par_rdata.inv_weight;
            tag_q <= flow_rdata.tag;
            state <= S_ACT_IS;
          end
        end
        // Read the flow's lengths too, so that its entry can carry the tag of its next packet
        S_ACT_IS: begin
          shift_q <= shift[iface_q];
          if (broken[iface_q]) begin
            state <= S_IDLE;
          end else if (lens_peek && !lens_grant) begin
            state <= S_ACT_IS;
          end else if (is_hit_q && is_if_q == iface_q) begin
            state <= S_ACT_TAG;
          end else begin
            is_if_q <= iface_q;
            is_hit_q <= 1'b1;
            state <= S_LOAD;
          end
        end
        S_ACT_TAG: begin
          tag_q   <= act_tag;
          again_q <= pop_flow;
          fast_q  <= 1'b1;
          state   <= S_PLACE;
        end
        S_PLACE: begin
          slot_q <= place_slot;
          state  <= again_hold ? S_AGAIN : S_IDLE;
        end
        S_PICK: begin
          if (is_q.occ[0] != '0) begin
            slot_q <= '{level: 2'd0, bucket: first0};
            state  <= S_POP_HEAD;
          end else if (switch_ok) begin
            slot_q <= '{level: 2'd0, bucket: first_next};
            state  <= S_POP_HEAD;
          end else if (is_q.occ[1] != '0 || is_q.occ[2] != '0) begin
            state <= S_MOVE_HEAD;
          end else begin
            pop_valid <= 1'b1;
            pop_found <= 1'b0;
            state <= S_IDLE;
          end
        end
        // Register the head before it addresses the flow RAMs, which keeps one RAM's output off
        // the next RAM's address in the same cycle
        S_POP_HEAD: begin
          client_q <= head_rdata;
          state <= S_POP_READ;
        end
        // Wait for the lengths store, which takes the operations of responses and events first
        S_POP_READ: begin
          if (!pop_flow || lens_grant) state <= S_POP_FLOW;
        end
        S_POP_FLOW: begin
          pop_valid <= 1'b1;
          pop_found <= 1'b1;
          pop_client <= client_q;
          pop_tag <= flow_rdata.tag;
          pop_inv_weight <= par_rdata.inv_weight;
          pop_len <= pop_flow ? lens_head_len : flow_rdata.len;
          pop_count <= pop_flow ? lens_count : 2'd0;
          pop_drr <= is_q.drr;
          state <= S_IDLE;

          // Put a flow that holds its next length back at once, with the tag of that packet, which
          // its entry carries when it was made from the same length
          if (pop_flow && lens_count >= 2'd2) begin
            tag_q <= ahead_rdata.tag;
            again_base_q <= flow_rdata.tag;
            len_q <= lens_next_len;
            inv_weight_q <= par_rdata.inv_weight;
            third_q <= lens_third_len;
            third_known_q <= (lens_count == 2'd3);
            again_q <= 1'b1;
            fast_q <= again_fast;
            state <= ahead_rdata.known ? S_PLACE : S_AGAIN;
          end
        end
        S_AGAIN: begin
          tag_q  <= again_base_q + FTAG_W'(act_charge);
          fast_q <= 1'b1;
          state  <= S_PLACE;
        end
        S_MOVE_HEAD: begin
          client_q <= head_rdata;
          state <= S_MOVE_READ;
        end
        S_MOVE_READ: state <= S_MOVE_FLOW;
        S_MOVE_FLOW: begin
          tag_q <= flow_rdata.tag;
          len_q <= flow_rdata.len;
          move_next_q <= flow_rdata.next;
          move_more_q <= flow_rdata.linked;
          state <= S_MOVE_PLACE;
        end
        S_MOVE_PLACE: begin
          slot_q <= place_slot;
          if (place_busy) state <= S_MOVE_LINK;
          else if (move_more_q) begin
            client_q <= move_next_q;
            state <= S_MOVE_FLOW;
          end else state <= S_PICK;
        end
        S_MOVE_LINK: begin
          if (move_more_q) begin
            client_q <= move_next_q;
            state <= S_MOVE_FLOW;
          end else begin
            state <= S_PICK;
          end
        end
        S_ADVANCE: state <= S_IDLE;
        default: state <= S_IDLE;
      endcase

      // End a command that read an uncorrectable word, and answer its pop with nothing. A bad
      // interface word leaves the cache, so that a command in the cycles before the mark reads it
      // again instead of using it.
      if (bad) begin
        state <= S_IDLE;
        again_q <= 1'b0;
        pop_valid <= (op_q == CAL_POP);
        pop_found <= 1'b0;
        if (state == S_LOAD) is_hit_q <= 1'b0;
      end
    end
  end

  // Find the words that a command uses as read and that came back uncorrectable
  always_comb begin
    bad = 1'b0;
    bad_iface = iface_q;
    case (state)
      S_LOAD: begin
        bad = is_uncorr;
        bad_iface = is_if_q;
      end
      S_ACT_FLOW: begin
        bad = flow_uncorr;
        bad_iface = act_iface;
      end
      S_DROP: begin
        bad = flow_uncorr || poison_q;
        bad_iface = act_iface;
      end
      S_POP_HEAD, S_MOVE_HEAD: bad = head_uncorr;
      S_POP_FLOW: bad = flow_uncorr || (pop_flow && lens_uncorr);
      S_MOVE_FLOW: bad = flow_uncorr;
      default: ;
    endcase

    // An activation that found the flow's lengths uncorrectable
    if (peek_q && lens_uncorr) begin
      bad = 1'b1;
      bad_iface = iface_q;
    end
  end

  // Mark the interface broken until the next reset, a cycle later to keep the parameter RAM's
  // output off the mark
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bad_q <= 1'b0;
      bad_iface_q <= '0;
      broken <= '0;
      broken_evt <= 1'b0;
      broken_iface <= '0;
    end else begin
      bad_q <= bad || link_bad;
      bad_iface_q <= bad ? bad_iface : link_iface;
      broken_evt <= bad_q && !broken[bad_iface_q];
      if (bad_q) begin
        broken[bad_iface_q] <= 1'b1;
        broken_iface <= bad_iface_q;
      end
    end
  end

  // Write the tag of the next packet with the flow word of a flow placed or leaving late. A word
  // read uncorrectable only costs the product.
  always_comb begin
    ahead_wdata.known = !leave_q && link_ahead_known;
    ahead_wdata.tag = link_tag + FTAG_W'(link_ahead_charge);
    ahead_rdata = ahead_word;
    if (ahead_uncorr) ahead_rdata.known = 1'b0;
  end

  // Take a popped client's link last, so that the flow RAM's output meets one select only
  assign head_wdata_ram = (state == S_POP_FLOW) ? flow_rdata.next : head_wdata;

  // Hold the link of an insert into an occupied bucket for the next cycle. A head read that came
  // back uncorrectable marks the interface broken without ending the command that started
  // meanwhile.
  assign link_bad = link_pend && head_uncorr;

  assign link_start = (step == S_PLACE || state == S_MOVE_PLACE) && place_busy && !again_hold;
  assign leave = (state == S_POP_FLOW && pop_empty) || state == S_DROP;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_pend <= 1'b0;
      flow_pend <= 1'b0;
      link_iface <= '0;
      link_addr <= '0;
      link_client <= '0;
      link_tag <= '0;
      link_len <= '0;
      link_next <= '0;
      link_linked <= 1'b0;
      link_in_cal <= 1'b0;
      leave_q <= 1'b0;
      read_tag <= '0;
      read_len <= '0;
      link_ahead_known <= 1'b0;
      link_ahead_charge <= '0;
    end else begin
      link_pend <= link_start;

      // Write the flow word of a linked insert, of a flow put back by its own pop, and of one that
      // leaves the calendar, a cycle after its read
      flow_pend <= (link_pend && !link_bad) ||
          (state == S_PLACE && again_q && !again_hold && !place_busy) || leave;
      leave_q <= leave;
      read_tag <= flow_rdata.tag;
      read_len <= flow_rdata.len;
      if (leave) begin
        link_client <= client_q;
        link_linked <= 1'b0;
        link_in_cal <= 1'b0;
        link_ahead_known <= 1'b0;
      end
      if (link_start || (state == S_PLACE && again_q && !again_hold)) begin
        link_in_cal <= 1'b1;
        link_iface <= cur_iface;
        link_addr <= bucket_addr(cur_iface, is_q.half, place_slot);
        link_client <= cur_client;
        link_tag <= cur_tag;
        link_len <= (state == S_IDLE) ? cmd_len : len_q;
        link_linked <= place_busy;
        link_ahead_known <= again_q && third_known_q;
        link_ahead_charge <= ahead_charge;
      end
      link_next <= head_rdata;
    end
  end

  // Tell whether the next pop of the cached interface can only return its one client
  assign alone = (state == S_IDLE) && init_done && is_hit_q && (is_q.count == COUNT_W'(1));
  assign alone_iface = is_if_q;

  // Remember a reinsert that lands ahead of every other client of its interface
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead <= 1'b0;
      lead_iface <= '0;
      lead_client <= '0;
      lead_bucket_q <= '0;
    end else begin
      // Moving the virtual time leaves every bucket as it was
      if (accept && cmd_op != CAL_ADVANCE) lead <= 1'b0;
      if (step == S_PLACE && !again_hold) begin
        lead <= (((state == S_IDLE) ? cmd_op : op_q) == CAL_REINSERT) && (place_slot.level == 2'd0) &&
            ((is_q.occ[0] & ((BUCKETS'(1) << place_slot.bucket) - 1'b1)) == '0);
        lead_iface <= cur_iface;
        lead_client <= cur_client;
        lead_bucket_q <= place_slot.bucket;
      end
    end
  end

  // Keep the nonempty map of every interface beside its RAM word. A broken interface shows none.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nonempty_q <= '0;
    end else if (is_we) begin
      nonempty_q[is_if_q] <= (is_d.count != '0);
    end
  end
  assign nonempty = nonempty_q & ~broken;

  // Flow parameters, shared with the table window
  assign par_rd_ready = (state != S_POP_READ);
  assign par_rd_data = par_rdata;
  assign par_rd_uncorr = par_uncorr;

  mzp_linesched_cal_rams #(
      .CFG          (CFG),
      .RAM_ID_BASE  (RAM_ID_BASE),
      .RAM_ID_AHEAD (RAM_ID_AHEAD),
      .ahead_t      (ahead_t),
      .flow_par_t   (flow_par_t),
      .flow_state_t (flow_state_t),
      .iface_state_t(iface_state_t),
      .NUM_BUCKETS  (NUM_BUCKETS)
  ) u_rams (
      .clk         (clk),
      .rst_n       (rst_n),
      .ram_ctl     (ram_ctl),
      .ram_err     (ram_err),
      .init_done   (init_done),
      .eng_par_rd  (eng_par_rd),
      .eng_par_addr(eng_par_addr),
      .par_wr_en   (par_wr_en),
      .par_wr_addr (par_wr_addr),
      .par_wr_data (par_wr_data),
      .par_rd_en   (par_rd_en),
      .par_rd_ready(par_rd_ready),
      .par_rd_addr (par_rd_addr),
      .par_rd_valid(par_rd_valid),
      .par_rdata   (par_rdata),
      .par_uncorr  (par_uncorr),
      .flow_rd     (flow_rd),
      .flow_rd_addr(flow_rd_addr),
      .flow_wr     (flow_wr),
      .flow_wr_addr(flow_wr_addr),
      .flow_wdata  (flow_wdata),
      .flow_rdata  (flow_rdata),
      .flow_uncorr (flow_uncorr),
      .ahead_wr    (flow_pend),
      .ahead_wdata (ahead_wdata),
      .ahead_rdata (ahead_word),
      .ahead_uncorr(ahead_uncorr),
      .head_rd     (head_rd),
      .head_rd_addr(head_rd_addr),
      .head_wr     (head_wr),
      .head_wr_addr(head_wr_addr),
      .head_wdata  (head_wdata_ram),
      .head_rdata  (head_rdata),
      .head_uncorr (head_uncorr),
      .is_rd       (is_rd),
      .is_rd_addr  ((state == S_ACT_IS) ? iface_q : cmd_iface),
      .is_wr       (is_wb),
      .is_wr_addr  (is_wb_addr),
      .is_wdata    (is_q),
      .is_rdata    (is_rdata),
      .is_uncorr   (is_uncorr)
  );

  logic unused;
  assign unused = ^par_rdata.iface;

  // Assertions
  a_cmd_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_ready |-> state == S_IDLE);
  a_flow_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == S_ACT_FLOW && !flow_rdata.in_cal && 32'(client_q) < CFG.num_flows |->
      32'(par_rdata.iface) < NUM_IF);
  a_bnum_given :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && cmd_ready && cmd_op == CAL_REINSERT |-> cmd_bnum == BNUM_W'(cmd_tag >> shift[cmd_iface]));
  a_count_bounds :
  assert property (@(posedge clk) disable iff (!rst_n) is_we |-> 32'(is_d.count) <= NUM_CL);
  a_pop_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) state == S_POP_FLOW |-> is_q.count != '0);
  a_lead_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      lead && step == S_PICK && is_q.occ[0] != '0 && is_if_q == lead_iface |->
      first0 == lead_bucket_q);
  a_popped_cached :
  assert property (@(posedge clk) disable iff (!rst_n)
      popped_valid |-> state != S_ACT_TAG && state != S_LOAD && state != S_POP_FLOW);
  a_pop_lens_taken :
  assert property (@(posedge clk) disable iff (!rst_n) state == S_POP_FLOW && pop_flow |-> $past(
      lens_grant
  ));
  a_broken_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) accept && cmd_broken |=> state == S_IDLE);
  a_again_placed :
  assert property (@(posedge clk) disable iff (!rst_n) state == S_IDLE |-> !again_q);
  a_place_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
      step == S_PLACE || state == S_MOVE_PLACE |-> !bad);
  a_next_span_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      is_we && is_d.occ_next != '0 |-> is_d.next_span != is_d.cursor[BNUM_W-1:DIGIT_W]);
  a_is_write_cached :
  assert property (@(posedge clk) disable iff (!rst_n) is_we |-> is_hit_q);

endmodule
