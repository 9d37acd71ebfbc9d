// Fabric cell planner

module mzp_oseg_fab_plan #(
    parameter mzp_pkg::mzp_cfg_t CFG = mzp_pkg::MZP_CFG_DEFAULT,
    parameter type SEG_CMD_T = mzp_pkg::mzp_seg_cmd_t,
    parameter int unsigned RAM_ID_BASE = mzp_pkg::RAMID_OSEG_BASE,
    parameter int unsigned JOB_DEPTH = 32,
    localparam int unsigned NUM_RAMS = 4,
    localparam int unsigned NUM_VOQ = CFG.num_fab_ports * CFG.num_classes,
    localparam int unsigned PORT_W = mzp_pkg::PORT_W,
    localparam int unsigned VOQ_W = mzp_oseg_pkg::VOQ_W,
    localparam int unsigned QUAD_W = mzp_oseg_pkg::QUAD_W,
    localparam int unsigned AVAIL_W = mzp_oseg_pkg::AVAIL_W
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 run,
    input  mzp_pkg::mzp_ram_ctl_t                ram_ctl,
    output mzp_pkg::mzp_ram_err_t [NUM_RAMS-1:0] ram_err,
    output logic                                 init_done,

    // Commands from the fabric scheduler
    input  logic                   cmd_valid,
    output logic                   cmd_ready,
    input  SEG_CMD_T               cmd,
    output logic     [NUM_VOQ-1:0] voq_parked,

    // Planned cells and the credit state of their destination
    output logic                      plan_valid,
    output logic        [ PORT_W-1:0] plan_dst,
    output logic        [  VOQ_W-1:0] plan_voq,
    output logic        [ QUAD_W-1:0] plan_cells,
    output logic                      plan_spec,
    input  logic signed [AVAIL_W-1:0] avail,
    input  logic                      spec_room,
    input  logic                      hold,
    output logic        [  VOQ_W-1:0] settle_voq,
    input  logic                      settled,

    // Parks and the packets they left behind, from the formatter
    input logic                                   park_valid,
    input logic                       [VOQ_W-1:0] park_voq,
    input mzp_oseg_pkg::park_word_t               park_word,
    input logic                                   stale_valid,
    input logic                       [VOQ_W-1:0] stale_voq,
    input mzp_oseg_pkg::follow_word_t             stale_word,

    // Chain walk
    output logic                  rd_job_valid,
    input  logic                  rd_job_ready,
    output mzp_oseg_pkg::rd_job_t rd_job,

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
  localparam int unsigned PARK_W = $bits(park_word_t);
  localparam int unsigned FOLLOW_W = $bits(follow_word_t);
  localparam int unsigned RAM_PARK = 0;
  localparam int unsigned RAM_STALE = 1;
  localparam int unsigned RAM_FOLLOW = 2;
  localparam int unsigned RAM_JOBS = 3;

  typedef enum logic [2:0] {
    RES_IDLE,
    RES_WAIT,
    RES_READ,
    RES_PLAN,
    RES_STALE,
    RES_FOLLOW
  } res_state_e;

  // Parking flags and the packets that wait behind a parked one
  logic [NUM_VOQ-1:0] parked_q;
  logic [NUM_VOQ-1:0] stale_q;
  logic [NUM_VOQ-1:0] follow_q;
  logic [NUM_VOQ-1:0] fresh_q;

  // Open run and its last cell
  logic run_valid_q;
  logic [VOQ_W-1:0] run_voq_q;
  logic [1:0] fill_q;
  logic open_sop_q;
  logic close_due_q;

  // Resume sequence
  res_state_e res_state_q;
  logic [VOQ_W-1:0] res_voq_q;
  logic res_burst_last_q;
  logic res_bad_q;
  logic res_stale_bad_q;
  logic res_follow_bad_q;
  logic res_has_stale_q;
  logic res_has_follow_q;
  park_word_t res_park_q;
  follow_word_t res_stale_q;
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
  logic cand_from_stale;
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
  logic [QUAD_W-1:0] quads;
  logic [QUAD_W-1:0] room;
  logic [QUAD_W-1:0] cells;
  logic signed [AVAIL_W:0] avail_after;
  logic covered;
  logic [1:0] fill_next;

  // Actions
  logic need_close;
  logic do_close;
  logic do_plan;
  logic do_resume;
  logic do_resume_drop;
  logic do_follow_store;
  logic do_skip;
  logic res_read;
  logic res_done;
  logic res_abort;
  logic park_ends_run;

  logic job_in_valid;
  logic job_in_ready;
  fab_job_t job_in;
  logic rd_in_valid;
  logic rd_in_ready;
  rd_job_t rd_in;

  logic park_rvalid;
  logic [PARK_W-1:0] park_rdata;
  logic park_uncorr;
  logic stale_rvalid;
  logic [FOLLOW_W-1:0] stale_rdata;
  logic stale_uncorr;
  logic follow_rvalid;
  logic [FOLLOW_W-1:0] follow_rdata;
  logic follow_uncorr;
  logic [NUM_RAMS-1:0] ram_init_done;
  logic [VOQ_AW-1:0] cmd_index;
  logic [VOQ_AW-1:0] park_index;
  logic [VOQ_AW-1:0] stale_index;
  logic [VOQ_AW-1:0] res_index;
  logic [1:0] unused_rd_count;
  logic [$clog2(JOB_DEPTH+3)-1:0] unused_job_count;
  logic unused_park_corr;
  logic unused_stale_corr;
  logic unused_follow_corr;
  logic unused_ok;

  // Classify the input command
  assign cmd_voq = VOQ_W'(cmd.qid.index);
  assign cmd_index = VOQ_AW'(cmd.qid.index);
  assign park_index = VOQ_AW'(park_voq);
  assign stale_index = VOQ_AW'(stale_voq);
  assign res_index = VOQ_AW'(res_voq_q);
  assign input_live = run && cmd_valid && (res_state_q == RES_IDLE);
  assign input_resume = input_live && cmd.resume;
  assign input_follow = input_live && !cmd.resume && parked_q[cmd_index];
  assign input_new = input_live && !cmd.resume && !parked_q[cmd_index];

  // Pick the job to plan: resumed packet, the packets behind it, or a new packet
  always_comb begin
    cand_valid = 1'b0;
    cand_from_input = 1'b0;
    cand_from_resume = 1'b0;
    cand_from_stale = 1'b0;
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
        cand_chunk = res_park_q.chunk;
        cand_desc = res_park_q.desc;
        cand_qid = res_park_q.qid;
        cand_burst_last = !res_has_stale_q && !res_has_follow_q && res_burst_last_q;
        cand_skip = res_bad_q;
      end
      RES_STALE: begin
        cand_valid = 1'b1;
        cand_from_stale = 1'b1;
        cand_voq = res_voq_q;
        cand_chunk = res_stale_q.desc.head;
        cand_desc = res_stale_q.desc;
        cand_qid = res_stale_q.qid;
        cand_burst_last = !res_has_follow_q && res_burst_last_q;
        cand_skip = res_stale_bad_q;
      end
      RES_FOLLOW: begin
        cand_valid = 1'b1;
        cand_from_follow = 1'b1;
        cand_voq = res_voq_q;
        cand_chunk = res_follow_q.desc.head;
        cand_desc = res_follow_q.desc;
        cand_qid = res_follow_q.qid;
        cand_burst_last = res_burst_last_q;
        cand_skip = res_follow_bad_q;
      end
      default: begin
        cand_valid = input_new;
        cand_from_input = input_new;
      end
    endcase
  end
  assign cand_new = (cand_quad == '0);

  // Count the new cells of the packet and whether its destination's credits cover them
  assign open_cell = run_valid_q && (fill_q != 2'd0);
  assign same_run = run_valid_q && (run_voq_q == cand_voq);
  assign cand_dst = PORT_W'(cand_voq >> CLASS_W);
  assign fill = same_run ? fill_q : 2'd0;
  assign quads = stored_quads(cand_desc.len) - cand_quad;
  assign room = (fill != 2'd0) ? QUAD_W'(3'd4 - 3'(fill)) : '0;
  assign cells = (quads > room) ? QUAD_W'((quads - room + QUAD_W'(3)) >> 2) : '0;
  assign avail_after = (AVAIL_W + 1)'(avail) - $signed((AVAIL_W + 1)'(cells));
  assign covered = !avail_after[AVAIL_W] && !hold;
  assign fill_next = 2'(fill + 2'(quads));

  // Choose this cycle's action
  always_comb begin
    need_close = 1'b0;
    if (open_cell) begin
      if (cand_valid) begin
        need_close = !same_run || (cand_new && open_sop_q) || cand_from_resume;
      end else if (input_live) begin
        need_close = !(input_new && (cmd_voq == run_voq_q));
      end else begin
        need_close = close_due_q && (res_state_q == RES_IDLE);
      end
    end
  end
  assign do_close = run && need_close && job_in_ready;
  assign do_skip = run && !need_close && cand_valid && cand_skip;
  assign do_plan = run && !need_close && cand_valid && !cand_skip && job_in_ready && rd_in_ready &&
      (covered || spec_room);
  assign do_resume = input_resume && parked_q[cmd_index];
  assign do_resume_drop = input_resume && !parked_q[cmd_index];
  assign do_follow_store = input_follow;
  assign cmd_ready = do_resume || do_resume_drop || do_follow_store || (cand_from_input && do_plan);

  // Cells to the credit counters
  assign plan_valid = do_plan;
  assign plan_dst = cand_dst;
  assign plan_voq = cand_voq;
  assign plan_cells = cells;
  assign plan_spec = !covered;

  // Jobs for the chain walk and the cell formatter
  always_comb begin
    rd_in = '0;
    rd_in.start = OFFSET_W'({cand_quad, 4'h0});
    rd_in.stop = stored_bytes(cand_desc.len);
    rd_in.chunk = cand_chunk;
    rd_in.voq = cand_voq;
    rd_in.resume = fresh_q[VOQ_AW'(cand_voq)];
    rd_in.spec = !covered;
    job_in = '0;
    if (do_close) begin
      job_in.close = 1'b1;
      job_in.voq   = run_voq_q;
    end else begin
      job_in.pkt_start = cand_new;
      job_in.resume = fresh_q[VOQ_AW'(cand_voq)];
      job_in.spec = !covered;
      job_in.voq = cand_voq;
      job_in.cells = cells;
      job_in.start_quad = cand_quad;
      job_in.desc = cand_desc;
      job_in.qid = cand_qid;
    end
  end
  assign rd_in_valid  = do_plan;
  assign job_in_valid = do_close || do_plan;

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
      .RAM_ID(RAM_ID_BASE + RAM_JOBS)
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
      .err      (ram_err[RAM_JOBS]),
      .init_done(ram_init_done[RAM_JOBS])
  );

  // Parked packets, the packets that were planned behind them, and commands that came later
  assign res_read   = (res_state_q == RES_WAIT) && settled;
  assign settle_voq = res_voq_q;

  mzp_ram_tp #(
      .DATA_W(PARK_W),
      .DEPTH (NUM_VOQ),
      .RAM_ID(RAM_ID_BASE + RAM_PARK)
  ) u_park_ram (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_en      (park_valid),
      .wr_addr    (park_index),
      .wr_data    (park_word),
      .rd_en      (res_read),
      .rd_addr    (res_index),
      .rvalid     (park_rvalid),
      .rdata      (park_rdata),
      .rerr_corr  (unused_park_corr),
      .rerr_uncorr(park_uncorr),
      .ctl        (ram_ctl),
      .err        (ram_err[RAM_PARK]),
      .init_done  (ram_init_done[RAM_PARK])
  );

  mzp_ram_tp #(
      .DATA_W(FOLLOW_W),
      .DEPTH (NUM_VOQ),
      .RAM_ID(RAM_ID_BASE + RAM_STALE)
  ) u_stale_ram (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_en      (stale_valid),
      .wr_addr    (stale_index),
      .wr_data    (stale_word),
      .rd_en      (res_read),
      .rd_addr    (res_index),
      .rvalid     (stale_rvalid),
      .rdata      (stale_rdata),
      .rerr_corr  (unused_stale_corr),
      .rerr_uncorr(stale_uncorr),
      .ctl        (ram_ctl),
      .err        (ram_err[RAM_STALE]),
      .init_done  (ram_init_done[RAM_STALE])
  );

  mzp_ram_tp #(
      .DATA_W(FOLLOW_W),
      .DEPTH (NUM_VOQ),
      .RAM_ID(RAM_ID_BASE + RAM_FOLLOW)
  ) u_follow_ram (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_en      (do_follow_store),
      .wr_addr    (cmd_index),
      .wr_data    (follow_word_t'({cmd.desc, cmd.qid})),
      .rd_en      (res_read),
      .rd_addr    (res_index),
      .rvalid     (follow_rvalid),
      .rdata      (follow_rdata),
      .rerr_corr  (unused_follow_corr),
      .rerr_uncorr(follow_uncorr),
      .ctl        (ram_ctl),
      .err        (ram_err[RAM_FOLLOW]),
      .init_done  (ram_init_done[RAM_FOLLOW])
  );

  assign init_done = &ram_init_done;

  // Parking flags per VOQ
  assign res_done = (do_plan || do_skip) && (
      (cand_from_resume && !res_has_stale_q && !res_has_follow_q) ||
      (cand_from_stale && !res_has_follow_q) || cand_from_follow);
  assign res_abort = park_valid && (park_voq == res_voq_q) &&
      ((res_state_q == RES_STALE) || (res_state_q == RES_FOLLOW));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parked_q <= '0;
      stale_q  <= '0;
      follow_q <= '0;
      fresh_q  <= '0;
    end else if (!run) begin
      parked_q <= '0;
      stale_q  <= '0;
      follow_q <= '0;
      fresh_q  <= '0;
    end else begin
      // Flag the first job of a VOQ after its resume, which ends the drop in the formatter and the
      // cut in the chain walk. It is a follower or a new packet when the parked word was lost.
      if (res_read) fresh_q[res_index] <= 1'b1;
      if (do_plan) fresh_q[VOQ_AW'(cand_voq)] <= 1'b0;
      if (res_done) parked_q[res_index] <= 1'b0;
      if ((do_plan || do_skip) && cand_from_stale) stale_q[res_index] <= 1'b0;
      if ((do_plan || do_skip) && cand_from_follow) follow_q[res_index] <= 1'b0;
      if (do_follow_store) follow_q[cmd_index] <= 1'b1;
      if (stale_valid) stale_q[stale_index] <= 1'b1;
      if (park_valid) parked_q[park_index] <= 1'b1;
    end
  end

  assign voq_parked = parked_q;

  // Open run
  assign park_ends_run = park_valid &&
      (do_plan ? (cand_voq == park_voq) : (run_valid_q && (run_voq_q == park_voq)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_valid_q <= 1'b0;
      run_voq_q <= '0;
      fill_q <= '0;
      open_sop_q <= 1'b0;
      close_due_q <= 1'b0;
    end else if (!run) begin
      run_valid_q <= 1'b0;
      fill_q <= '0;
      close_due_q <= 1'b0;
    end else begin
      if (do_close) begin
        run_valid_q <= 1'b0;
        fill_q <= '0;
        open_sop_q <= 1'b0;
        close_due_q <= 1'b0;
      end else if (do_plan) begin
        run_valid_q <= 1'b1;
        run_voq_q <= cand_voq;
        fill_q <= fill_next;
        close_due_q <= cand_burst_last;
        if (fill_next == 2'd0) open_sop_q <= 1'b0;
        else if (cells == '0) open_sop_q <= open_sop_q || cand_new;
        else open_sop_q <= (fill == 2'd0) && (cells == QUAD_W'(1)) && cand_new;
      end else if (!open_cell) begin
        close_due_q <= 1'b0;
      end

      // Forget a run whose VOQ parks, because the formatter drops its open cell
      if (park_ends_run) begin
        run_valid_q <= 1'b0;
        fill_q <= '0;
        open_sop_q <= 1'b0;
        close_due_q <= 1'b0;
      end
    end
  end

  // Resume a parked packet, then the packets behind it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_state_q <= RES_IDLE;
      res_voq_q <= '0;
      res_burst_last_q <= 1'b0;
      res_bad_q <= 1'b0;
      res_stale_bad_q <= 1'b0;
      res_follow_bad_q <= 1'b0;
      res_has_stale_q <= 1'b0;
      res_has_follow_q <= 1'b0;
      res_park_q <= '0;
      res_stale_q <= '0;
      res_follow_q <= '0;
    end else if (!run) begin
      res_state_q <= RES_IDLE;
    end else begin
      case (res_state_q)
        RES_IDLE: begin
          if (do_resume) begin
            res_state_q <= RES_WAIT;
            res_voq_q <= cmd_voq;
            res_burst_last_q <= cmd.burst_last;
          end
        end
        RES_WAIT: begin
          if (res_read) begin
            res_state_q <= RES_READ;
            res_has_stale_q <= stale_q[res_index];
            res_has_follow_q <= follow_q[res_index];
          end
        end
        RES_READ: begin
          res_state_q <= RES_PLAN;
          res_park_q <= park_word_t'(park_rdata);
          res_stale_q <= follow_word_t'(stale_rdata);
          res_follow_q <= follow_word_t'(follow_rdata);
          res_bad_q <= park_uncorr;
          res_stale_bad_q <= stale_uncorr;
          res_follow_bad_q <= follow_uncorr;
        end
        default: begin
          if (res_abort || res_done) res_state_q <= RES_IDLE;
          else if (do_plan || do_skip) begin
            if (cand_from_resume && res_has_stale_q) res_state_q <= RES_STALE;
            else res_state_q <= RES_FOLLOW;
          end
        end
      endcase
    end
  end

  // Count a VOQ each time it becomes parked
  assign evt_park = park_valid && !parked_q[park_index];
  assign evt_lost = do_skip;

  // VOQ numbers are carried one bit wider than the smaller builds need
  assign unused_ok = ^{park_voq, cmd_voq, cand_voq, stale_voq, park_rvalid, stale_rvalid,
                       follow_rvalid};

  // Assertions
  a_ram_read_lands :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_state_q == RES_READ |-> park_rvalid && stale_rvalid && follow_rvalid);
  a_one_follower :
  assert property (@(posedge clk) disable iff (!rst_n) do_follow_store |-> !follow_q[cmd_index])
  else $error("mzp_oseg: a second command came for parked VOQ %0d", cmd_voq);
  a_one_stale :
  assert property (@(posedge clk) disable iff (!rst_n) stale_valid |-> !stale_q[stale_index]);
  a_stale_while_parked :
  assert property (@(posedge clk) disable iff (!rst_n)
      stale_valid |-> parked_q[stale_index] || (park_valid && (park_voq == stale_voq)));
  a_no_park_while_settling :
  assert property (@(posedge clk) disable iff (!rst_n)
      park_valid && (park_voq == res_voq_q) |-> (res_state_q != RES_WAIT) &&
      (res_state_q != RES_READ) && (res_state_q != RES_PLAN));
  a_voq_range :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid |-> 32'(cmd.qid.index) < NUM_VOQ);
  a_voq_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && !cmd.resume |-> cmd_voq == VOQ_W'({cmd.desc.out_port, cmd.desc.cls}));
  a_cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && !cmd_ready |=> cmd_valid && $stable(
      cmd
  ));
  a_classes :
  assert property (@(posedge clk) CFG.num_classes == (1 << CLASS_W));
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {cmd_valid, park_valid, stale_valid, rd_job_ready, job_ready}
  ));

endmodule
