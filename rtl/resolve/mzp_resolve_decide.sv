// Resolution action choice

module mzp_resolve_decide #(
    parameter int unsigned NUM_GROUPS = 1024
) (
    input  logic                                                          clk,
    input  logic                                                          rst_n,
    input  logic                                                          in_valid,
    input  mzp_resolve_pkg::mzp_resolve_rec_t                             rec,
    input  logic                                                          rec_bad,
    input  logic                                                          want_route,
    input  mzp_resolve_pkg::mzp_resolve_route_t                           route,
    input  logic                                                          route_bad,
    input  logic                                                          want_cls,
    input  mzp_resolve_pkg::mzp_resolve_exact_t                           exact,
    input  logic                                                          exact_bad,
    input  mzp_resolve_pkg::mzp_resolve_filter_t                          filter,
    input  logic                                                          filter_bad,
    input  logic                                 [             63:0][2:0] class_map,
    input  logic                                                          noroute_to_proc,
    input  logic                                                          exception_to_proc,
    output logic                                                          out_valid,
    output mzp_resolve_pkg::mzp_resolve_plan_t                            out_plan,
    output logic                                                          credit_valid,
    output logic                                 [mzp_pkg::PQ_W-1:0]      credit_queue,
    output logic                                 [              3:0]      credit_count
);

  import mzp_pkg::*;
  import mzp_resolve_pkg::*;

  logic ingress;
  logic egress;
  logic route_exc;
  logic cls_exc;
  logic exact_hit;
  logic excl_hit;
  logic use_exact;
  logic acted;
  mzp_action_t action;
  logic group_ok;
  logic exception;
  logic route_hit;
  logic [CLASS_W-1:0] default_cls;
  logic [CLASS_W-1:0] forward_cls;
  logic [CLASS_W-1:0] cls;
  mzp_desc_t base;
  mzp_qid_t action_qid;
  mzp_qid_t mon_qid;
  mzp_desc_t mon_desc;
  logic mon;
  logic do_credit;
  mzp_resolve_plan_t plan;

  assign ingress = is_ingress(rec.src, rec.cmd);
  assign egress = is_egress(rec.src, rec.cmd);

  // Errors of any engine
  assign route_exc = want_route && (route.err || route_bad);
  assign cls_exc = want_cls && (exact.err || exact_bad || filter.err || filter_bad);

  // Exact match against the best exclusive filter, a tie to the exact match
  assign exact_hit = want_cls && exact.hit;
  assign excl_hit = want_cls && filter.excl_hit;
  assign use_exact = exact_hit && (!excl_hit || (exact.action.prio >= filter.excl_action.prio));
  assign acted = exact_hit || excl_hit;
  assign action = use_exact ? exact.action : filter.excl_action;
  assign group_ok = 32'(action.arg[MCG_W-1:0]) < NUM_GROUPS;

  // Only the choice reads the priorities
  logic unused_prio;

  assign unused_prio = ^action.prio;

  assign exception = route_exc || cls_exc || (acted && (action.kind == ACT_MCAST) && !group_ok);
  assign route_hit = want_route && route.hit && !exception;

  // Pick the class
  assign default_cls = ingress ? class_map[rec.dscp] : rec.cls;
  assign forward_cls = (route_hit && route.result.cls_valid) ? route.result.cls : default_cls;
  assign cls = (acted && action.cls_valid && !exception) ? action.cls : forward_cls;

  // Build the descriptor that every copy starts from
  always_comb begin
    base = '0;
    base.head = rec.head;
    base.len = rec.len;
    base.nchunks = rec.nchunks;
    base.flow_hash = rec.flow_hash;
    base.flow_id = (exact_hit && !exception) ? exact.flow_id : '0;
    base.out_port = route_hit ? route.result.out_port : rec.out_port;
    base.out_if = route_hit ? route.result.out_if : rec.out_if;
    base.cls = cls;
  end

  assign action_qid = (action.kind == ACT_PROC) ?
      '{kind: QK_PROC, index: QIDX_W'(action.arg[PQ_W-1:0])} :
      '{kind: mzp_qkind_e'(action.arg[15:14]), index: action.arg[QIDX_W-1:0]};

  // Monitor copy of the best non-exclusive filter
  assign mon = want_cls && !exception && filter.mon_hit &&
      ((filter.mon_action.kind == ACT_QUEUE) || (filter.mon_action.kind == ACT_PROC));
  assign mon_qid = (filter.mon_action.kind == ACT_PROC) ?
      '{kind: QK_PROC, index: QIDX_W'(filter.mon_action.arg[PQ_W-1:0])} :
      '{
          kind: mzp_qkind_e'(filter.mon_action.arg[15:14]),
          index: filter.mon_action.arg[QIDX_W-1:0]
      };

  always_comb begin
    mon_desc = base;
    if (filter.mon_action.cls_valid) mon_desc.cls = filter.mon_action.cls;
    mon_desc = place(mon_desc, mon_qid);
  end

  // Resolve the packet's queue, group or drop
  always_comb begin
    plan = '0;
    plan.desc = base;
    plan.qid = '{kind: QK_PROC, index: '0};
    plan.group = action.arg[MCG_W-1:0];
    plan.exc_port = rec.out_port;
    plan.exc_if = rec.out_if;
    plan.exc_cls = default_cls;
    plan.mon = mon;
    plan.mon_qid = mon_qid;
    plan.mon_port = mon_desc.out_port;
    plan.mon_if = mon_desc.out_if;
    plan.mon_cls = mon_desc.cls;
    do_credit = 1'b0;

    if (rec_bad) begin
      plan = '0;
      plan.lost = 1'b1;
      plan.outcome[OUT_REC_ERR] = 1'b1;
    end else begin
      do_credit = (rec.src != SRC_LINE) && (rec.src != SRC_FABRIC) && (rec.credit_count != '0);

      if (exception) begin
        plan.uni = exception_to_proc;
        plan.mon = 1'b0;
        plan.desc.out_port = rec.out_port;
        plan.desc.out_if = rec.out_if;
        plan.desc.cls = default_cls;
        plan.desc.flags.exc = 1'b1;
        plan.outcome[OUT_PROC_EXC] = exception_to_proc;
        plan.outcome[OUT_DROP_EXC] = !exception_to_proc;
      end else if (acted && (action.kind == ACT_QUEUE)) begin
        plan.uni = 1'b1;
        plan.qid = action_qid;
        plan.desc = place(base, action_qid);
        plan.desc.flags.rsv = use_exact && (action_qid.kind == QK_FLOW) &&
            (action_qid.index == QIDX_W'(exact.flow_id));
        plan.outcome[OUT_QUEUE_ACT] = 1'b1;
      end else if (acted && (action.kind == ACT_PROC)) begin
        plan.uni = 1'b1;
        plan.qid = action_qid;
        plan.desc = place(base, action_qid);
        plan.outcome[OUT_PROC_ACT] = 1'b1;
      end else if (acted && (action.kind == ACT_MCAST)) begin
        plan.mcast = 1'b1;
        plan.outcome[OUT_MCAST] = 1'b1;
      end else if (acted && (action.kind != ACT_FORWARD)) begin
        plan.outcome[OUT_DROP_ACT] = 1'b1;
      end else if (ingress) begin
        if (!route_hit) begin
          plan.uni = noroute_to_proc;
          plan.outcome[OUT_PROC_NOROUTE] = noroute_to_proc;
          plan.outcome[OUT_DROP_NOROUTE] = !noroute_to_proc;
        end else if (route.result.action == RT_FORWARD) begin
          plan.uni = 1'b1;
          plan.qid = '{kind: QK_VOQ, index: QIDX_W'({route.result.out_port, cls})};
          plan.outcome[OUT_VOQ] = 1'b1;
        end else if (route.result.action == RT_PROC) begin
          plan.uni = 1'b1;
          plan.outcome[OUT_PROC_ROUTE] = 1'b1;
        end else begin
          plan.outcome[OUT_DROP_ROUTE] = 1'b1;
        end
      end else if (egress) begin
        plan.uni = 1'b1;
        plan.qid = '{kind: QK_BE, index: QIDX_W'({rec.out_if, rec.flow_hash[BE_SEL_W-1:0]})};
        plan.outcome[OUT_BE] = 1'b1;
      end else if (rec.cmd == CMD_DIRECT) begin
        plan.uni = 1'b1;
        plan.qid = rec.qid;
        plan.desc = place(base, rec.qid);
        plan.outcome[OUT_DIRECT] = 1'b1;
      end else begin
        plan.outcome[OUT_DROP_CMD] = 1'b1;
      end

      plan.desc.flags.cpu = plan.uni && (plan.qid.kind == QK_PROC);
    end
  end

  // Register the decision
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid    <= 1'b0;
      out_plan     <= '0;
      credit_valid <= 1'b0;
      credit_queue <= '0;
      credit_count <= '0;
    end else begin
      out_valid    <= in_valid;
      out_plan     <= plan;
      credit_valid <= in_valid && do_credit;
      credit_queue <= rec.credit_queue;
      credit_count <= rec.credit_count;
    end
  end

  // Assertions
  a_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> $onehot(
      plan.outcome & PACKET_OUTCOMES
  ));
  a_one_kind :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> !(plan.uni && plan.mcast));
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(in_valid));

endmodule
