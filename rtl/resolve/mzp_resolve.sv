// Resolution, unicast

module mzp_resolve #(
    parameter mzp_pkg::mzp_cfg_t CFG = mzp_pkg::MZP_CFG_DEFAULT,
    parameter type hdr_rec_t = mzp_pkg::mzp_hdr_rec_t,
    parameter type route_req_t = mzp_pkg::mzp_route_req_t,
    parameter type route_rsp_t = mzp_pkg::mzp_route_rsp_t,
    parameter type count_wr_t = mzp_pkg::mzp_count_wr_t,
    parameter type enq_t = mzp_pkg::mzp_enq_t,
    parameter type release_t = mzp_pkg::mzp_release_t,
    parameter int unsigned RAM_ID_BASE = mzp_pkg::RAMID_RESOLVE_BASE,
    localparam int unsigned NUM_RAMS = 2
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

    // Header records from reassembly
    input  logic     hdr_rec_valid,
    output logic     hdr_rec_ready,
    input  hdr_rec_t hdr_rec,

    // Route lookup
    output logic       route_req_valid,
    input  logic       route_req_ready,
    output route_req_t route_req,
    input  logic       route_rsp_valid,
    output logic       route_rsp_ready,
    input  route_rsp_t route_rsp,

    // Copy counts to the buffer manager
    output logic      count_wr_valid,
    input  logic      count_wr_ready,
    output count_wr_t count_wr,

    // Enqueues to the queue manager
    output logic enq_valid,
    input  logic enq_ready,
    output enq_t enq,

    // Releases of dropped packets
    output logic     rel_valid,
    input  logic     rel_ready,
    output release_t rel,

    // Processor window credits to the line scheduler
    output logic                     proc_credit_valid,
    input  logic                     proc_credit_ready,
    output logic [mzp_pkg::PQ_W-1:0] proc_credit_queue,
    output logic [              3:0] proc_credit_count
);

  import mzp_pkg::*;
  import mzp_resolve_pkg::*;

  localparam int unsigned DEPTH = CFG.reorder_depth;
  localparam int unsigned TAG_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned LIVE_W = TAG_BITS + 1;
  localparam int unsigned REC_W = $bits(mzp_resolve_rec_t);
  localparam int unsigned ROUTE_W = $bits(mzp_resolve_route_t);
  localparam int unsigned REQ_DEPTH = 4;
  localparam int unsigned REQ_CW = $clog2(REQ_DEPTH + 1);
  localparam int unsigned OUT_DEPTH = 8;
  localparam int unsigned OUT_CW = $clog2(OUT_DEPTH + 1);
  localparam int unsigned ENQ_DEPTH = 4;
  localparam int unsigned ENQ_CW = $clog2(ENQ_DEPTH + 1);
  localparam int unsigned RAM_REC = 0;
  localparam int unsigned RAM_ROUTE = 1;

  typedef struct packed {
    logic [PQ_W-1:0] pq;
    logic [3:0] count;
  } credit_t;

  logic [NUM_RAMS-1:0] ram_init_done;
  logic ready_to_run;
  logic req_in_ready;
  logic cnt_in_ready;
  logic enq_in_ready;
  logic rel_in_ready;
  logic crd_in_ready;
  logic rec_corr;
  logic route_corr;
  logic unused_corr;

  assign init_done = &ram_init_done;
  assign ready_to_run = run && init_done;
  assign irq_evt = '0;

  // Tag table: live, requested and present results
  logic [DEPTH-1:0] live;
  logic [DEPTH-1:0] want_route;
  logic [DEPTH-1:0] route_done;
  logic [DEPTH-1:0] rec_done;
  logic [TAG_BITS-1:0] tail;
  logic [TAG_BITS-1:0] head;
  logic [LIVE_W-1:0] live_count;

  // Route request queue
  logic [REQ_CW-1:0] req_count;
  logic req_push;
  route_req_t req_in;

  // Dispatch
  logic accept;
  logic accept_ingress;
  logic accept_v6;

  assign hdr_rec_ready = ready_to_run && (live_count < LIVE_W'(DEPTH)) &&
      (req_count < REQ_CW'(REQ_DEPTH));
  assign accept = hdr_rec_valid && hdr_rec_ready;
  assign accept_ingress = is_ingress(hdr_rec.ih.src, hdr_rec.ih.cmd);
  assign accept_v6 = (hdr_rec.hdr[7:4] == 4'd6);

  // Take the destination address in network byte order
  always_comb begin
    req_in = '0;
    req_in.v6 = accept_v6;
    req_in.tag = TAG_W'(tail);
    for (int unsigned i = 0; i < 16; i++) begin
      if (accept_v6) begin
        req_in.addr[127-8*i-:8] = hdr_rec.hdr[8*(24+i)+:8];
      end else if (i < 4) begin
        req_in.addr[127-8*i-:8] = hdr_rec.hdr[8*(16+i)+:8];
      end
    end
  end

  assign req_push = accept && accept_ingress;

  mzp_fifo #(
      .T    (route_req_t),
      .DEPTH(REQ_DEPTH)
  ) u_req_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (req_push),
      .in_ready (req_in_ready),
      .in_data  (req_in),
      .out_valid(route_req_valid),
      .out_ready(route_req_ready),
      .out_data (route_req),
      .count    (req_count)
  );

  // Parse and hash
  logic parse_valid;
  logic [TAG_BITS-1:0] parse_tag;
  mzp_resolve_rec_t parse_rec;

  mzp_resolve_parse #(
      .hdr_rec_t(hdr_rec_t),
      .rec_t    (mzp_resolve_rec_t),
      .TAG_BITS (TAG_BITS)
  ) u_parse (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (accept),
      .in_tag   (tail),
      .in_rec   (hdr_rec),
      .out_valid(parse_valid),
      .out_tag  (parse_tag),
      .out_rec  (parse_rec)
  );

  // Route answers, in any order
  logic route_take;
  logic [TAG_BITS-1:0] route_tag;
  mzp_resolve_route_t route_word;

  assign route_rsp_ready = ready_to_run;
  assign route_take = route_rsp_valid && route_rsp_ready;
  assign route_tag = route_rsp.tag[TAG_BITS-1:0];
  assign route_word = '{result: route_rsp.result, err: route_rsp.err, hit: route_rsp.hit};

  // Merge: retire the oldest tag once every requested result is present
  logic head_ready;
  logic retire;
  logic room;
  logic [1:0] in_flight;
  logic [OUT_CW-1:0] cnt_fifo_count;
  logic [OUT_CW-1:0] rel_fifo_count;
  logic [OUT_CW-1:0] crd_fifo_count;

  logic m1_valid;
  logic m2_valid;
  logic m3_valid;

  assign in_flight = 2'(m1_valid) + 2'(m2_valid) + 2'(m3_valid);
  assign room = (cnt_fifo_count + OUT_CW'(in_flight) < OUT_CW'(OUT_DEPTH)) &&
      (rel_fifo_count + OUT_CW'(in_flight) < OUT_CW'(OUT_DEPTH)) &&
      (crd_fifo_count + OUT_CW'(in_flight) < OUT_CW'(OUT_DEPTH));
  assign head_ready = (live_count != '0) && rec_done[head] &&
      (!want_route[head] || route_done[head]);
  assign retire = ready_to_run && head_ready && room;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live       <= '0;
      want_route <= '0;
      route_done <= '0;
      rec_done   <= '0;
      tail       <= '0;
      head       <= '0;
      live_count <= '0;
    end else begin
      if (accept) begin
        live[tail] <= 1'b1;
        want_route[tail] <= accept_ingress;
        tail <= tail + 1'b1;
      end
      if (route_take) route_done[route_tag] <= 1'b1;
      if (parse_valid) rec_done[parse_tag] <= 1'b1;
      if (retire) begin
        live[head] <= 1'b0;
        want_route[head] <= 1'b0;
        route_done[head] <= 1'b0;
        rec_done[head] <= 1'b0;
        head <= head + 1'b1;
      end
      live_count <= live_count + LIVE_W'(accept) - LIVE_W'(retire);
    end
  end

  // Reorder record and route answer memories
  logic rec_rvalid;
  logic [REC_W-1:0] rec_rdata;
  logic rec_uncorr;
  logic route_rvalid;
  logic [ROUTE_W-1:0] route_rdata;
  logic route_uncorr;

  mzp_ram_tp #(
      .DATA_W(REC_W),
      .DEPTH (DEPTH),
      .RAM_ID(RAM_ID_BASE + RAM_REC)
  ) u_rec_ram (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_en      (parse_valid),
      .wr_addr    (parse_tag),
      .wr_data    (parse_rec),
      .rd_en      (retire),
      .rd_addr    (head),
      .rvalid     (rec_rvalid),
      .rdata      (rec_rdata),
      .rerr_corr  (rec_corr),
      .rerr_uncorr(rec_uncorr),
      .ctl        (ram_ctl),
      .err        (ram_err[RAM_REC]),
      .init_done  (ram_init_done[RAM_REC])
  );

  mzp_ram_tp #(
      .DATA_W(ROUTE_W),
      .DEPTH (DEPTH),
      .RAM_ID(RAM_ID_BASE + RAM_ROUTE)
  ) u_route_ram (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_en      (route_take),
      .wr_addr    (route_tag),
      .wr_data    (route_word),
      .rd_en      (retire),
      .rd_addr    (head),
      .rvalid     (route_rvalid),
      .rdata      (route_rdata),
      .rerr_corr  (route_corr),
      .rerr_uncorr(route_uncorr),
      .ctl        (ram_ctl),
      .err        (ram_err[RAM_ROUTE]),
      .init_done  (ram_init_done[RAM_ROUTE])
  );

  // Corrected words need no action here, and the wrappers report them
  assign unused_corr = rec_corr ^ route_corr;

  // Register the memory words
  logic m1_want_route;
  logic m2_want_route;
  mzp_resolve_rec_t m2_rec;
  mzp_resolve_route_t m2_route;
  logic m2_rec_bad;
  logic m2_route_bad;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m1_valid      <= 1'b0;
      m1_want_route <= 1'b0;
      m2_valid      <= 1'b0;
      m2_want_route <= 1'b0;
      m2_rec        <= '0;
      m2_route      <= '0;
      m2_rec_bad    <= 1'b0;
      m2_route_bad  <= 1'b0;
    end else begin
      m1_valid      <= retire;
      m1_want_route <= want_route[head];
      m2_valid      <= m1_valid;
      m2_want_route <= m1_want_route;
      m2_rec        <= rec_rdata;
      m2_route      <= route_rdata;
      m2_rec_bad    <= rec_uncorr;
      m2_route_bad  <= route_uncorr && m1_want_route;
    end
  end

  // Resolve the packet's queue or drop
  logic [63:0][CLASS_W-1:0] class_map;
  logic noroute_to_proc;
  logic exception_to_proc;
  logic [NUM_OUTCOMES-1:0] outcome;
  logic do_enq;
  logic do_drop;
  logic do_credit;
  enq_t enq_next;
  logic exception;
  logic route_hit;
  logic [CLASS_W-1:0] ingress_cls;

  assign exception = m2_want_route && (m2_route.err || m2_route_bad);
  assign route_hit = m2_want_route && m2_route.hit && !exception;
  assign ingress_cls = (route_hit && m2_route.result.cls_valid) ? m2_route.result.cls :
      class_map[m2_rec.dscp];

  always_comb begin
    outcome = '0;
    do_enq = 1'b0;
    do_drop = 1'b0;
    do_credit = 1'b0;
    enq_next = '0;
    enq_next.desc.head = m2_rec.head;
    enq_next.desc.len = m2_rec.len;
    enq_next.desc.nchunks = m2_rec.nchunks;
    enq_next.desc.out_port = m2_rec.out_port;
    enq_next.desc.out_if = m2_rec.out_if;
    enq_next.desc.cls = m2_rec.cls;
    enq_next.desc.flow_hash = m2_rec.flow_hash;
    enq_next.qid = '{kind: QK_PROC, index: '0};

    if (m2_rec_bad) begin
      outcome[OUT_REC_ERR] = 1'b1;
    end else begin
      do_credit = (m2_rec.src != SRC_LINE) && (m2_rec.src != SRC_FABRIC) &&
          (m2_rec.credit_count != '0);
      outcome[OUT_CREDIT] = do_credit;

      if (is_ingress(m2_rec.src, m2_rec.cmd)) begin
        enq_next.desc.cls = ingress_cls;
        if (route_hit) begin
          enq_next.desc.out_port = m2_route.result.out_port;
          enq_next.desc.out_if   = m2_route.result.out_if;
        end
        if (exception) begin
          do_enq = exception_to_proc;
          enq_next.desc.flags.exc = 1'b1;
          outcome[OUT_PROC_EXC] = exception_to_proc;
          outcome[OUT_DROP_EXC] = !exception_to_proc;
        end else if (!route_hit) begin
          do_enq = noroute_to_proc;
          outcome[OUT_PROC_NOROUTE] = noroute_to_proc;
          outcome[OUT_DROP_NOROUTE] = !noroute_to_proc;
        end else if (m2_route.result.action == RT_FORWARD) begin
          do_enq = 1'b1;
          enq_next.qid = '{kind: QK_VOQ, index: QIDX_W'({m2_route.result.out_port, ingress_cls})};
          outcome[OUT_VOQ] = 1'b1;
        end else if (m2_route.result.action == RT_PROC) begin
          do_enq = 1'b1;
          outcome[OUT_PROC_ROUTE] = 1'b1;
        end else begin
          outcome[OUT_DROP_ROUTE] = 1'b1;
        end
      end else if (is_egress(m2_rec.src, m2_rec.cmd)) begin
        do_enq = 1'b1;
        enq_next.qid = '{kind: QK_BE, index: QIDX_W'({m2_rec.out_if, m2_rec.flow_hash[1:0]})};
        outcome[OUT_BE] = 1'b1;
      end else if (m2_rec.cmd == CMD_DIRECT) begin
        do_enq = 1'b1;
        enq_next.qid = m2_rec.qid;
        outcome[OUT_DIRECT] = 1'b1;

        // Take the destination that the queue implies
        if (m2_rec.qid.kind == QK_VOQ) begin
          enq_next.desc.out_port = PORT_W'(m2_rec.qid.index >> CLASS_W);
          enq_next.desc.cls = CLASS_W'(m2_rec.qid.index);
        end else if (m2_rec.qid.kind == QK_BE) begin
          enq_next.desc.out_if = IF_W'(m2_rec.qid.index >> BE_SEL_W);
        end
      end else begin
        outcome[OUT_DROP_CMD] = 1'b1;
      end
      do_drop = !do_enq;
      if (!do_enq) enq_next.desc.flags.exc = 1'b0;
      enq_next.desc.flags.cpu = (enq_next.qid.kind == QK_PROC);
    end
  end

  // Register the decision
  logic [NUM_OUTCOMES-1:0] m3_outcome;
  logic m3_enq;
  logic m3_drop;
  logic m3_credit;
  enq_t m3_entry;
  credit_t m3_credit_word;
  release_t m3_release;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m3_valid       <= 1'b0;
      m3_outcome     <= '0;
      m3_enq         <= 1'b0;
      m3_drop        <= 1'b0;
      m3_credit      <= 1'b0;
      m3_entry       <= '0;
      m3_credit_word <= '0;
      m3_release     <= '0;
    end else begin
      m3_valid       <= m2_valid;
      m3_outcome     <= m2_valid ? outcome : '0;
      m3_enq         <= m2_valid && do_enq;
      m3_drop        <= m2_valid && do_drop;
      m3_credit      <= m2_valid && do_credit;
      m3_entry       <= enq_next;
      m3_credit_word <= '{pq: m2_rec.credit_queue, count: m2_rec.credit_count};
      m3_release     <= '{direct: 1'b1, nchunks: m2_rec.nchunks, head: m2_rec.head};
    end
  end

  // Count write first, then the enqueue
  logic cnt_out_valid;
  logic cnt_pop;
  enq_t cnt_out;
  logic [ENQ_CW-1:0] enq_fifo_count;

  mzp_fifo #(
      .T    (enq_t),
      .DEPTH(OUT_DEPTH)
  ) u_cnt_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (m3_enq),
      .in_ready (cnt_in_ready),
      .in_data  (m3_entry),
      .out_valid(cnt_out_valid),
      .out_ready(cnt_pop),
      .out_data (cnt_out),
      .count    (cnt_fifo_count)
  );

  assign count_wr_valid = cnt_out_valid && (enq_fifo_count < ENQ_CW'(ENQ_DEPTH));
  assign count_wr = '{count: 5'd1, head: cnt_out.desc.head};
  assign cnt_pop = count_wr_valid && count_wr_ready;

  mzp_fifo #(
      .T    (enq_t),
      .DEPTH(ENQ_DEPTH)
  ) u_enq_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cnt_pop),
      .in_ready (enq_in_ready),
      .in_data  (cnt_out),
      .out_valid(enq_valid),
      .out_ready(enq_ready),
      .out_data (enq),
      .count    (enq_fifo_count)
  );

  // Direct releases of dropped packets
  mzp_fifo #(
      .T    (release_t),
      .DEPTH(OUT_DEPTH)
  ) u_rel_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (m3_drop),
      .in_ready (rel_in_ready),
      .in_data  (m3_release),
      .out_valid(rel_valid),
      .out_ready(rel_ready),
      .out_data (rel),
      .count    (rel_fifo_count)
  );

  // Window credits
  credit_t credit_out;

  mzp_fifo #(
      .T    (credit_t),
      .DEPTH(OUT_DEPTH)
  ) u_crd_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (m3_credit),
      .in_ready (crd_in_ready),
      .in_data  (m3_credit_word),
      .out_valid(proc_credit_valid),
      .out_ready(proc_credit_ready),
      .out_data (credit_out),
      .count    (crd_fifo_count)
  );

  assign proc_credit_queue = credit_out.pq;
  assign proc_credit_count = credit_out.count;

  // Registers and outcome counters
  mzp_resolve_regs #(
      .LIVE_W(LIVE_W)
  ) u_regs (
      .clk              (clk),
      .rst_n            (rst_n),
      .csr_req          (csr_req),
      .csr_rsp          (csr_rsp),
      .init_done        (init_done),
      .live_count       (live_count),
      .outcome          (m3_outcome),
      .class_map        (class_map),
      .noroute_to_proc  (noroute_to_proc),
      .exception_to_proc(exception_to_proc)
  );

  // Assertions
  a_depth_pow2 :
  assert property (@(posedge clk) (DEPTH == (1 << TAG_BITS)) && (TAG_BITS <= TAG_W));
  a_tag_free :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> !live[tail])
  else $error("mzp_resolve: tag %0d dispatched while live", tail);
  a_retire_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
      retire |-> live[head] && (head == TAG_BITS'(tail - TAG_BITS'(live_count))));
  a_route_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      route_take |-> live[route_tag] && want_route[route_tag] && !route_done[route_tag])
  else $error("mzp_resolve: unexpected route answer for tag %0d", route_tag);
  a_parse_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      parse_valid |-> live[parse_tag] && !rec_done[parse_tag]);
  a_ram_data :
  assert property (@(posedge clk) disable iff (!rst_n) m1_valid |-> rec_rvalid && route_rvalid);
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      (req_push -> req_in_ready) && (m3_enq -> cnt_in_ready) && (cnt_pop -> enq_in_ready) &&
      (m3_drop -> rel_in_ready) && (m3_credit -> crd_in_ready));
  a_hold_until_run :
  assert property (@(posedge clk) disable iff (!rst_n) !run |-> !hdr_rec_ready && !route_rsp_ready);
  a_in_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      hdr_rec_valid && !hdr_rec_ready |=> hdr_rec_valid && $stable(
      hdr_rec
  ));
  a_route_rsp_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      route_rsp_valid && !route_rsp_ready |=> route_rsp_valid && $stable(
      route_rsp
  ));
  a_route_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      route_req_valid && !route_req_ready |=> route_req_valid && $stable(
      route_req
  ));
  a_count_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_wr_valid && !count_wr_ready |=> count_wr_valid && $stable(
      count_wr
  ));
  a_enq_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      enq_valid && !enq_ready |=> enq_valid && $stable(
      enq
  ));
  a_rel_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rel_valid && !rel_ready |=> rel_valid && $stable(
      rel
  ));
  a_credit_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      proc_credit_valid && !proc_credit_ready |=> proc_credit_valid &&
      $stable(
      {proc_credit_queue, proc_credit_count}
  ));
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        hdr_rec_valid,
        route_rsp_valid,
        route_req_ready,
        count_wr_ready,
        enq_ready,
        rel_ready,
        proc_credit_ready
      }
  ));

endmodule
