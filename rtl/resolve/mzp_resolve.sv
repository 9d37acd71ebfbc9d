// Resolution and replication

module mzp_resolve #(
    parameter mzp_pkg::mzp_cfg_t CFG = mzp_pkg::MZP_CFG_DEFAULT,
    parameter type hdr_rec_t = mzp_pkg::mzp_hdr_rec_t,
    parameter type route_req_t = mzp_pkg::mzp_route_req_t,
    parameter type route_rsp_t = mzp_pkg::mzp_route_rsp_t,
    parameter type exact_req_t = mzp_pkg::mzp_exact_req_t,
    parameter type exact_rsp_t = mzp_pkg::mzp_exact_rsp_t,
    parameter type gf_req_t = mzp_pkg::mzp_gf_req_t,
    parameter type gf_rsp_t = mzp_pkg::mzp_gf_rsp_t,
    parameter type count_wr_t = mzp_pkg::mzp_count_wr_t,
    parameter type enq_t = mzp_pkg::mzp_enq_t,
    parameter type release_t = mzp_pkg::mzp_release_t,
    parameter type tbl_req_t = mzp_pkg::mzp_tbl_req_t,
    parameter type tbl_rsp_t = mzp_pkg::mzp_tbl_rsp_t,
    parameter int unsigned RAM_ID_BASE = mzp_pkg::RAMID_RESOLVE_BASE,
    localparam int unsigned NUM_RAMS = 4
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

    // Multicast table window
    input  logic     tbl_req_valid,
    output logic     tbl_req_ready,
    input  tbl_req_t tbl_req,
    output logic     tbl_rsp_valid,
    output tbl_rsp_t tbl_rsp,
    input  logic     tbl_barrier_req,
    output logic     tbl_barrier_done,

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

    // Exact match
    output logic       exact_req_valid,
    input  logic       exact_req_ready,
    output exact_req_t exact_req,
    input  logic       exact_rsp_valid,
    output logic       exact_rsp_ready,
    input  exact_rsp_t exact_rsp,

    // General filter
    output logic    gf_req_valid,
    input  logic    gf_req_ready,
    output gf_req_t gf_req,
    input  logic    gf_rsp_valid,
    output logic    gf_rsp_ready,
    input  gf_rsp_t gf_rsp,

    // Copy counts to the buffer manager
    output logic      count_wr_valid,
    input  logic      count_wr_ready,
    output count_wr_t count_wr,

    // Enqueues to the queue manager, one per copy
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
    output logic [              3:0] proc_credit_count,

    // Statistics events, one per outcome (OUT_*)
    output mzp_pkg::mzp_stat_evt_t [mzp_resolve_pkg::NUM_OUTCOMES-1:0] stat_outcome
);

  import mzp_pkg::*;
  import mzp_resolve_pkg::*;

  localparam int unsigned DEPTH = CFG.reorder_depth;
  localparam int unsigned TAG_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned LIVE_W = TAG_BITS + 1;
  localparam int unsigned REC_W = $bits(mzp_resolve_rec_t);
  localparam int unsigned ROUTE_W = $bits(mzp_resolve_route_t);
  localparam int unsigned EXACT_W = $bits(mzp_resolve_exact_t);
  localparam int unsigned FILTER_W = $bits(mzp_resolve_filter_t);
  localparam int unsigned REQ_DEPTH = 4;
  localparam int unsigned REQ_CW = $clog2(REQ_DEPTH + 1);
  localparam int unsigned CLS_DEPTH = 12;
  localparam int unsigned CLS_CW = $clog2(CLS_DEPTH + 1);
  localparam int unsigned PARSE_CW = 5;
  localparam int unsigned PLAN_DEPTH = 8;
  localparam int unsigned PLAN_CW = $clog2(PLAN_DEPTH + 3);
  localparam int unsigned CRD_DEPTH = 8;
  localparam int unsigned CRD_CW = $clog2(CRD_DEPTH + 1);
  localparam int unsigned RAM_REC = 0;
  localparam int unsigned RAM_ANSWER = 1;
  localparam int unsigned RAM_GROUP = 2;
  localparam int unsigned RAM_LIST = 3;

  typedef struct packed {
    logic [PQ_W-1:0] pq;
    logic [3:0] count;
  } credit_t;

  typedef struct packed {
    logic [127:0] src_addr;
    logic [127:0] dst_addr;
  } addr_pair_t;

  logic rec_init_done;
  logic route_init_done;
  logic exact_init_done;
  logic filter_init_done;
  logic mcast_init_done;
  logic ready_to_run;
  logic req_in_ready;
  logic crd_in_ready;
  logic rec_corr;
  logic route_corr;
  logic exact_corr;
  logic filter_corr;
  logic unused_corr;

  assign init_done = rec_init_done && route_init_done && exact_init_done && filter_init_done &&
      mcast_init_done;
  assign ready_to_run = run && init_done;
  assign irq_evt = '0;

  // Tag table: live, requested and present results
  logic [DEPTH-1:0] live;
  logic [DEPTH-1:0] want_route;
  logic [DEPTH-1:0] want_cls;
  logic [DEPTH-1:0] route_done;
  logic [DEPTH-1:0] exact_done;
  logic [DEPTH-1:0] filter_done;
  logic [DEPTH-1:0] rec_done;
  logic [TAG_BITS-1:0] tail;
  logic [TAG_BITS-1:0] head;
  logic [LIVE_W-1:0] live_count;

  // Route request queue
  logic [REQ_CW-1:0] req_count;
  logic req_push;
  route_req_t req_in;

  // Classifier request queue, and classified packets still in the parser
  logic [CLS_CW-1:0] cls_count;
  logic [PARSE_CW-1:0] cls_parsing;

  // Dispatch
  logic accept;
  logic accept_ingress;
  logic accept_cls;
  logic accept_v6;

  assign hdr_rec_ready = ready_to_run && (live_count < LIVE_W'(DEPTH)) &&
      (req_count < REQ_CW'(REQ_DEPTH)) &&
      (32'(cls_count) + 32'(cls_parsing) < CLS_DEPTH);
  assign accept = hdr_rec_valid && hdr_rec_ready;
  assign accept_ingress = is_ingress(hdr_rec.ih.src, hdr_rec.ih.cmd);
  assign accept_cls = is_classified(hdr_rec.ih.src, hdr_rec.ih.cmd);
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
  mzp_resolve_parsed_t parse_out;
  mzp_resolve_rec_t parse_rec;
  logic parse_cls;

  mzp_resolve_parse #(
      .hdr_rec_t(hdr_rec_t),
      .rec_t    (mzp_resolve_parsed_t),
      .TAG_BITS (TAG_BITS)
  ) u_parse (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (accept),
      .in_tag   (tail),
      .in_rec   (hdr_rec),
      .out_valid(parse_valid),
      .out_tag  (parse_tag),
      .out_rec  (parse_out)
  );

  assign parse_cls = parse_valid && is_classified(parse_out.src, parse_out.cmd);

  // Keep only what the merge needs in the reorder table
  always_comb begin
    parse_rec = '0;
    parse_rec.flow_hash = parse_out.flow_hash;
    parse_rec.dscp = parse_out.dscp;
    parse_rec.credit_queue = parse_out.credit_queue;
    parse_rec.credit_count = parse_out.credit_count;
    parse_rec.qid = parse_out.qid;
    parse_rec.cls = parse_out.cls;
    parse_rec.out_if = parse_out.out_if;
    parse_rec.out_port = parse_out.out_port;
    parse_rec.cmd = parse_out.cmd;
    parse_rec.src = parse_out.src;
    parse_rec.len = parse_out.len;
    parse_rec.nchunks = parse_out.nchunks;
    parse_rec.head = parse_out.head;
  end

  // Queue the classifier requests once the key is parsed. The addresses and the other fields sit
  // in two FIFOs that move together, so that neither array passes the flop limit.
  mzp_resolve_cls_t cls_in;
  mzp_resolve_cls_t cls_head;
  addr_pair_t addr_in;
  addr_pair_t addr_head;
  logic cls_in_ready;
  logic addr_in_ready;
  logic cls_valid;
  logic addr_valid;
  logic cls_pop;
  logic [CLS_CW-1:0] addr_count;
  logic exact_sent;
  logic filter_sent;

  always_comb begin
    cls_in = '0;
    cls_in.proto = parse_out.key.proto;
    cls_in.src_l4 = parse_out.key.src_l4;
    cls_in.dst_l4 = parse_out.key.dst_l4;
    cls_in.v6 = parse_out.key.v6;
    cls_in.crc = parse_out.crc;
    cls_in.egress = is_egress(parse_out.src, parse_out.cmd);
    cls_in.len = parse_out.len;
    cls_in.src = parse_out.src;
    cls_in.in_port = parse_out.in_port;
    cls_in.in_if = parse_out.in_if;
    cls_in.tag = TAG_W'(parse_tag);
    addr_in = '{src_addr: parse_out.key.src_addr, dst_addr: parse_out.key.dst_addr};
  end

  mzp_fifo #(
      .T    (mzp_resolve_cls_t),
      .DEPTH(CLS_DEPTH)
  ) u_cls_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (parse_cls),
      .in_ready (cls_in_ready),
      .in_data  (cls_in),
      .out_valid(cls_valid),
      .out_ready(cls_pop),
      .out_data (cls_head),
      .count    (cls_count)
  );

  mzp_fifo #(
      .T    (addr_pair_t),
      .DEPTH(CLS_DEPTH)
  ) u_addr_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (parse_cls),
      .in_ready (addr_in_ready),
      .in_data  (addr_in),
      .out_valid(addr_valid),
      .out_ready(cls_pop),
      .out_data (addr_head),
      .count    (addr_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cls_parsing <= '0;
    end else begin
      cls_parsing <= cls_parsing + PARSE_CW'(accept && accept_cls) - PARSE_CW'(parse_cls);
    end
  end

  // Send each request to both engines, in either order
  mzp_flow_key_t head_key;

  assign head_key = '{
          src_addr: addr_head.src_addr,
          dst_addr: addr_head.dst_addr,
          proto: cls_head.proto,
          src_l4: cls_head.src_l4,
          dst_l4: cls_head.dst_l4,
          v6: cls_head.v6
      };

  assign exact_req_valid = cls_valid && !exact_sent;
  assign gf_req_valid = cls_valid && !filter_sent;
  assign cls_pop = cls_valid && (exact_sent || exact_req_ready) && (filter_sent || gf_req_ready);

  always_comb begin
    exact_req = '0;
    exact_req.key = head_key;
    exact_req.crc = cls_head.crc;
    exact_req.egress = cls_head.egress;
    exact_req.len = cls_head.len;
    exact_req.tag = cls_head.tag;
    gf_req = '0;
    gf_req.key = head_key;
    gf_req.egress = cls_head.egress;
    gf_req.src = cls_head.src;
    gf_req.in_port = cls_head.in_port;
    gf_req.in_if = cls_head.in_if;
    gf_req.tag = cls_head.tag;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exact_sent  <= 1'b0;
      filter_sent <= 1'b0;
    end else if (cls_pop) begin
      exact_sent  <= 1'b0;
      filter_sent <= 1'b0;
    end else begin
      if (exact_req_valid && exact_req_ready) exact_sent <= 1'b1;
      if (gf_req_valid && gf_req_ready) filter_sent <= 1'b1;
    end
  end

  // Answers, in any order
  logic route_take;
  logic [TAG_BITS-1:0] route_tag;
  mzp_resolve_route_t route_word;
  logic exact_take;
  logic [TAG_BITS-1:0] exact_tag;
  mzp_resolve_exact_t exact_word;
  logic filter_take;
  logic [TAG_BITS-1:0] filter_tag;
  mzp_resolve_filter_t filter_word;

  assign route_rsp_ready = ready_to_run;
  assign route_take = route_rsp_valid && route_rsp_ready;
  assign route_tag = route_rsp.tag[TAG_BITS-1:0];
  assign route_word = '{result: route_rsp.result, err: route_rsp.err, hit: route_rsp.hit};

  assign exact_rsp_ready = ready_to_run;
  assign exact_take = exact_rsp_valid && exact_rsp_ready;
  assign exact_tag = exact_rsp.tag[TAG_BITS-1:0];
  assign exact_word = '{
          action: exact_rsp.action,
          flow_id: exact_rsp.flow_id,
          err: exact_rsp.err,
          hit: exact_rsp.hit
      };

  // The merge needs the filter's actions, not its rule numbers
  logic unused_rules;

  assign unused_rules = ^{gf_rsp.mon_rule, gf_rsp.excl_rule};

  assign gf_rsp_ready = ready_to_run;
  assign filter_take = gf_rsp_valid && gf_rsp_ready;
  assign filter_tag = gf_rsp.tag[TAG_BITS-1:0];
  assign filter_word = '{
          mon_action: gf_rsp.mon_action,
          mon_hit: gf_rsp.mon_hit,
          excl_action: gf_rsp.excl_action,
          excl_hit: gf_rsp.excl_hit,
          err: gf_rsp.err
      };

  // Merge: retire the oldest tag once every requested result is present
  logic head_ready;
  logic retire;
  logic room;
  logic merge_hold;
  logic [1:0] in_flight;
  logic [PLAN_CW-1:0] plan_count;
  logic [CRD_CW-1:0] crd_fifo_count;
  logic m1_valid;
  logic m2_valid;
  logic m3_valid;

  assign in_flight = 2'(m1_valid) + 2'(m2_valid) + 2'(m3_valid);
  assign room = (32'(plan_count) + 32'(in_flight) < PLAN_DEPTH) &&
      (32'(crd_fifo_count) + 32'(in_flight) < CRD_DEPTH);
  assign head_ready = (live_count != '0) && rec_done[head] &&
      (!want_route[head] || route_done[head]) &&
      (!want_cls[head] || (exact_done[head] && filter_done[head]));
  assign retire = ready_to_run && head_ready && room && !merge_hold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live        <= '0;
      want_route  <= '0;
      want_cls    <= '0;
      route_done  <= '0;
      exact_done  <= '0;
      filter_done <= '0;
      rec_done    <= '0;
      tail        <= '0;
      head        <= '0;
      live_count  <= '0;
    end else begin
      if (accept) begin
        live[tail] <= 1'b1;
        want_route[tail] <= accept_ingress;
        want_cls[tail] <= accept_cls;
        tail <= tail + 1'b1;
      end
      if (route_take) route_done[route_tag] <= 1'b1;
      if (exact_take) exact_done[exact_tag] <= 1'b1;
      if (filter_take) filter_done[filter_tag] <= 1'b1;
      if (parse_valid) rec_done[parse_tag] <= 1'b1;
      if (retire) begin
        live[head] <= 1'b0;
        want_route[head] <= 1'b0;
        want_cls[head] <= 1'b0;
        route_done[head] <= 1'b0;
        exact_done[head] <= 1'b0;
        filter_done[head] <= 1'b0;
        rec_done[head] <= 1'b0;
        head <= head + 1'b1;
      end
      live_count <= live_count + LIVE_W'(accept) - LIVE_W'(retire);
    end
  end

  // Reorder records and answers, the answers read only where they were requested
  logic rec_rvalid;
  logic [REC_W-1:0] rec_rdata;
  logic rec_uncorr;
  logic route_rvalid;
  logic [ROUTE_W-1:0] route_rdata;
  logic route_uncorr;
  logic exact_rvalid;
  logic [EXACT_W-1:0] exact_rdata;
  logic exact_uncorr;
  logic filter_rvalid;
  logic [FILTER_W-1:0] filter_rdata;
  logic filter_uncorr;
  mzp_ram_err_t route_err;
  mzp_ram_err_t exact_err;
  mzp_ram_err_t filter_err;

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
      .init_done  (rec_init_done)
  );

  mzp_ram_tp #(
      .DATA_W(ROUTE_W),
      .DEPTH (DEPTH),
      .RAM_ID(RAM_ID_BASE + RAM_ANSWER)
  ) u_route_ram (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_en      (route_take),
      .wr_addr    (route_tag),
      .wr_data    (route_word),
      .rd_en      (retire && want_route[head]),
      .rd_addr    (head),
      .rvalid     (route_rvalid),
      .rdata      (route_rdata),
      .rerr_corr  (route_corr),
      .rerr_uncorr(route_uncorr),
      .ctl        (ram_ctl),
      .err        (route_err),
      .init_done  (route_init_done)
  );

  mzp_ram_tp #(
      .DATA_W(EXACT_W),
      .DEPTH (DEPTH),
      .RAM_ID(RAM_ID_BASE + RAM_ANSWER)
  ) u_exact_ram (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_en      (exact_take),
      .wr_addr    (exact_tag),
      .wr_data    (exact_word),
      .rd_en      (retire && want_cls[head]),
      .rd_addr    (head),
      .rvalid     (exact_rvalid),
      .rdata      (exact_rdata),
      .rerr_corr  (exact_corr),
      .rerr_uncorr(exact_uncorr),
      .ctl        (ram_ctl),
      .err        (exact_err),
      .init_done  (exact_init_done)
  );

  mzp_ram_tp #(
      .DATA_W(FILTER_W),
      .DEPTH (DEPTH),
      .RAM_ID(RAM_ID_BASE + RAM_ANSWER)
  ) u_filter_ram (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_en      (filter_take),
      .wr_addr    (filter_tag),
      .wr_data    (filter_word),
      .rd_en      (retire && want_cls[head]),
      .rd_addr    (head),
      .rvalid     (filter_rvalid),
      .rdata      (filter_rdata),
      .rerr_corr  (filter_corr),
      .rerr_uncorr(filter_uncorr),
      .ctl        (ram_ctl),
      .err        (filter_err),
      .init_done  (filter_init_done)
  );

  // The three answer RAMs share one identifier and report as one
  always_comb begin
    ram_err[RAM_ANSWER] = route_err;
    if (!route_err.valid) ram_err[RAM_ANSWER] = exact_err;
    if (!route_err.valid && !exact_err.valid) ram_err[RAM_ANSWER] = filter_err;
  end

  // Corrected words need no action here, and the wrappers report them
  assign unused_corr = rec_corr ^ route_corr ^ exact_corr ^ filter_corr;

  // Register the memory words
  logic m1_want_route;
  logic m1_want_cls;
  logic m2_want_route;
  logic m2_want_cls;
  mzp_resolve_rec_t m2_rec;
  mzp_resolve_route_t m2_route;
  mzp_resolve_exact_t m2_exact;
  mzp_resolve_filter_t m2_filter;
  logic m2_rec_bad;
  logic m2_route_bad;
  logic m2_exact_bad;
  logic m2_filter_bad;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m1_valid      <= 1'b0;
      m1_want_route <= 1'b0;
      m1_want_cls   <= 1'b0;
      m2_valid      <= 1'b0;
      m2_want_route <= 1'b0;
      m2_want_cls   <= 1'b0;
      m2_rec        <= '0;
      m2_route      <= '0;
      m2_exact      <= '0;
      m2_filter     <= '0;
      m2_rec_bad    <= 1'b0;
      m2_route_bad  <= 1'b0;
      m2_exact_bad  <= 1'b0;
      m2_filter_bad <= 1'b0;
    end else begin
      m1_valid      <= retire;
      m1_want_route <= want_route[head];
      m1_want_cls   <= want_cls[head];
      m2_valid      <= m1_valid;
      m2_want_route <= m1_want_route;
      m2_want_cls   <= m1_want_cls;
      m2_rec        <= rec_rdata;
      m2_route      <= route_rdata;
      m2_exact      <= exact_rdata;
      m2_filter     <= filter_rdata;
      m2_rec_bad    <= rec_uncorr;
      m2_route_bad  <= route_uncorr && m1_want_route;
      m2_exact_bad  <= exact_uncorr && m1_want_cls;
      m2_filter_bad <= filter_uncorr && m1_want_cls;
    end
  end

  // Choose the action
  logic [63:0][CLASS_W-1:0] class_map;
  logic noroute_to_proc;
  logic exception_to_proc;
  mzp_resolve_plan_t m3_plan;
  logic m3_credit;
  credit_t m3_credit_word;

  mzp_resolve_decide #(
      .NUM_GROUPS(CFG.num_mc_groups)
  ) u_decide (
      .clk              (clk),
      .rst_n            (rst_n),
      .in_valid         (m2_valid),
      .rec              (m2_rec),
      .rec_bad          (m2_rec_bad),
      .want_route       (m2_want_route),
      .route            (m2_route),
      .route_bad        (m2_route_bad),
      .want_cls         (m2_want_cls),
      .exact            (m2_exact),
      .exact_bad        (m2_exact_bad),
      .filter           (m2_filter),
      .filter_bad       (m2_filter_bad),
      .class_map        (class_map),
      .noroute_to_proc  (noroute_to_proc),
      .exception_to_proc(exception_to_proc),
      .out_valid        (m3_valid),
      .out_plan         (m3_plan),
      .credit_valid     (m3_credit),
      .credit_queue     (m3_credit_word.pq),
      .credit_count     (m3_credit_word.count)
  );

  // Group lookup, copy lists and the table window
  logic pkt_valid;
  logic pkt_ready;
  mzp_resolve_count_t pkt;
  logic block_valid;
  logic block_ready;
  logic [MAX_COPIES*$bits(mzp_mc_copy_t)-1:0] block;
  logic finish_a;
  logic finish_a_epoch;
  logic finish_b;
  logic finish_b_epoch;
  logic mcast_busy;

  mzp_resolve_mcast #(
      .NUM_GROUPS  (CFG.num_mc_groups),
      .tbl_req_t   (tbl_req_t),
      .tbl_rsp_t   (tbl_rsp_t),
      .GROUP_RAM_ID(RAM_ID_BASE + RAM_GROUP),
      .LIST_RAM_ID (RAM_ID_BASE + RAM_LIST),
      .PLAN_DEPTH  (PLAN_DEPTH)
  ) u_mcast (
      .clk              (clk),
      .rst_n            (rst_n),
      .ram_ctl          (ram_ctl),
      .exception_to_proc(exception_to_proc),
      .group_err        (ram_err[RAM_GROUP]),
      .list_err         (ram_err[RAM_LIST]),
      .init_done        (mcast_init_done),
      .tbl_req_valid    (tbl_req_valid),
      .tbl_req_ready    (tbl_req_ready),
      .tbl_req          (tbl_req),
      .tbl_rsp_valid    (tbl_rsp_valid),
      .tbl_rsp          (tbl_rsp),
      .tbl_barrier_req  (tbl_barrier_req),
      .tbl_barrier_done (tbl_barrier_done),
      .plan_valid       (m3_valid),
      .plan             (m3_plan),
      .merge_hold       (merge_hold),
      .plan_count       (plan_count),
      .pkt_valid        (pkt_valid),
      .pkt_ready        (pkt_ready),
      .pkt              (pkt),
      .block_valid      (block_valid),
      .block_ready      (block_ready),
      .block            (block),
      .finish_a         (finish_a),
      .finish_a_epoch   (finish_a_epoch),
      .finish_b         (finish_b),
      .finish_b_epoch   (finish_b_epoch),
      .busy             (mcast_busy)
  );

  // Count writes, copies and releases
  logic [NUM_OUTCOMES-1:0] copy_outcome;
  logic copy_busy;

  mzp_resolve_copy #(
      .count_wr_t(count_wr_t),
      .enq_t     (enq_t),
      .release_t (release_t)
  ) u_copy (
      .clk           (clk),
      .rst_n         (rst_n),
      .pkt_valid     (pkt_valid),
      .pkt_ready     (pkt_ready),
      .pkt           (pkt),
      .block_valid   (block_valid),
      .block_ready   (block_ready),
      .block         (block),
      .count_wr_valid(count_wr_valid),
      .count_wr_ready(count_wr_ready),
      .count_wr      (count_wr),
      .enq_valid     (enq_valid),
      .enq_ready     (enq_ready),
      .enq           (enq),
      .rel_valid     (rel_valid),
      .rel_ready     (rel_ready),
      .rel           (rel),
      .outcome       (copy_outcome),
      .finish_a      (finish_a),
      .finish_a_epoch(finish_a_epoch),
      .finish_b      (finish_b),
      .finish_b_epoch(finish_b_epoch),
      .busy          (copy_busy)
  );

  // Window credits
  credit_t credit_out;

  mzp_fifo #(
      .T    (credit_t),
      .DEPTH(CRD_DEPTH)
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

  // Register the outcomes ahead of the counters' adders
  logic [NUM_OUTCOMES-1:0] outcome;
  mzp_len_t outcome_len;
  logic copy_active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outcome <= '0;
      outcome_len <= '0;
    end else begin
      outcome <= copy_outcome | (NUM_OUTCOMES'(m3_credit) << OUT_CREDIT);
      outcome_len <= pkt.job.desc.len;
    end
  end

  // Report every outcome to the statistics, and the length of each dropped packet as its bytes
  always_comb begin
    stat_outcome = '0;
    for (int n = 0; n < NUM_OUTCOMES; n++) begin
      stat_outcome[n].packets = STAT_EVT_PKTS_W'(outcome[n]);
      if (outcome[n] && DROP_OUTCOMES[n]) stat_outcome[n].bytes = STAT_EVT_BYTES_W'(outcome_len);
    end
  end

  // Registers and outcome counters
  assign copy_active = m1_valid || m2_valid || m3_valid || mcast_busy || copy_busy;

  mzp_resolve_regs #(
      .LIVE_W(LIVE_W)
  ) u_regs (
      .clk              (clk),
      .rst_n            (rst_n),
      .csr_req          (csr_req),
      .csr_rsp          (csr_rsp),
      .init_done        (init_done),
      .live_count       (live_count),
      .copy_active      (copy_active),
      .outcome          (outcome),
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
  a_exact_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      exact_take |-> live[exact_tag] && want_cls[exact_tag] && !exact_done[exact_tag])
  else $error("mzp_resolve: unexpected exact match answer for tag %0d", exact_tag);
  a_filter_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      filter_take |-> live[filter_tag] && want_cls[filter_tag] && !filter_done[filter_tag])
  else $error("mzp_resolve: unexpected filter answer for tag %0d", filter_tag);
  a_parse_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      parse_valid |-> live[parse_tag] && !rec_done[parse_tag]);
  a_ram_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      m1_valid |-> rec_rvalid && (route_rvalid == m1_want_route) &&
      (exact_rvalid == m1_want_cls) && (filter_rvalid == m1_want_cls));
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      (req_push -> req_in_ready) && (parse_cls -> (cls_in_ready && addr_in_ready)) &&
      (m3_credit -> crd_in_ready));
  a_cls_together :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cls_count == addr_count) && (cls_valid == addr_valid));
  a_hold_until_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      !run |-> !hdr_rec_ready && !route_rsp_ready && !exact_rsp_ready && !gf_rsp_ready);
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
  a_exact_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      exact_req_valid && !exact_req_ready |=> exact_req_valid && $stable(
      exact_req
  ));
  a_gf_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      gf_req_valid && !gf_req_ready |=> gf_req_valid && $stable(
      gf_req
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
        exact_req_ready,
        exact_rsp_valid,
        gf_req_ready,
        gf_rsp_valid,
        count_wr_ready,
        enq_ready,
        rel_ready,
        proc_credit_ready
      }
  ));

endmodule
