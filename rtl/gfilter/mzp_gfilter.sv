// General filter

module mzp_gfilter #(
    parameter mzp_pkg::mzp_cfg_t CFG = mzp_pkg::MZP_CFG_DEFAULT,
    parameter type req_t = mzp_pkg::mzp_gf_req_t,
    parameter type rsp_t = mzp_pkg::mzp_gf_rsp_t,
    parameter int unsigned RAM_ID_BASE = mzp_pkg::RAMID_GFILTER_BASE,
    localparam int unsigned NUM_RAMS = 6
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         run,
    input  mzp_pkg::mzp_ram_ctl_t                        ram_ctl,
    output mzp_pkg::mzp_ram_err_t [        NUM_RAMS-1:0] ram_err,
    output logic                                         init_done,
    input  mzp_pkg::mzp_csr_req_t                        csr_req,
    output mzp_pkg::mzp_csr_rsp_t                        csr_rsp,
    output logic                  [mzp_pkg::NUM_IRQ-1:0] irq_evt,

    // Table window and barrier
    input  logic                  tbl_req_valid,
    output logic                  tbl_req_ready,
    input  mzp_pkg::mzp_tbl_req_t tbl_req,
    output logic                  tbl_rsp_valid,
    output mzp_pkg::mzp_tbl_rsp_t tbl_rsp,
    input  logic                  tbl_barrier_req,
    output logic                  tbl_barrier_done,

    // Lookups
    input  logic req_valid,
    output logic req_ready,
    input  req_t req,
    output logic rsp_valid,
    input  logic rsp_ready,
    output rsp_t rsp
);

  import mzp_pkg::*;
  import mzp_gfilter_pkg::*;

  localparam int unsigned NUM_RULES = CFG.num_rules;
  localparam int unsigned NUM_BOUNDS = 2 * NUM_RULES;
  localparam int unsigned MAP_ROWS = NUM_BOUNDS + 1;
  localparam int unsigned LOG = log2_of(NUM_BOUNDS);
  localparam int unsigned INDEX_W = LOG + 1;
  localparam int unsigned LEVELS = LOG + 1;
  localparam int unsigned ROW_W = (INDEX_W > 10) ? INDEX_W : 10;
  localparam int unsigned RULE_INDEX_W = $clog2(NUM_RULES);
  localparam int unsigned ACTION_W = $bits(mzp_action_t);
  localparam int unsigned WIN_DATA_W = (NUM_RULES > ADDR_KEY_W + 1) ? NUM_RULES : ADDR_KEY_W + 1;

  // Pipeline cycles from acceptance
  localparam int unsigned ADDR_DONE = search_done(ADDR_KEY_W, NUM_BOUNDS);
  localparam int unsigned PORT_DONE = search_done(PORT_KEY_W, NUM_BOUNDS);
  localparam int unsigned MAP_START = map_start(NUM_BOUNDS);
  localparam int unsigned AND_CYCLE = MAP_START + MAP_TO_AND;
  localparam int unsigned ACTION_START = action_start(NUM_BOUNDS);
  localparam int unsigned PUSH = push_cycle(NUM_BOUNDS);

  // Room for every lookup in flight, so that the pipeline never waits for the output
  localparam int unsigned RSP_DEPTH = PUSH + 2;
  localparam int unsigned OUTSTANDING_W = $clog2(RSP_DEPTH + 1);
  localparam int unsigned BARRIER_W = $clog2(2 * ACTION_START + 4);

  // Maps of the six fields: four ranges, protocol and input
  localparam int unsigned NUM_MAPS = NUM_RANGE_FIELDS + 2;
  localparam int unsigned MAP_PROTO = NUM_RANGE_FIELDS;
  localparam int unsigned MAP_INPUT = NUM_RANGE_FIELDS + 1;

  function automatic int unsigned map_bank_rows(int unsigned m);
    if (m == MAP_PROTO) return PROTO_ROWS;
    if (m == MAP_INPUT) return INPUT_ROWS;
    return MAP_ROWS;
  endfunction

  function automatic logic [MEM_WORD_W-1:0] map_address(int unsigned m, logic bank,
                                                        logic [MEM_WORD_W-1:0] row);
    return bank ? MEM_WORD_W'(map_bank_rows(m)) + row : row;
  endfunction

  // Input
  logic base_ready;
  logic accept;
  logic active_bank;
  logic [OUTSTANDING_W-1:0] outstanding;
  logic rsp_pop;
  req_t req_q;

  // Central pipeline, indexed by cycles since acceptance
  logic [PUSH:1] valid_pipe;
  logic [PUSH:1] bank_pipe;
  logic [PUSH:2][TAG_W-1:0] tag_pipe;

  // Range fields
  logic [NUM_RANGE_FIELDS-1:0][ADDR_KEY_W-1:0] field_key;
  logic [NUM_RANGE_FIELDS-1:0] search_init_done;
  logic [NUM_RANGE_FIELDS-1:0] row_valid;
  logic [NUM_RANGE_FIELDS-1:0][INDEX_W-1:0] row_index;
  logic [NUM_RANGE_FIELDS-1:0] row_err;
  logic [NUM_RANGE_FIELDS-1:0] search_rvalid;
  logic [NUM_RANGE_FIELDS-1:0][ADDR_KEY_W:0] search_rdata;
  logic [NUM_RANGE_FIELDS-1:0] search_uncorr;
  mzp_ram_err_t level_err[NUM_RANGE_FIELDS][LEVELS];

  // Direct rows
  logic [ROW_W-1:0] input_source;
  logic [ROW_W-1:0] input_row_d;
  logic [ROW_W-1:0] proto_row_d;
  logic [ROW_W-1:0] input_row;
  logic [ROW_W-1:0] proto_row;

  // Maps and mask
  logic [NUM_MAPS-1:0][MEM_WORD_W-1:0] map_row;
  logic [NUM_MAPS-1:0] map_init_done;
  logic [NUM_MAPS-1:0][NUM_RULES-1:0] map_data;
  logic [NUM_MAPS-1:0] map_uncorr;
  logic [NUM_MAPS-1:0] map_win_rvalid;
  logic [NUM_MAPS-1:0][NUM_RULES-1:0] map_win_rdata;
  logic [NUM_MAPS-1:0] map_win_uncorr;
  mzp_ram_err_t [NUM_MAPS-1:0] map_err;
  logic mask_init_done;
  logic [NUM_RULES-1:0] mask_data;
  logic mask_uncorr;
  logic mask_win_rvalid;
  logic [NUM_RULES-1:0] mask_win_rdata;
  logic mask_win_uncorr;
  mzp_ram_err_t mask_err;

  // Match and priority
  logic err_start;
  logic err_map1_q;
  logic err_map2_q;
  logic [NUM_RULES-1:0] match_all;
  logic [NUM_RULES-1:0] excl_match_q;
  logic [NUM_RULES-1:0] mon_match_q;
  logic err_and_q;
  logic err_group_q;
  logic err_pick_q;
  logic excl_hit;
  logic [RULE_INDEX_W-1:0] excl_rule;
  logic mon_hit;
  logic [RULE_INDEX_W-1:0] mon_rule;

  // Actions
  logic excl_read;
  logic mon_read;
  logic [ACTION_W-1:0] excl_data;
  logic [ACTION_W-1:0] mon_data;
  logic excl_uncorr;
  logic mon_uncorr;
  logic [1:0] action_init_done;
  mzp_ram_err_t [1:0] action_err;
  logic action_win_rvalid;
  logic [ACTION_W-1:0] action_win_rdata;
  logic action_win_uncorr;
  logic unused_mon_win_rvalid;
  logic [ACTION_W-1:0] unused_mon_win_rdata;
  logic unused_mon_win_uncorr;
  logic [1:0] excl_hit_q;
  logic [1:0][RULE_INDEX_W-1:0] excl_rule_q;
  logic [1:0] excl_read_q;
  logic [1:0] mon_hit_q;
  logic [1:0][RULE_INDEX_W-1:0] mon_rule_q;
  logic [1:0] mon_read_q;
  logic [1:0] err_action_q;
  logic err_final;

  // Output
  rsp_t rsp_in;
  logic rsp_push;
  logic rsp_in_ready;
  logic [$clog2(RSP_DEPTH+1)-1:0] rsp_count;

  // Window
  logic win_force;
  logic win_grant;
  logic win_target_busy;
  win_target_t win_target;
  logic [MEM_WORD_W-1:0] win_word;
  logic win_we;
  logic [WIN_DATA_W-1:0] win_wdata;
  logic win_bank;
  logic win_rvalid;
  logic [WIN_DATA_W-1:0] win_rdata;
  logic win_uncorr;

  // Barrier
  logic [ACTION_START:0] marker;
  logic [ACTION_START:0] busy;
  logic [ACTION_START:0] busy_after;
  logic [ACTION_START:0] complete;
  logic [BARRIER_W-1:0] barrier_pending;

  assign init_done = &search_init_done && &map_init_done && mask_init_done && &action_init_done;

  // Accept a lookup when its response is sure to find room
  assign base_ready = run && init_done && (32'(outstanding) < RSP_DEPTH);
  assign req_ready = base_ready && !win_force;
  assign accept = req_valid && req_ready;
  assign rsp_pop = rsp_valid && rsp_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + OUTSTANDING_W'(accept) - OUTSTANDING_W'(rsp_pop);
    end
  end

  // Swap banks in a cycle in which no lookup is accepted
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_bank <= 1'b0;
    end else if (win_grant && win_we && win_target.kind == WIN_SWAP) begin
      active_bank <= !active_bank;
    end
  end

  assign win_bank = !active_bank;

  always_ff @(posedge clk) begin
    if (accept) req_q <= req;
  end

  // Advance the central pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= '0;
      bank_pipe  <= '0;
    end else begin
      valid_pipe <= {valid_pipe[PUSH-1:1], accept};
      bank_pipe  <= {bank_pipe[PUSH-1:1], active_bank};
    end
  end

  always_ff @(posedge clk) begin
    tag_pipe[2] <= req_q.tag;
    for (int unsigned k = 3; k <= PUSH; k++) tag_pipe[k] <= tag_pipe[k-1];
  end

  // Search the range fields
  assign field_key[FIELD_SRC_ADDR] = req_q.key.src_addr;
  assign field_key[FIELD_DST_ADDR] = req_q.key.dst_addr;
  assign field_key[FIELD_SRC_PORT] = ADDR_KEY_W'(req_q.key.src_l4);
  assign field_key[FIELD_DST_PORT] = ADDR_KEY_W'(req_q.key.dst_l4);

  for (genvar f = 0; f < NUM_RANGE_FIELDS; f++) begin : g_field
    localparam int unsigned KEY_W = (f < 2) ? ADDR_KEY_W : PORT_KEY_W;
    localparam int unsigned DONE = (f < 2) ? ADDR_DONE : PORT_DONE;

    logic search_valid;
    logic [INDEX_W-1:0] search_index;
    logic search_err;
    logic [KEY_W:0] level_rdata;
    logic [LOG-1:0] level_word;

    assign level_word = LOG'(win_word);

    mzp_gfilter_search #(
        .KEY_W     (KEY_W),
        .NUM_BOUNDS(NUM_BOUNDS),
        .RAM_ID    (RAM_ID_BASE + f)
    ) u_search (
        .clk(clk),
        .rst_n(rst_n),
        .ram_ctl(ram_ctl),
        .ram_err(level_err[f]),
        .init_done(search_init_done[f]),
        .in_valid(valid_pipe[SEARCH_START]),
        .in_bank(bank_pipe[SEARCH_START]),
        .in_key(field_key[f][KEY_W-1:0]),
        .out_valid(search_valid),
        .out_index(search_index),
        .out_err(search_err),
        .win_grant (win_grant && win_target.kind == WIN_MEM && 32'(win_target.field) == f &&
                    32'(win_target.mem) >= MEM_LEVEL0),
        .win_level($clog2(LEVELS)'(win_target.mem - MEM_NUM_W'(MEM_LEVEL0))),
        .win_we(win_we),
        .win_bank(win_bank),
        .win_word(level_word),
        .win_wdata(win_wdata[KEY_W:0]),
        .win_rvalid(search_rvalid[f]),
        .win_rdata(level_rdata),
        .win_uncorr(search_uncorr[f])
    );

    assign search_rdata[f] = (ADDR_KEY_W + 1)'(level_rdata);

    // Line the fields up at the map read
    mzp_gfilter_delay #(
        .WIDTH(INDEX_W + 2),
        .DELAY(MAP_START - DONE)
    ) u_align (
        .clk     (clk),
        .rst_n   (rst_n),
        .in_data ({search_valid, search_err, search_index}),
        .out_data({row_valid[f], row_err[f], row_index[f]})
    );
  end

  // Index the protocol map by IP version and the input map by direction and source
  always_comb begin
    case (req_q.src)
      SRC_LINE: input_source = ROW_W'(req_q.in_if);
      SRC_FABRIC: input_source = ROW_W'(INPUT_ROW_FABRIC) + ROW_W'(req_q.in_port);
      SRC_PROC: input_source = ROW_W'(INPUT_ROW_PROC);
      default: input_source = ROW_W'(INPUT_ROW_OTHER);
    endcase
    input_row_d = req_q.egress ? ROW_W'(INPUT_SOURCE_ROWS) + input_source : input_source;
    proto_row_d = ROW_W'({req_q.key.v6, req_q.key.proto});
  end

  mzp_gfilter_delay #(
      .WIDTH(2 * ROW_W),
      .DELAY(MAP_START - SEARCH_START)
  ) u_direct_align (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data ({input_row_d, proto_row_d}),
      .out_data({input_row, proto_row})
  );

  always_comb begin
    for (int unsigned m = 0; m < NUM_RANGE_FIELDS; m++) map_row[m] = MEM_WORD_W'(row_index[m]);
    map_row[MAP_PROTO] = MEM_WORD_W'(proto_row);
    map_row[MAP_INPUT] = MEM_WORD_W'(input_row);
  end

  // Read the rule maps of every field, and the exclusive mask
  for (genvar m = 0; m < NUM_MAPS; m++) begin : g_map
    localparam int unsigned DEPTH = 2 * map_bank_rows(m);
    localparam int unsigned AW = $clog2(DEPTH);
    localparam int unsigned RAM_ID = RAM_ID_BASE + ((m < NUM_RANGE_FIELDS) ? m : FIELD_DIRECT);
    localparam int unsigned MEM_NUM = (m == MAP_INPUT) ? MEM_INPUT : MEM_MAP;
    localparam int unsigned WIN_FIELD = (m < NUM_RANGE_FIELDS) ? m : FIELD_DIRECT;

    mzp_gfilter_mem #(
        .DATA_W  (NUM_RULES),
        .DEPTH   (DEPTH),
        .RAM_ID  (RAM_ID),
        .MEM_NUM (MEM_NUM),
        .READ_REG(1'b1)
    ) u_map (
        .clk(clk),
        .rst_n(rst_n),
        .ctl(ram_ctl),
        .err(map_err[m]),
        .init_done(map_init_done[m]),
        .rd(valid_pipe[MAP_START]),
        .rd_addr(AW'(map_address(m, bank_pipe[MAP_START], map_row[m]))),
        .rdata(map_data[m]),
        .uncorr(map_uncorr[m]),
        .win_grant (win_grant && win_target.kind == WIN_MEM &&
                    32'(win_target.field) == WIN_FIELD && 32'(win_target.mem) == MEM_NUM),
        .win_we(win_we),
        .win_addr(AW'(map_address(m, win_bank, win_word))),
        .win_wdata(win_wdata[NUM_RULES-1:0]),
        .win_rvalid(map_win_rvalid[m]),
        .win_rdata(map_win_rdata[m]),
        .win_uncorr(map_win_uncorr[m])
    );
  end

  mzp_gfilter_mem #(
      .DATA_W  (NUM_RULES),
      .DEPTH   (2),
      .RAM_ID  (RAM_ID_BASE + FIELD_ACTION),
      .MEM_NUM (MEM_MASK),
      .READ_REG(1'b1)
  ) u_mask (
      .clk(clk),
      .rst_n(rst_n),
      .ctl(ram_ctl),
      .err(mask_err),
      .init_done(mask_init_done),
      .rd(valid_pipe[MAP_START]),
      .rd_addr(bank_pipe[MAP_START]),
      .rdata(mask_data),
      .uncorr(mask_uncorr),
      .win_grant (win_grant && win_target.kind == WIN_MEM &&
                  32'(win_target.field) == FIELD_ACTION && 32'(win_target.mem) == MEM_MASK),
      .win_we(win_we),
      .win_addr(win_bank),
      .win_wdata(win_wdata[NUM_RULES-1:0]),
      .win_rvalid(mask_win_rvalid),
      .win_rdata(mask_win_rdata),
      .win_uncorr(mask_win_uncorr)
  );

  // Collect the errors of the searches on their way to the maps
  always_comb begin
    err_start = 1'b0;
    for (int unsigned f = 0; f < NUM_RANGE_FIELDS; f++) err_start = err_start || row_err[f];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_map1_q <= 1'b0;
      err_map2_q <= 1'b0;
    end else begin
      err_map1_q <= valid_pipe[MAP_START] && err_start;
      err_map2_q <= err_map1_q;
    end
  end

  // AND the maps and split the matches by the exclusive mask
  always_comb begin
    match_all = '1;
    for (int unsigned m = 0; m < NUM_MAPS; m++) match_all = match_all & map_data[m];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      excl_match_q <= '0;
      mon_match_q  <= '0;
      err_and_q    <= 1'b0;
    end else begin
      excl_match_q <= valid_pipe[AND_CYCLE] ? (match_all & mask_data) : '0;
      mon_match_q  <= valid_pipe[AND_CYCLE] ? (match_all & ~mask_data) : '0;
      err_and_q    <= err_map2_q || (valid_pipe[AND_CYCLE] && (|map_uncorr || mask_uncorr));
    end
  end

  // Find the lowest matching rule of each kind
  mzp_gfilter_encode #(
      .N(NUM_RULES)
  ) u_excl_encode (
      .clk  (clk),
      .rst_n(rst_n),
      .match(excl_match_q),
      .hit  (excl_hit),
      .index(excl_rule)
  );

  mzp_gfilter_encode #(
      .N(NUM_RULES)
  ) u_mon_encode (
      .clk  (clk),
      .rst_n(rst_n),
      .match(mon_match_q),
      .hit  (mon_hit),
      .index(mon_rule)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_group_q <= 1'b0;
      err_pick_q  <= 1'b0;
    end else begin
      err_group_q <= err_and_q;
      err_pick_q  <= err_group_q;
    end
  end

  // Read the actions of both winners, from two copies of the action table
  assign excl_read = valid_pipe[ACTION_START] && excl_hit;
  assign mon_read  = valid_pipe[ACTION_START] && mon_hit;

  mzp_gfilter_mem #(
      .DATA_W  (ACTION_W),
      .DEPTH   (2 * NUM_RULES),
      .RAM_ID  (RAM_ID_BASE + FIELD_ACTION),
      .MEM_NUM (MEM_ACTION_EXCL),
      .READ_REG(1'b1)
  ) u_excl_action (
      .clk(clk),
      .rst_n(rst_n),
      .ctl(ram_ctl),
      .err(action_err[0]),
      .init_done(action_init_done[0]),
      .rd(excl_read),
      .rd_addr({bank_pipe[ACTION_START], excl_rule}),
      .rdata(excl_data),
      .uncorr(excl_uncorr),
      .win_grant (win_grant && win_target.kind == WIN_MEM &&
                  32'(win_target.field) == FIELD_ACTION && 32'(win_target.mem) == MEM_ACTION_EXCL),
      .win_we(win_we),
      .win_addr({win_bank, RULE_INDEX_W'(win_word)}),
      .win_wdata(win_wdata[ACTION_W-1:0]),
      .win_rvalid(action_win_rvalid),
      .win_rdata(action_win_rdata),
      .win_uncorr(action_win_uncorr)
  );

  // The monitor copy takes every action write and answers no window read
  mzp_gfilter_mem #(
      .DATA_W  (ACTION_W),
      .DEPTH   (2 * NUM_RULES),
      .RAM_ID  (RAM_ID_BASE + FIELD_ACTION),
      .MEM_NUM (MEM_ACTION_MON),
      .READ_REG(1'b1)
  ) u_mon_action (
      .clk(clk),
      .rst_n(rst_n),
      .ctl(ram_ctl),
      .err(action_err[1]),
      .init_done(action_init_done[1]),
      .rd(mon_read),
      .rd_addr({bank_pipe[ACTION_START], mon_rule}),
      .rdata(mon_data),
      .uncorr(mon_uncorr),
      .win_grant (win_grant && win_we && win_target.kind == WIN_MEM &&
                  32'(win_target.field) == FIELD_ACTION && 32'(win_target.mem) == MEM_ACTION_EXCL),
      .win_we(1'b1),
      .win_addr({win_bank, RULE_INDEX_W'(win_word)}),
      .win_wdata(win_wdata[ACTION_W-1:0]),
      .win_rvalid(unused_mon_win_rvalid),
      .win_rdata(unused_mon_win_rdata),
      .win_uncorr(unused_mon_win_uncorr)
  );

  // Carry the winners to their action data
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      excl_hit_q   <= '0;
      excl_rule_q  <= '0;
      excl_read_q  <= '0;
      mon_hit_q    <= '0;
      mon_rule_q   <= '0;
      mon_read_q   <= '0;
      err_action_q <= '0;
    end else begin
      excl_hit_q   <= {excl_hit_q[0], excl_hit};
      excl_rule_q  <= {excl_rule_q[0], excl_rule};
      excl_read_q  <= {excl_read_q[0], excl_read};
      mon_hit_q    <= {mon_hit_q[0], mon_hit};
      mon_rule_q   <= {mon_rule_q[0], mon_rule};
      mon_read_q   <= {mon_read_q[0], mon_read};
      err_action_q <= {err_action_q[0], err_pick_q};
    end
  end

  // Form the response
  assign err_final = err_action_q[1] || (excl_read_q[1] && excl_uncorr) ||
      (mon_read_q[1] && mon_uncorr);
  assign rsp_push = valid_pipe[PUSH];

  always_comb begin
    rsp_in = '0;
    rsp_in.tag = tag_pipe[PUSH];
    rsp_in.err = err_final;
    if (!err_final && excl_hit_q[1]) begin
      rsp_in.excl_hit = 1'b1;
      rsp_in.excl_rule = RULE_W'(excl_rule_q[1]);
      rsp_in.excl_action = mzp_action_t'(excl_data);
    end
    if (!err_final && mon_hit_q[1]) begin
      rsp_in.mon_hit = 1'b1;
      rsp_in.mon_rule = RULE_W'(mon_rule_q[1]);
      rsp_in.mon_action = mzp_action_t'(mon_data);
    end
  end

  mzp_fifo #(
      .T    (rsp_t),
      .DEPTH(RSP_DEPTH)
  ) u_rsp (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rsp_push),
      .in_ready (rsp_in_ready),
      .in_data  (rsp_in),
      .out_valid(rsp_valid),
      .out_ready(rsp_ready),
      .out_data (rsp),
      .count    (rsp_count)
  );

  // Find whether a lookup reads the window's memory in this cycle
  always_comb begin
    win_target_busy = 1'b0;
    if (32'(win_target.field) < NUM_RANGE_FIELDS) begin
      if (32'(win_target.mem) == MEM_MAP) win_target_busy = valid_pipe[MAP_START];
      for (int unsigned l = 0; l < LEVELS; l++) begin
        if (32'(win_target.mem) == MEM_LEVEL0 + l) begin
          win_target_busy =
              valid_pipe[level_start((win_target.field<3'd2)?ADDR_KEY_W : PORT_KEY_W, l)];
        end
      end
    end else if (32'(win_target.field) == FIELD_ACTION && 32'(win_target.mem) != MEM_MASK) begin
      win_target_busy = valid_pipe[ACTION_START];
    end else begin
      win_target_busy = valid_pipe[MAP_START];
    end
  end

  // Merge the window read data
  always_comb begin
    win_rvalid = |search_rvalid || |map_win_rvalid || mask_win_rvalid || action_win_rvalid;
    win_uncorr = |search_uncorr || |map_win_uncorr || mask_win_uncorr || action_win_uncorr;
    win_rdata  = WIN_DATA_W'(mask_win_rdata) | WIN_DATA_W'(action_win_rdata);
    for (int unsigned f = 0; f < NUM_RANGE_FIELDS; f++) begin
      win_rdata = win_rdata | WIN_DATA_W'(search_rdata[f]);
    end
    for (int unsigned m = 0; m < NUM_MAPS; m++)
    win_rdata = win_rdata | WIN_DATA_W'(map_win_rdata[m]);
  end

  mzp_gfilter_window #(
      .NUM_RULES(NUM_RULES),
      .DATA_W   (WIN_DATA_W)
  ) u_window (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_done     (init_done),
      .tbl_req_valid (tbl_req_valid),
      .tbl_req_ready (tbl_req_ready),
      .tbl_req       (tbl_req),
      .tbl_rsp_valid (tbl_rsp_valid),
      .tbl_rsp       (tbl_rsp),
      .lookup_waiting(req_valid && base_ready),
      .target_busy   (win_target_busy),
      .force_slot    (win_force),
      .grant         (win_grant),
      .active_bank   (active_bank),
      .target        (win_target),
      .word          (win_word),
      .we            (win_we),
      .wdata         (win_wdata),
      .rd_valid      (win_rvalid),
      .rd_data       (win_rdata),
      .rd_uncorr     (win_uncorr)
  );

  // Pass on every error report, one per identifier and cycle. The reports travel in unpacked
  // arrays, because Verilator 5.052 wrote zero to the top word of the packed 64-rule report vector,
  // which held only the last boundary level's valid and uncorrectable bits, and lost its reports.
  for (genvar f = 0; f < NUM_RANGE_FIELDS; f++) begin : g_field_err
    mzp_ram_err_t merge_err[LEVELS+1];

    always_comb begin
      merge_err[0] = map_err[f];
      for (int l = 0; l < LEVELS; l++) merge_err[l+1] = level_err[f][l];
    end

    mzp_gfilter_err_merge #(
        .SOURCES(LEVELS + 1)
    ) u_merge (
        .clk    (clk),
        .rst_n  (rst_n),
        .in_err (merge_err),
        .out_err(ram_err[f])
    );
  end

  mzp_ram_err_t direct_err[2];
  mzp_ram_err_t table_err [3];

  always_comb begin
    direct_err[0] = map_err[MAP_PROTO];
    direct_err[1] = map_err[MAP_INPUT];
    table_err[0]  = action_err[0];
    table_err[1]  = action_err[1];
    table_err[2]  = mask_err;
  end

  mzp_gfilter_err_merge #(
      .SOURCES(2)
  ) u_direct_merge (
      .clk    (clk),
      .rst_n  (rst_n),
      .in_err (direct_err),
      .out_err(ram_err[FIELD_DIRECT])
  );

  mzp_gfilter_err_merge #(
      .SOURCES(3)
  ) u_action_merge (
      .clk    (clk),
      .rst_n  (rst_n),
      .in_err (table_err),
      .out_err(ram_err[FIELD_ACTION])
  );

  // Answer each barrier once no lookup accepted up to its cycle still has a table read to make
  always_comb begin
    busy = '0;
    busy[0] = accept;
    for (int unsigned k = 1; k < ACTION_START; k++) busy[k] = valid_pipe[k];
    busy_after[ACTION_START] = 1'b0;
    for (int k = ACTION_START - 1; k >= 0; k--) busy_after[k] = busy_after[k+1] || busy[k];
  end

  assign complete = marker & ~busy_after;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marker[ACTION_START:1] <= '0;
      barrier_pending <= '0;
    end else begin
      marker[ACTION_START:1] <= marker[ACTION_START-1:0] & ~complete[ACTION_START-1:0];
      barrier_pending <= barrier_pending + BARRIER_W'($countones(
          complete
      )) - BARRIER_W'(barrier_pending != '0);
    end
  end

  assign marker[0] = tbl_barrier_req;
  assign tbl_barrier_done = (barrier_pending != '0);

  // Registers and events
  mzp_gfilter_regs #(
      .NUM_RULES    (NUM_RULES),
      .OUTSTANDING_W(OUTSTANDING_W)
  ) u_regs (
      .clk            (clk),
      .rst_n          (rst_n),
      .csr_req        (csr_req),
      .csr_rsp        (csr_rsp),
      .lookup_done    (rsp_push),
      .lookup_excl_hit(rsp_in.excl_hit),
      .lookup_mon_hit (rsp_in.mon_hit),
      .lookup_err     (rsp_in.err),
      .active_bank    (active_bank),
      .init_done      (init_done),
      .outstanding    (outstanding)
  );

  // Uncorrectable words already raise their interrupt through the error collector
  assign irq_evt = '0;

  // Assertions
  a_req_valid_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && !req_ready |=> req_valid && $stable(
      req
  ));
  a_rsp_valid_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid && !rsp_ready |=> rsp_valid && $stable(
      rsp
  ));
  a_no_ready_before_run :
  assert property (@(posedge clk) disable iff (!rst_n) !run |-> !req_ready);
  a_rsp_space :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_push |-> rsp_in_ready);
  a_swap_between_lookups :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(accept && win_grant && win_target.kind == WIN_SWAP));
  a_outstanding_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(outstanding) <= RSP_DEPTH);
  a_outstanding_covers :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(rsp_count) <= 32'(outstanding));
  for (genvar f = 0; f < NUM_RANGE_FIELDS; f++) begin : g_assert_align
    a_fields_aligned :
    assert property (@(posedge clk) disable iff (!rst_n) row_valid[f] == valid_pipe[MAP_START]);
  end
  a_barrier_drained :
  assert property (@(posedge clk) disable iff (!rst_n) !marker[ACTION_START] || complete[ACTION_START]);
  a_barrier_room :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(barrier_pending) + 32'($countones(
      complete
  )) < (1 << BARRIER_W));
  a_map_reads_return :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_pipe[MAP_START] |-> ##MAP_TO_AND valid_pipe[AND_CYCLE]);
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {req_valid, rsp_ready, tbl_req_valid, tbl_barrier_req, run}
  ));

endmodule
