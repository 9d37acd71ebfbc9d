// Fabric cell planner

module mzp_oseg_fab_plan #(
    parameter mzp_pkg::mzp_cfg_t CFG = mzp_pkg::MZP_CFG_DEFAULT,
    parameter type SEG_CMD_T = mzp_pkg::mzp_seg_cmd_t,
    parameter int unsigned RAM_ID_BASE = mzp_pkg::RAMID_OSEG_BASE,
    parameter int unsigned JOB_DEPTH = 32,
    localparam int unsigned NUM_RAMS = 4,
    localparam int unsigned NUM_PORTS = CFG.num_fab_ports,
    localparam int unsigned NUM_VOQ = CFG.num_fab_ports * CFG.num_classes,
    localparam int unsigned PORT_W = mzp_pkg::PORT_W,
    localparam int unsigned VOQ_W = mzp_oseg_pkg::VOQ_W
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 run,
    input  mzp_pkg::mzp_ram_ctl_t                ram_ctl,
    output mzp_pkg::mzp_ram_err_t [NUM_RAMS-1:0] ram_err,
    output logic                                 init_done,

    // Commands from the fabric scheduler
    input  logic     cmd_valid,
    output logic     cmd_ready,
    input  SEG_CMD_T cmd,

    // Transmit credits and their state
    input  logic                 credit_valid,
    input  logic [   PORT_W-1:0] credit_dst,
    output logic [NUM_PORTS-1:0] dst_credit_ok,
    output logic [  NUM_VOQ-1:0] voq_parked,

    // Control cells take a credit ahead of data
    input  logic              ctrl_valid,
    input  logic [PORT_W-1:0] ctrl_dst,
    output logic              ctrl_take,

    // Chain walk
    output logic                  rd_job_valid,
    input  logic                  rd_job_ready,
    output mzp_oseg_pkg::rd_job_t rd_job,

    // Where the chain walk stopped for a parked job
    input logic                            park_valid,
    input logic                [VOQ_W-1:0] park_voq,
    input mzp_pkg::mzp_chunk_t             park_chunk,

    // Cell jobs in stream order
    output logic                   job_valid,
    input  logic                   job_ready,
    output mzp_oseg_pkg::fab_job_t job,
    output logic                   job_err,

    // Counter events
    output logic evt_park,
    output logic evt_lost
);

  import mzp_pkg::*;
  import mzp_oseg_pkg::*;

  localparam int unsigned VOQ_AW = (NUM_VOQ > 1) ? $clog2(NUM_VOQ) : 1;
  localparam int unsigned PORT_AW = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam int unsigned PARK_W = $bits(park_word_t);
  localparam int unsigned FOLLOW_W = $bits(follow_word_t);

  typedef enum logic [1:0] {
    RES_IDLE,
    RES_READ,
    RES_PLAN,
    RES_FOLLOW
  } res_state_e;

  // Credits, sequence numbers and parking flags
  logic [NUM_PORTS-1:0][CREDIT_W-1:0] credit_q;
  logic [NUM_VOQ-1:0][SEQ_W-1:0] seq_q;
  logic [NUM_VOQ-1:0] parked_q;
  logic [NUM_VOQ-1:0] follow_q;
  logic [NUM_VOQ-1:0] chunk_ok_q;

  // Open run and its last cell
  logic run_valid_q;
  logic [VOQ_W-1:0] run_voq_q;
  logic [1:0] fill_q;
  logic open_sop_q;
  logic [SEQ_W-1:0] open_seq_q;
  logic close_due_q;

  // Resume sequence
  res_state_e res_state_q;
  logic [VOQ_W-1:0] res_voq_q;
  logic res_burst_last_q;
  logic res_bad_q;
  logic res_follow_bad_q;
  logic res_has_follow_q;
  park_word_t res_park_q;
  mzp_chunk_t res_chunk_q;
  follow_word_t res_follow_q;

  // Input command
  logic [VOQ_W-1:0] cmd_voq;
  logic input_live;
  logic input_resume;
  logic input_follow;
  logic input_new;

  // Candidate job
  logic cand_valid;
  logic cand_new;
  logic cand_from_input;
  logic cand_from_resume;
  logic cand_from_follow;
  logic [VOQ_W-1:0] cand_voq;
  logic [QUAD_W-1:0] cand_quad;
  mzp_chunk_t cand_chunk;
  mzp_desc_t cand_desc;
  mzp_qid_t cand_qid;
  logic cand_burst_last;
  logic cand_skip;

  // Plan arithmetic
  logic open_cell;
  logic same_run;
  logic [PORT_W-1:0] cand_dst;
  logic [1:0] fill;
  logic [QUAD_W-1:0] total_quads;
  logic [QUAD_W-1:0] quads;
  logic [QUAD_W-1:0] room;
  logic [QUAD_W-1:0] need_cells;
  logic [CREDIT_W-1:0] credit;
  logic [QUAD_W-1:0] cells;
  logic [QUAD_W+2:0] reach;
  logic [QUAD_W-1:0] placed;
  logic park;
  logic [1:0] fill_next;
  logic [SEQ_W-1:0] seq_base;
  logic [SEQ_W-1:0] seq_first;

  // Actions
  logic job_room;
  logic rd_room;
  logic need_close;
  logic do_close;
  logic do_plan;
  logic do_resume;
  logic do_resume_drop;
  logic do_follow_store;
  logic do_skip;
  logic [CREDIT_W-1:0] plan_take;

  logic job_in_valid;
  logic job_in_ready;
  fab_job_t job_in;
  logic rd_in_valid;
  logic rd_in_ready;
  rd_job_t rd_in;

  logic park_we;
  park_word_t park_wdata;
  logic park_rvalid;
  logic [PARK_W-1:0] park_rdata;
  logic park_uncorr;
  logic follow_rvalid;
  logic [FOLLOW_W-1:0] follow_rdata;
  logic follow_uncorr;
  logic chunk_rvalid;
  logic [CHUNK_W-1:0] chunk_rdata;
  logic chunk_uncorr;
  logic [NUM_RAMS-1:0] ram_init_done;
  logic [VOQ_AW-1:0] cmd_index;
  logic [VOQ_AW-1:0] cand_index;
  logic [VOQ_AW-1:0] park_index;
  logic [1:0] unused_rd_count;
  logic [$clog2(JOB_DEPTH+3)-1:0] unused_job_count;
  logic unused_park_corr;
  logic unused_follow_corr;
  logic unused_chunk_corr;
  logic unused_ok;

  // Classify the input command
  assign cmd_voq = VOQ_W'(cmd.qid.index);
  assign cmd_index = VOQ_AW'(cmd.qid.index);
  assign park_index = VOQ_AW'(park_voq);
  assign input_live = run && cmd_valid && (res_state_q == RES_IDLE);
  assign input_resume = input_live && cmd.resume;
  assign input_follow = input_live && !cmd.resume && parked_q[cmd_index];
  assign input_new = input_live && !cmd.resume && !parked_q[cmd_index];

  // Pick the job to plan: resumed packet, its follower, or a new packet
  always_comb begin
    cand_valid = 1'b0;
    cand_from_input = 1'b0;
    cand_from_resume = 1'b0;
    cand_from_follow = 1'b0;
    cand_voq = cmd_voq;
    cand_quad = '0;
    cand_chunk = cmd.desc.head;
    cand_desc = cmd.desc;
    cand_qid = cmd.qid;
    cand_burst_last = cmd.burst_last;
    cand_skip = 1'b0;
    case (res_state_q)
      RES_PLAN: begin
        cand_valid = 1'b1;
        cand_from_resume = 1'b1;
        cand_voq = res_voq_q;
        cand_quad = res_park_q.quad;
        cand_chunk = res_chunk_q;
        cand_desc = res_park_q.desc;
        cand_qid = res_park_q.qid;
        cand_burst_last = res_has_follow_q ? 1'b0 : res_burst_last_q;
        cand_skip = res_bad_q;
      end
      RES_FOLLOW: begin
        cand_valid = 1'b1;
        cand_from_follow = 1'b1;
        cand_voq = res_voq_q;
        cand_chunk = res_follow_q.desc.head;
        cand_desc = res_follow_q.desc;
        cand_qid = res_follow_q.qid;
        cand_burst_last = res_follow_q.burst_last;
        cand_skip = res_follow_bad_q;
      end
      default: begin
        cand_valid = input_new;
        cand_from_input = input_new;
      end
    endcase
  end
  assign cand_new = (cand_quad == '0);
  assign cand_index = VOQ_AW'(cand_voq);

  // Work out how far the packet gets on the credits of its destination
  assign open_cell = run_valid_q && (fill_q != 2'd0);
  assign same_run = run_valid_q && (run_voq_q == cand_voq);
  assign cand_dst = PORT_W'(cand_voq >> CLASS_W);
  assign fill = same_run ? fill_q : 2'd0;
  assign total_quads = stored_quads(cand_desc.len);
  assign quads = total_quads - cand_quad;
  assign room = (fill != 2'd0) ? QUAD_W'(3'd4 - 3'(fill)) : '0;
  assign need_cells = (quads > room) ? QUAD_W'((quads - room + QUAD_W'(3)) >> 2) : '0;
  assign credit = credit_q[PORT_AW'(cand_dst)];
  assign cells = (32'(need_cells) > 32'(credit)) ? QUAD_W'(credit) : need_cells;
  assign reach = (QUAD_W + 3)'(room) + {1'b0, cells, 2'b00};
  assign placed = (32'(reach) < 32'(quads)) ? QUAD_W'(reach) : quads;
  assign park = (placed != quads);
  assign fill_next = park ? 2'd0 : 2'(fill + 2'(placed));
  assign seq_base = seq_q[cand_index];
  assign seq_first = (fill != 2'd0) ? open_seq_q : seq_base;

  // Choose this cycle's action
  assign job_room = job_in_ready;
  assign rd_room = rd_in_ready;
  always_comb begin
    need_close = 1'b0;
    if (open_cell) begin
      if (cand_valid) begin
        need_close = !same_run || (cand_new && open_sop_q);
      end else if (input_live) begin
        need_close = !(input_new && (cmd_voq == run_voq_q));
      end else begin
        need_close = close_due_q && (res_state_q == RES_IDLE);
      end
    end
  end
  assign do_close = run && need_close && job_room;
  assign do_skip = run && !need_close && cand_valid && cand_skip;
  assign do_plan = run && !need_close && cand_valid && !cand_skip && job_room && rd_room;
  assign do_resume = input_resume && parked_q[cmd_index] && !need_close && chunk_ok_q[cmd_index];
  assign do_resume_drop = input_resume && !parked_q[cmd_index];
  assign do_follow_store = input_follow;
  assign cmd_ready = do_resume || do_resume_drop || do_follow_store || (cand_from_input && do_plan);
  assign plan_take = do_plan ? CREDIT_W'(cells) : '0;

  // Control cells wait while data reserves the same destination
  assign ctrl_take = run && ctrl_valid && (credit_q[PORT_AW'(ctrl_dst)] != '0) &&
      !(do_plan && (cand_dst == ctrl_dst));

  // Jobs for the chain walk and the cell formatter
  always_comb begin
    rd_in = '0;
    rd_in.park = park;
    rd_in.empty = (placed == '0);
    rd_in.voq = cand_voq;
    rd_in.start = OFFSET_W'({cand_quad, 4'h0});
    rd_in.stop = park ? OFFSET_W'({cand_quad + placed, 4'h0}) : stored_bytes(cand_desc.len);
    rd_in.chunk = cand_chunk;
    job_in = '0;
    if (do_close) begin
      job_in.close = 1'b1;
      job_in.voq   = run_voq_q;
    end else begin
      job_in.pkt_start = cand_new;
      job_in.pkt_end = !park;
      job_in.park = park;
      job_in.voq = cand_voq;
      job_in.seq = seq_first;
      job_in.start_quad = cand_quad;
      job_in.stop_quad = cand_quad + placed;
      job_in.desc = cand_desc;
      job_in.qid = cand_qid;
    end
  end
  assign rd_in_valid  = do_plan;
  assign job_in_valid = do_close || (do_plan && (placed != '0));

  mzp_fifo #(
      .T    (rd_job_t),
      .DEPTH(2)
  ) u_rd_jobs (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rd_in_valid),
      .in_ready (rd_in_ready),
      .in_data  (rd_in),
      .out_valid(rd_job_valid),
      .out_ready(rd_job_ready),
      .out_data (rd_job),
      .count    (unused_rd_count)
  );

  mzp_fifo_ram #(
      .T     (fab_job_t),
      .DEPTH (JOB_DEPTH),
      .RAM_ID(RAM_ID_BASE + 3)
  ) u_jobs (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (job_in_valid),
      .in_ready (job_in_ready),
      .in_data  (job_in),
      .out_valid(job_valid),
      .out_ready(job_ready),
      .out_data (job),
      .out_err  (job_err),
      .count    (unused_job_count),
      .ctl      (ram_ctl),
      .err      (ram_err[3]),
      .init_done(ram_init_done[3])
  );

  // Parked packets, their followers and their chunks
  assign park_we = do_plan && park;
  always_comb begin
    park_wdata = '0;
    park_wdata.quad = cand_quad + placed;
    park_wdata.desc = cand_desc;
    park_wdata.qid = cand_qid;
  end

  mzp_ram_tp #(
      .DATA_W(PARK_W),
      .DEPTH (NUM_VOQ),
      .RAM_ID(RAM_ID_BASE)
  ) u_park_ram (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_en      (park_we),
      .wr_addr    (cand_index),
      .wr_data    (park_wdata),
      .rd_en      (do_resume),
      .rd_addr    (cmd_index),
      .rvalid     (park_rvalid),
      .rdata      (park_rdata),
      .rerr_corr  (unused_park_corr),
      .rerr_uncorr(park_uncorr),
      .ctl        (ram_ctl),
      .err        (ram_err[0]),
      .init_done  (ram_init_done[0])
  );

  mzp_ram_tp #(
      .DATA_W(FOLLOW_W),
      .DEPTH (NUM_VOQ),
      .RAM_ID(RAM_ID_BASE + 1)
  ) u_follow_ram (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_en      (do_follow_store),
      .wr_addr    (cmd_index),
      .wr_data    ({cmd.burst_last, cmd.desc, cmd.qid}),
      .rd_en      (do_resume),
      .rd_addr    (cmd_index),
      .rvalid     (follow_rvalid),
      .rdata      (follow_rdata),
      .rerr_corr  (unused_follow_corr),
      .rerr_uncorr(follow_uncorr),
      .ctl        (ram_ctl),
      .err        (ram_err[1]),
      .init_done  (ram_init_done[1])
  );

  mzp_ram_tp #(
      .DATA_W(CHUNK_W),
      .DEPTH (NUM_VOQ),
      .RAM_ID(RAM_ID_BASE + 2)
  ) u_chunk_ram (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_en      (park_valid),
      .wr_addr    (park_index),
      .wr_data    (park_chunk),
      .rd_en      (do_resume),
      .rd_addr    (cmd_index),
      .rvalid     (chunk_rvalid),
      .rdata      (chunk_rdata),
      .rerr_corr  (unused_chunk_corr),
      .rerr_uncorr(chunk_uncorr),
      .ctl        (ram_ctl),
      .err        (ram_err[2]),
      .init_done  (ram_init_done[2])
  );

  assign init_done = &ram_init_done;

  // Credits per destination
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= '0;
    end else if (!run) begin
      credit_q <= '0;
    end else begin
      for (int unsigned d = 0; d < NUM_PORTS; d++) begin
        credit_q[d] <= credit_q[d] + CREDIT_W'(credit_valid && (credit_dst == PORT_W'(d)))
            - ((cand_dst == PORT_W'(d)) ? plan_take : '0)
            - CREDIT_W'(ctrl_take && (ctrl_dst == PORT_W'(d)));
      end
    end
  end

  for (genvar d = 0; d < NUM_PORTS; d++) begin : g_credit_ok
    assign dst_credit_ok[d] = (credit_q[d] != '0);
  end

  // Stream state per VOQ
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_q <= '0;
      parked_q <= '0;
      follow_q <= '0;
      chunk_ok_q <= '0;
    end else if (!run) begin
      seq_q <= '0;
      parked_q <= '0;
      follow_q <= '0;
      chunk_ok_q <= '0;
    end else begin
      if (do_plan) seq_q[cand_index] <= seq_base + SEQ_W'(cells);
      if (park_valid) chunk_ok_q[park_index] <= 1'b1;
      if (do_follow_store) follow_q[cmd_index] <= 1'b1;
      if (do_plan && park) begin
        parked_q[cand_index]   <= 1'b1;
        chunk_ok_q[cand_index] <= 1'b0;
      end
      if ((do_plan || do_skip) && cand_from_resume && !(do_plan && park)) begin
        parked_q[cand_index] <= 1'b0;
      end
      if ((do_plan || do_skip) && cand_from_follow) follow_q[cand_index] <= 1'b0;
    end
  end

  assign voq_parked = parked_q;

  // Open run
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_valid_q <= 1'b0;
      run_voq_q <= '0;
      fill_q <= '0;
      open_sop_q <= 1'b0;
      open_seq_q <= '0;
      close_due_q <= 1'b0;
    end else if (!run) begin
      run_valid_q <= 1'b0;
      fill_q <= '0;
      close_due_q <= 1'b0;
    end else if (do_close) begin
      run_valid_q <= 1'b0;
      fill_q <= '0;
      open_sop_q <= 1'b0;
      close_due_q <= 1'b0;
    end else if (do_plan) begin
      run_valid_q <= !park;
      run_voq_q <= cand_voq;
      fill_q <= fill_next;
      close_due_q <= cand_burst_last && !park;
      if (cells != '0) open_seq_q <= seq_base + SEQ_W'(cells) - 1'b1;
      if (fill_next == 2'd0) open_sop_q <= 1'b0;
      else if (cells == '0) open_sop_q <= open_sop_q || cand_new;
      else open_sop_q <= (fill == 2'd0) && (cells == QUAD_W'(1)) && cand_new;
    end else if (!open_cell) begin
      close_due_q <= 1'b0;
    end
  end

  // Resume a parked packet, then its follower
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_state_q <= RES_IDLE;
      res_voq_q <= '0;
      res_burst_last_q <= 1'b0;
      res_bad_q <= 1'b0;
      res_follow_bad_q <= 1'b0;
      res_has_follow_q <= 1'b0;
      res_park_q <= '0;
      res_chunk_q <= '0;
      res_follow_q <= '0;
    end else if (!run) begin
      res_state_q <= RES_IDLE;
    end else begin
      case (res_state_q)
        RES_IDLE: begin
          if (do_resume) begin
            res_state_q <= RES_READ;
            res_voq_q <= cmd_voq;
            res_burst_last_q <= cmd.burst_last;
            res_has_follow_q <= follow_q[cmd_index];
          end
        end
        RES_READ: begin
          res_state_q <= RES_PLAN;
          res_park_q <= park_word_t'(park_rdata);
          res_chunk_q <= chunk_rdata;
          res_follow_q <= follow_word_t'(follow_rdata);
          res_bad_q <= park_uncorr || chunk_uncorr;
          res_follow_bad_q <= follow_uncorr;
        end
        RES_PLAN: begin
          // A packet that parks again keeps its follower waiting
          if (do_skip) res_state_q <= res_has_follow_q ? RES_FOLLOW : RES_IDLE;
          else if (do_plan) res_state_q <= (res_has_follow_q && !park) ? RES_FOLLOW : RES_IDLE;
        end
        default: begin
          if (do_plan || do_skip) res_state_q <= RES_IDLE;
        end
      endcase
    end
  end

  assign evt_park  = do_plan && park && !cand_from_resume;

  // VOQ numbers are carried one bit wider than the smaller builds need
  assign unused_ok = ^{park_voq, cmd_voq, cand_voq};
  assign evt_lost  = do_skip;

  // Assertions
  a_ram_read_lands :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_state_q == RES_READ |-> park_rvalid && follow_rvalid && chunk_rvalid);
  a_one_follower :
  assert property (@(posedge clk) disable iff (!rst_n) do_follow_store |-> !follow_q[cmd_index])
  else $error("mzp_oseg: a second command came for parked VOQ %0d", cmd_voq);
  a_voq_range :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid |-> 32'(cmd.qid.index) < NUM_VOQ);
  a_voq_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && !cmd.resume |-> cmd_voq == VOQ_W'({cmd.desc.out_port, cmd.desc.cls}));
  a_credit_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
      credit_valid |-> credit_q[PORT_AW'(credit_dst)] != '1);
  a_credit_dst_range :
  assert property (@(posedge clk) disable iff (!rst_n) credit_valid |-> 32'(credit_dst) < NUM_PORTS);
  a_ctrl_dst_range :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_valid |-> 32'(ctrl_dst) < NUM_PORTS);
  a_credit_covers :
  assert property (@(posedge clk) disable iff (!rst_n) do_plan |-> 32'(cells) <= 32'(credit));
  a_park_report_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      park_valid |-> parked_q[park_index] && !chunk_ok_q[park_index]);
  a_cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && !cmd_ready |=> cmd_valid && $stable(
      cmd
  ));
  a_classes :
  assert property (@(posedge clk) CFG.num_classes == (1 << CLASS_W));
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {cmd_valid, credit_valid, ctrl_valid, park_valid, rd_job_ready, job_ready}
  ));

endmodule
