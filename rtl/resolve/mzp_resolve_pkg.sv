// Resolution unit types

package mzp_resolve_pkg;

  import mzp_pkg::*;

  // Packet fields kept in the reorder table until the merge
  typedef struct packed {
    logic [HASH_W-1:0] flow_hash;
    logic [5:0] dscp;
    logic [PQ_W-1:0] credit_queue;
    logic [3:0] credit_count;
    mzp_qid_t qid;
    logic [CLASS_W-1:0] cls;
    logic [IF_W-1:0] out_if;
    logic [PORT_W-1:0] out_port;
    mzp_cmd_e cmd;
    mzp_src_e src;
    mzp_len_t len;
    mzp_nchunk_t nchunks;
    mzp_chunk_t head;
  } mzp_resolve_rec_t;

  // Parser output: the record, the flow key and the fields of the classifier requests
  typedef struct packed {
    mzp_flow_key_t key;
    logic [31:0] crc;
    logic [IF_W-1:0] in_if;
    logic [PORT_W-1:0] in_port;
    logic [HASH_W-1:0] flow_hash;
    logic [5:0] dscp;
    logic [PQ_W-1:0] credit_queue;
    logic [3:0] credit_count;
    mzp_qid_t qid;
    logic [CLASS_W-1:0] cls;
    logic [IF_W-1:0] out_if;
    logic [PORT_W-1:0] out_port;
    mzp_cmd_e cmd;
    mzp_src_e src;
    mzp_len_t len;
    mzp_nchunk_t nchunks;
    mzp_chunk_t head;
  } mzp_resolve_parsed_t;

  // Route answer as stored per tag
  typedef struct packed {
    mzp_route_result_t result;
    logic err;
    logic hit;
  } mzp_resolve_route_t;

  // Exact match answer as stored per tag
  typedef struct packed {
    mzp_action_t action;
    logic [FLOW_W-1:0] flow_id;
    logic err;
    logic hit;
  } mzp_resolve_exact_t;

  // Filter answer as stored per tag
  typedef struct packed {
    mzp_action_t mon_action;
    logic mon_hit;
    mzp_action_t excl_action;
    logic excl_hit;
    logic err;
  } mzp_resolve_filter_t;

  // Classifier request fields other than the addresses
  typedef struct packed {
    logic [7:0] proto;
    logic [15:0] src_l4;
    logic [15:0] dst_l4;
    logic v6;
    logic [31:0] crc;
    logic egress;
    mzp_len_t len;
    mzp_src_e src;
    logic [PORT_W-1:0] in_port;
    logic [IF_W-1:0] in_if;
    logic [TAG_W-1:0] tag;
  } mzp_resolve_cls_t;

  // Best-effort queues per line interface, as index bits
  localparam int unsigned BE_SEL_W = 2;

  // Multicast geometry
  localparam int unsigned COPY_SEL_W = 4;
  localparam int unsigned COUNT_W = 5;
  localparam int unsigned BLOCK_W = 11;

  // Group table word: the copy count and the list block
  typedef struct packed {
    logic [COUNT_W-1:0] count;
    logic [BLOCK_W-1:0] block;
  } mzp_resolve_group_t;

  // Outcomes, each with its own counter
  localparam int unsigned OUT_VOQ = 0;
  localparam int unsigned OUT_BE = 1;
  localparam int unsigned OUT_DIRECT = 2;
  localparam int unsigned OUT_PROC_ROUTE = 3;
  localparam int unsigned OUT_PROC_NOROUTE = 4;
  localparam int unsigned OUT_PROC_EXC = 5;
  localparam int unsigned OUT_DROP_ROUTE = 6;
  localparam int unsigned OUT_DROP_NOROUTE = 7;
  localparam int unsigned OUT_DROP_EXC = 8;
  localparam int unsigned OUT_DROP_CMD = 9;
  localparam int unsigned OUT_REC_ERR = 10;
  localparam int unsigned OUT_CREDIT = 11;
  localparam int unsigned OUT_QUEUE_ACT = 12;
  localparam int unsigned OUT_PROC_ACT = 13;
  localparam int unsigned OUT_DROP_ACT = 14;
  localparam int unsigned OUT_MCAST = 15;
  localparam int unsigned OUT_MON = 16;
  localparam int unsigned OUT_MON_SKIP = 17;
  localparam int unsigned OUT_GROUP_ERR = 18;
  localparam int unsigned OUT_LIST_ERR = 19;
  localparam int unsigned NUM_OUTCOMES = 20;

  // Drops and errors, counted by the statistics engine instead of a register
  localparam logic [NUM_OUTCOMES-1:0] STATS_OUTCOMES = (NUM_OUTCOMES'(1) << OUT_DROP_ROUTE) |
      (NUM_OUTCOMES'(1) << OUT_DROP_NOROUTE) | (NUM_OUTCOMES'(1) << OUT_DROP_EXC) |
      (NUM_OUTCOMES'(1) << OUT_DROP_CMD) | (NUM_OUTCOMES'(1) << OUT_REC_ERR) |
      (NUM_OUTCOMES'(1) << OUT_DROP_ACT) | (NUM_OUTCOMES'(1) << OUT_MON_SKIP) |
      (NUM_OUTCOMES'(1) << OUT_GROUP_ERR) | (NUM_OUTCOMES'(1) << OUT_LIST_ERR);

  // Drops whose statistics also count the packet's bytes
  localparam logic [NUM_OUTCOMES-1:0] DROP_OUTCOMES = (NUM_OUTCOMES'(1) << OUT_DROP_ROUTE) |
      (NUM_OUTCOMES'(1) << OUT_DROP_NOROUTE) | (NUM_OUTCOMES'(1) << OUT_DROP_EXC) |
      (NUM_OUTCOMES'(1) << OUT_DROP_CMD) | (NUM_OUTCOMES'(1) << OUT_DROP_ACT);

  // Outcomes of which each packet has exactly one
  localparam logic [NUM_OUTCOMES-1:0] PACKET_OUTCOMES = 20'h0F7FF;

  // What the merge decided for one packet
  typedef struct packed {
    logic [NUM_OUTCOMES-1:0] outcome;
    logic lost;
    logic uni;
    logic mcast;
    logic [MCG_W-1:0] group;
    logic mon;
    mzp_qid_t mon_qid;
    logic [PORT_W-1:0] mon_port;
    logic [IF_W-1:0] mon_if;
    logic [CLASS_W-1:0] mon_cls;
    mzp_qid_t qid;
    mzp_desc_t desc;
    logic [PORT_W-1:0] exc_port;
    logic [IF_W-1:0] exc_if;
    logic [CLASS_W-1:0] exc_cls;
  } mzp_resolve_plan_t;

  // A plan once its group word is known
  typedef struct packed {
    mzp_resolve_plan_t plan;
    logic reader;
    logic epoch;
    logic group_bad;
    logic list_bad;
    logic [COUNT_W-1:0] count;
    logic [BLOCK_W-1:0] block;
  } mzp_resolve_pkt_t;

  // Work of the copy stage for one packet
  typedef struct packed {
    logic [COUNT_W-1:0] list_count;
    logic list_enq;
    logic uni;
    mzp_qid_t qid;
    logic mon;
    mzp_qid_t mon_qid;
    logic [PORT_W-1:0] mon_port;
    logic [IF_W-1:0] mon_if;
    logic [CLASS_W-1:0] mon_cls;
    mzp_desc_t desc;
    logic reader;
    logic epoch;
  } mzp_resolve_job_t;

  // A packet's count, copies and release, worked out before it waits for the count write
  typedef struct packed {
    logic [NUM_OUTCOMES-1:0] outcome;
    logic [COUNT_W-1:0] total;
    logic need_job;
    logic need_rel;
    mzp_resolve_job_t job;
  } mzp_resolve_count_t;

  // Count the copies, or the exception copy of a packet whose list could not be read
  function automatic mzp_resolve_count_t count_packet(mzp_resolve_pkt_t pkt,
                                                      logic exception_to_proc);
    mzp_resolve_count_t result;
    mzp_resolve_plan_t plan;
    mzp_desc_t exc_desc;
    logic exc;
    logic mon;
    logic [COUNT_W-1:0] list_count;
    logic [COUNT_W-1:0] main_copies;

    plan = pkt.plan;
    exc = !plan.lost && (pkt.group_bad || pkt.list_bad);
    list_count = (plan.mcast && !pkt.group_bad) ? pkt.count : '0;
    if (plan.lost) main_copies = '0;
    else if (exc) main_copies = COUNT_W'(exception_to_proc);
    else if (plan.uni) main_copies = COUNT_W'(1);
    else if (plan.mcast) main_copies = pkt.count;
    else main_copies = '0;
    mon = !plan.lost && !exc && plan.mon && (32'(main_copies) < MAX_COPIES);

    result = '0;
    result.total = main_copies + COUNT_W'(mon);
    result.need_job = (result.total != '0) || (list_count != '0);
    result.need_rel = !plan.lost && (result.total == '0);

    exc_desc = plan.desc;
    exc_desc.flow_id = '0;
    exc_desc.out_port = plan.exc_port;
    exc_desc.out_if = plan.exc_if;
    exc_desc.cls = plan.exc_cls;
    exc_desc.flags = '{cpu: 1'b1, exc: 1'b1, default: 1'b0};

    result.job.list_count = list_count;
    result.job.list_enq = !exc;
    result.job.uni = exc ? exception_to_proc : plan.uni;
    result.job.qid = exc ? '{kind: QK_PROC, index: '0} : plan.qid;
    result.job.desc = exc ? exc_desc : plan.desc;
    result.job.mon = mon;
    result.job.mon_qid = plan.mon_qid;
    result.job.mon_port = plan.mon_port;
    result.job.mon_if = plan.mon_if;
    result.job.mon_cls = plan.mon_cls;
    result.job.reader = pkt.reader;
    result.job.epoch = pkt.epoch;

    result.outcome = plan.outcome;
    if (exc) begin
      result.outcome[OUT_MCAST] = 1'b0;
      result.outcome[OUT_PROC_EXC] = exception_to_proc;
      result.outcome[OUT_DROP_EXC] = !exception_to_proc;
      result.outcome[OUT_GROUP_ERR] = pkt.group_bad;
      result.outcome[OUT_LIST_ERR] = pkt.list_bad;
    end
    result.outcome[OUT_MON] = mon;
    result.outcome[OUT_MON_SKIP] = !plan.lost && !exc && plan.mon && !mon;
    return result;
  endfunction

  // Packets that take the route lookup
  function automatic logic is_ingress(mzp_src_e src, mzp_cmd_e cmd);
    return (src == SRC_LINE) || ((src != SRC_FABRIC) && (cmd == CMD_INGRESS));
  endfunction

  function automatic logic is_egress(mzp_src_e src, mzp_cmd_e cmd);
    return (src == SRC_FABRIC) || ((src != SRC_LINE) && (cmd == CMD_EGRESS));
  endfunction

  // Packets that ask the exact match and the filter
  function automatic logic is_classified(mzp_src_e src, mzp_cmd_e cmd);
    return is_ingress(src, cmd) || is_egress(src, cmd);
  endfunction

  // Take the destination fields that a queue implies
  function automatic mzp_desc_t place(mzp_desc_t desc, mzp_qid_t qid);
    mzp_desc_t placed;
    placed = desc;
    if (qid.kind == QK_VOQ) begin
      placed.out_port = PORT_W'(qid.index >> CLASS_W);
      placed.cls = CLASS_W'(qid.index);
    end else if (qid.kind == QK_BE) begin
      placed.out_if = IF_W'(qid.index >> BE_SEL_W);
    end
    placed.flags.cpu = (qid.kind == QK_PROC);
    return placed;
  endfunction

endpackage
