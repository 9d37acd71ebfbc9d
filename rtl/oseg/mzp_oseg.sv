// Output segmentation

module mzp_oseg #(
    parameter mzp_pkg::mzp_cfg_t CFG = mzp_pkg::MZP_CFG_DEFAULT,
    parameter type SEG_CMD_T = mzp_pkg::mzp_seg_cmd_t,
    parameter type LINK_RD_T = mzp_pkg::mzp_link_rd_t,
    parameter type LINK_RSP_T = mzp_pkg::mzp_link_rsp_t,
    parameter type CHUNK_RD_T = mzp_pkg::mzp_chunk_rd_t,
    parameter type RD_DATA_T = mzp_pkg::mzp_rd_data_t,
    parameter type RELEASE_T = mzp_pkg::mzp_release_t,
    parameter type CSR_REQ_T = mzp_pkg::mzp_csr_req_t,
    parameter type CSR_RSP_T = mzp_pkg::mzp_csr_rsp_t,
    parameter int unsigned RAM_ID_BASE = mzp_pkg::RAMID_OSEG_BASE,
    localparam int unsigned NUM_RAMS = 4,
    localparam int unsigned NUM_STREAMS = mzp_pkg::NUM_RD_SRC,
    localparam int unsigned NUM_PORTS = CFG.num_fab_ports,
    localparam int unsigned NUM_VOQ = CFG.num_fab_ports * CFG.num_classes,
    localparam int unsigned PORT_W = mzp_pkg::PORT_W,
    localparam int unsigned IF_W = mzp_pkg::IF_W,
    localparam int unsigned LINE_DATA_W = mzp_pkg::LINE_DATA_W,
    localparam int unsigned LINE_KEEP_W = mzp_pkg::LINE_KEEP_W,
    localparam int unsigned PROC_DATA_W = mzp_pkg::PROC_DATA_W,
    localparam int unsigned PROC_KEEP_W = mzp_pkg::PROC_KEEP_W,
    localparam int unsigned CELL_DATA_W = mzp_pkg::CELL_DATA_W,
    localparam int unsigned CELL_HDR_W = mzp_pkg::CELL_HDR_W
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         run,
    input  mzp_pkg::mzp_ram_ctl_t                        ram_ctl,
    output mzp_pkg::mzp_ram_err_t [        NUM_RAMS-1:0] ram_err,
    output logic                                         init_done,
    input  CSR_REQ_T                                     csr_req,
    output CSR_RSP_T                                     csr_rsp,
    output logic                  [mzp_pkg::NUM_IRQ-1:0] irq_evt,

    // Commands from the schedulers
    input  logic     line_cmd_valid,
    output logic     line_cmd_ready,
    input  SEG_CMD_T line_cmd,
    input  logic     proc_cmd_valid,
    output logic     proc_cmd_ready,
    input  SEG_CMD_T proc_cmd,
    input  logic     fab_cmd_valid,
    output logic     fab_cmd_ready,
    input  SEG_CMD_T fab_cmd,

    // Fabric state for the fabric scheduler
    output logic [NUM_PORTS-1:0] dst_credit_ok,
    output logic [NUM_PORTS-1:0] ctrl_credit_ok,
    output logic [  NUM_VOQ-1:0] voq_parked,

    // Control cells from the fabric scheduler, with one credit per destination kept for them
    // while ctrl_keep is high
    input  logic                   ctrl_keep,
    input  logic                   fab_ctrl_valid,
    output logic                   fab_ctrl_ready,
    input  logic [ CELL_HDR_W-1:0] fab_ctrl_hdr,
    input  logic [CELL_DATA_W-1:0] fab_ctrl_data,

    // Link reads to the buffer manager
    output logic      link_rd_valid,
    input  logic      link_rd_ready,
    output LINK_RD_T  link_rd,
    input  logic      link_rsp_valid,
    input  LINK_RSP_T link_rsp,

    // Chunk reads to the memory port, indexed by RD_LINE, RD_FABRIC and RD_PROC
    output logic      [NUM_STREAMS-1:0] chunk_rd_valid,
    input  logic      [NUM_STREAMS-1:0] chunk_rd_ready,
    output CHUNK_RD_T                   chunk_rd      [NUM_STREAMS],
    input  logic      [NUM_STREAMS-1:0] rd_data_valid,
    output logic      [NUM_STREAMS-1:0] rd_data_ready,
    input  RD_DATA_T                    rd_data       [NUM_STREAMS],

    // Releases to the buffer manager
    output logic     rel_valid,
    input  logic     rel_ready,
    output RELEASE_T rel,

    // Line transmit
    output logic                   line_tx_tvalid,
    input  logic                   line_tx_tready,
    output logic [LINE_DATA_W-1:0] line_tx_tdata,
    output logic [LINE_KEEP_W-1:0] line_tx_tkeep,
    output logic                   line_tx_tlast,
    output logic [       IF_W-1:0] line_tx_tid,
    output logic                   line_tx_tuser,

    // Processor transmit
    output logic                   proc_tx_tvalid,
    input  logic                   proc_tx_tready,
    output logic [PROC_DATA_W-1:0] proc_tx_tdata,
    output logic [PROC_KEEP_W-1:0] proc_tx_tkeep,
    output logic                   proc_tx_tlast,
    output logic                   proc_tx_tuser,

    // Fabric transmit and its credits
    output logic                   fab_tx_valid,
    output logic [ CELL_HDR_W-1:0] fab_tx_hdr,
    output logic [CELL_DATA_W-1:0] fab_tx_data,
    input  logic                   fab_tx_credit_valid,
    input  logic [     PORT_W-1:0] fab_tx_credit_dst,

    // Statistics events: line, processor and fabric packets sent bad, parked packets lost
    output mzp_pkg::mzp_stat_evt_t stat_line_err,
    output mzp_pkg::mzp_stat_evt_t stat_proc_err,
    output mzp_pkg::mzp_stat_evt_t stat_fab_err,
    output mzp_pkg::mzp_stat_evt_t stat_park_lost
);

  import mzp_pkg::*;
  import mzp_oseg_pkg::*;

  // Counter slots in register order. The slots of the bad and lost packets (2, 5, 8 and 11) are
  // counted by the statistics engine alone and read as unused addresses.
  localparam int unsigned NUM_COUNTERS = 12;
  localparam int unsigned CNT_LINE_PKTS = 0;
  localparam int unsigned CNT_LINE_BEATS = 1;
  localparam int unsigned CNT_PROC_PKTS = 3;
  localparam int unsigned CNT_PROC_BEATS = 4;
  localparam int unsigned CNT_FAB_PKTS = 6;
  localparam int unsigned CNT_FAB_CELLS = 7;
  localparam int unsigned CNT_CTRL_CELLS = 9;
  localparam int unsigned CNT_PARKS = 10;
  localparam int unsigned CNT_PARK_LOST = 11;
  localparam logic [NUM_COUNTERS-1:0] COUNTED = 12'b0110_1101_1011;

  logic [PORT_W-1:0] port_id;
  logic [NUM_COUNTERS-1:0] count_evt;

  // Chain walk jobs and link reads per stream
  logic [NUM_STREAMS-1:0] rd_job_valid;
  logic [NUM_STREAMS-1:0] rd_job_ready;
  rd_job_t rd_job[NUM_STREAMS];
  logic [NUM_STREAMS-1:0] link_req_valid;
  logic [NUM_STREAMS-1:0] link_req_grant;
  LINK_RD_T link_req[NUM_STREAMS];
  mzp_chunk_t link_req_chunk[NUM_STREAMS];
  logic [NUM_STREAMS-1:0] link_rsp_hit;
  logic [NUM_STREAMS-1:0] reader_rd_valid;
  logic [NUM_STREAMS-1:0] reader_rd_ready;
  logic [NUM_STREAMS-1:0] reader_rd_end;
  logic unused_rd_end;
  logic [VOQ_W-1:0] reader_voq[NUM_STREAMS];
  logic [NUM_STREAMS-1:0] reader_credit_ok;
  logic [NUM_STREAMS-1:0] reader_push_valid;
  logic [2:0] reader_push_beats[NUM_STREAMS];
  logic fab_read_ok;
  logic [NUM_STREAMS-1:0] reader_push_stop;
  logic [NUM_STREAMS-1:0] reader_rd_stopped;
  logic [NUM_STREAMS-1:0] reader_rd_poison;
  logic [NUM_STREAMS-1:0] poison_head;
  logic [NUM_STREAMS-1:0] poison_in_ready;
  logic [NUM_STREAMS-1:0] poison_valid;
  RD_DATA_T rd_data_marked[NUM_STREAMS];
  logic fab_covered_done;
  logic fab_stop_done;

  // Releases per stream
  logic [NUM_STREAMS-1:0] rel_req_valid;
  logic [NUM_STREAMS-1:0] rel_req_grant;
  RELEASE_T rel_req[NUM_STREAMS];

  // Fabric plan to cells
  logic fab_job_valid;
  logic fab_job_ready;
  fab_job_t fab_job;
  logic fab_job_err;
  logic ctrl_take;
  logic fab_tag_ready;

  // Fabric credits, speculative packets and parks
  logic plan_valid;
  logic [PORT_W-1:0] plan_dst;
  logic [VOQ_W-1:0] plan_voq;
  logic [QUAD_W-1:0] plan_cells;
  logic plan_spec;
  logic signed [AVAIL_W-1:0] plan_avail;
  logic plan_spec_room;
  logic plan_hold;
  logic [VOQ_W-1:0] settle_voq;
  logic settled;
  logic claim_valid;
  logic [PORT_W-1:0] claim_dst;
  logic unclaimed_valid;
  logic [PORT_W-1:0] unclaimed_dst;
  logic [QUAD_W-1:0] unclaimed_cells;
  logic spec_done_valid;
  logic [PORT_W-1:0] spec_done_dst;
  logic fab_used_valid;
  logic [PORT_W-1:0] fab_used_dst;
  logic fab_spec_whole;
  logic fab_park_valid;
  logic [VOQ_W-1:0] fab_park_voq;
  park_word_t fab_park_word;
  logic fab_stale_valid;
  logic [VOQ_W-1:0] fab_stale_voq;
  follow_word_t fab_stale_word;

  // Counter events per stream
  logic line_evt_pkt;
  logic line_evt_beat;
  logic line_evt_err;
  logic proc_evt_pkt;
  logic proc_evt_beat;
  logic proc_evt_err;
  logic fab_evt_pkt;
  logic fab_evt_cell;
  logic fab_evt_err;
  mzp_len_t fab_evt_err_len;
  logic fab_evt_ctrl;
  logic fab_evt_park;
  logic fab_evt_lost;

  // Registers
  mzp_oseg_regs #(
      .CSR_REQ_T(CSR_REQ_T),
      .CSR_RSP_T(CSR_RSP_T),
      .COUNTED  (COUNTED)
  ) u_regs (
      .clk      (clk),
      .rst_n    (rst_n),
      .csr_req  (csr_req),
      .csr_rsp  (csr_rsp),
      .port_id  (port_id),
      .count_evt(count_evt)
  );

  always_comb begin
    count_evt = '0;
    count_evt[CNT_LINE_PKTS] = line_evt_pkt;
    count_evt[CNT_LINE_BEATS] = line_evt_beat;
    count_evt[CNT_PROC_PKTS] = proc_evt_pkt;
    count_evt[CNT_PROC_BEATS] = proc_evt_beat;
    count_evt[CNT_FAB_PKTS] = fab_evt_pkt;
    count_evt[CNT_FAB_CELLS] = fab_evt_cell;
    count_evt[CNT_CTRL_CELLS] = fab_evt_ctrl;
    count_evt[CNT_PARKS] = fab_evt_park;
    count_evt[CNT_PARK_LOST] = fab_evt_lost;
  end

  // Sum the bytes of the packet leaving on the line and processor ports
  logic [STAT_EVT_BYTES_W-1:0] line_sum;
  logic [STAT_EVT_BYTES_W-1:0] proc_sum;
  logic [STAT_EVT_BYTES_W-1:0] line_total;
  logic [STAT_EVT_BYTES_W-1:0] proc_total;

  assign line_total = line_sum + STAT_EVT_BYTES_W'($countones(line_tx_tkeep));
  assign proc_total = proc_sum + STAT_EVT_BYTES_W'($countones(proc_tx_tkeep));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_sum <= '0;
      proc_sum <= '0;
    end else begin
      if (line_evt_beat) line_sum <= line_tx_tlast ? '0 : line_total;
      if (proc_evt_beat) proc_sum <= proc_tx_tlast ? '0 : proc_total;
    end
  end

  // Report the bad packets to the statistics with their bytes
  always_comb begin
    stat_line_err = '0;
    stat_proc_err = '0;
    stat_fab_err = '0;
    stat_park_lost = '0;
    stat_line_err.packets = STAT_EVT_PKTS_W'(line_evt_err);
    stat_proc_err.packets = STAT_EVT_PKTS_W'(proc_evt_err);
    if (line_evt_err) stat_line_err.bytes = line_total;
    if (proc_evt_err) stat_proc_err.bytes = proc_total;
    if (fab_evt_err) stat_fab_err.bytes = STAT_EVT_BYTES_W'(fab_evt_err_len);
    stat_fab_err.packets   = STAT_EVT_PKTS_W'(fab_evt_err);
    stat_park_lost.packets = STAT_EVT_PKTS_W'(fab_evt_lost);
  end

  always_comb begin
    irq_evt = '0;
    irq_evt[IRQ_OSEG_ERR] = line_evt_err || proc_evt_err || fab_evt_err || fab_evt_lost;
  end

  // Line stream
  mzp_oseg_line #(
      .SEG_CMD_T(SEG_CMD_T),
      .RD_DATA_T(RD_DATA_T),
      .RELEASE_T(RELEASE_T)
  ) u_line (
      .clk          (clk),
      .rst_n        (rst_n),
      .run          (run),
      .cmd_valid    (line_cmd_valid),
      .cmd_ready    (line_cmd_ready),
      .cmd          (line_cmd),
      .rd_job_valid (rd_job_valid[RD_LINE]),
      .rd_job_ready (rd_job_ready[RD_LINE]),
      .rd_job       (rd_job[RD_LINE]),
      .rd_data_valid(rd_data_valid[RD_LINE]),
      .rd_data_ready(rd_data_ready[RD_LINE]),
      .rd_data      (rd_data_marked[RD_LINE]),
      .tx_tvalid    (line_tx_tvalid),
      .tx_tready    (line_tx_tready),
      .tx_tdata     (line_tx_tdata),
      .tx_tkeep     (line_tx_tkeep),
      .tx_tlast     (line_tx_tlast),
      .tx_tid       (line_tx_tid),
      .tx_tuser     (line_tx_tuser),
      .rel_valid    (rel_req_valid[RD_LINE]),
      .rel_ready    (rel_req_grant[RD_LINE]),
      .rel          (rel_req[RD_LINE]),
      .evt_pkt      (line_evt_pkt),
      .evt_beat     (line_evt_beat),
      .evt_err      (line_evt_err)
  );

  // Processor stream
  mzp_oseg_proc #(
      .SEG_CMD_T(SEG_CMD_T),
      .RD_DATA_T(RD_DATA_T),
      .RELEASE_T(RELEASE_T)
  ) u_proc (
      .clk          (clk),
      .rst_n        (rst_n),
      .run          (run),
      .cmd_valid    (proc_cmd_valid),
      .cmd_ready    (proc_cmd_ready),
      .cmd          (proc_cmd),
      .rd_job_valid (rd_job_valid[RD_PROC]),
      .rd_job_ready (rd_job_ready[RD_PROC]),
      .rd_job       (rd_job[RD_PROC]),
      .rd_data_valid(rd_data_valid[RD_PROC]),
      .rd_data_ready(rd_data_ready[RD_PROC]),
      .rd_data      (rd_data_marked[RD_PROC]),
      .tx_tvalid    (proc_tx_tvalid),
      .tx_tready    (proc_tx_tready),
      .tx_tdata     (proc_tx_tdata),
      .tx_tkeep     (proc_tx_tkeep),
      .tx_tlast     (proc_tx_tlast),
      .tx_tuser     (proc_tx_tuser),
      .rel_valid    (rel_req_valid[RD_PROC]),
      .rel_ready    (rel_req_grant[RD_PROC]),
      .rel          (rel_req[RD_PROC]),
      .evt_pkt      (proc_evt_pkt),
      .evt_beat     (proc_evt_beat),
      .evt_err      (proc_evt_err)
  );

  // Fabric stream
  mzp_oseg_fab_plan #(
      .CFG        (CFG),
      .SEG_CMD_T  (SEG_CMD_T),
      .RAM_ID_BASE(RAM_ID_BASE)
  ) u_fab_plan (
      .clk         (clk),
      .rst_n       (rst_n),
      .run         (run),
      .ram_ctl     (ram_ctl),
      .ram_err     (ram_err),
      .init_done   (init_done),
      .cmd_valid   (fab_cmd_valid),
      .cmd_ready   (fab_cmd_ready),
      .cmd         (fab_cmd),
      .voq_parked  (voq_parked),
      .plan_valid  (plan_valid),
      .plan_dst    (plan_dst),
      .plan_voq    (plan_voq),
      .plan_cells  (plan_cells),
      .plan_spec   (plan_spec),
      .avail       (plan_avail),
      .spec_room   (plan_spec_room),
      .hold        (plan_hold),
      .settle_voq  (settle_voq),
      .settled     (settled),
      .park_valid  (fab_park_valid),
      .park_voq    (fab_park_voq),
      .park_word   (fab_park_word),
      .stale_valid (fab_stale_valid),
      .stale_voq   (fab_stale_voq),
      .stale_word  (fab_stale_word),
      .rd_job_valid(rd_job_valid[RD_FABRIC]),
      .rd_job_ready(rd_job_ready[RD_FABRIC]),
      .rd_job      (rd_job[RD_FABRIC]),
      .job_valid   (fab_job_valid),
      .job_ready   (fab_job_ready),
      .job         (fab_job),
      .job_err     (fab_job_err),
      .evt_park    (fab_evt_park),
      .evt_lost    (fab_evt_lost)
  );

  mzp_oseg_fab_credit #(
      .CFG(CFG)
  ) u_fab_credit (
      .clk               (clk),
      .rst_n             (rst_n),
      .run               (run),
      .credit_valid      (fab_tx_credit_valid),
      .credit_dst        (fab_tx_credit_dst),
      .dst_credit_ok     (dst_credit_ok),
      .ctrl_credit_ok    (ctrl_credit_ok),
      .plan_valid        (plan_valid),
      .plan_dst          (plan_dst),
      .plan_voq          (plan_voq),
      .plan_cells        (plan_cells),
      .plan_spec         (plan_spec),
      .query_dst         (plan_dst),
      .query_avail       (plan_avail),
      .query_spec_room   (plan_spec_room),
      .query_hold        (plan_hold),
      .settle_voq        (settle_voq),
      .settled           (settled),
      .claim_valid       (claim_valid),
      .claim_dst         (claim_dst),
      .unclaimed_valid   (unclaimed_valid),
      .unclaimed_dst     (unclaimed_dst),
      .unclaimed_cells   (unclaimed_cells),
      .spec_done_valid   (spec_done_valid),
      .spec_done_dst     (spec_done_dst),
      .read_valid        (reader_push_valid[RD_FABRIC]),
      .read_dst          (PORT_W'(reader_voq[RD_FABRIC] >> CLASS_W)),
      .read_beats        (reader_push_beats[RD_FABRIC]),
      .used_valid        (fab_used_valid),
      .used_dst          (fab_used_dst),
      .short_valid       (fab_park_valid),
      .short_dst         (PORT_W'(fab_park_voq >> CLASS_W)),
      .done_valid        (fab_spec_whole),
      .done_dst          (fab_used_dst),
      .stop_valid        (reader_push_stop[RD_FABRIC]),
      .stop_done_valid   (fab_stop_done),
      .covered_done_valid(fab_covered_done),
      .read_query_dst    (PORT_W'(reader_voq[RD_FABRIC] >> CLASS_W)),
      .read_query_ok     (fab_read_ok),
      .ctrl_keep         (ctrl_keep),
      .ctrl_valid        (fab_ctrl_valid),
      .ctrl_dst          (PORT_W'(fab_ctrl_hdr >> 1)),
      .ctrl_take         (ctrl_take)
  );

  assign fab_ctrl_ready = ctrl_take;

  mzp_oseg_fab_cell #(
      .CFG      (CFG),
      .RD_DATA_T(RD_DATA_T),
      .RELEASE_T(RELEASE_T)
  ) u_fab_cell (
      .clk               (clk),
      .rst_n             (rst_n),
      .run               (run),
      .port_id           (port_id),
      .job_valid         (fab_job_valid),
      .job_ready         (fab_job_ready),
      .job               (fab_job),
      .job_err           (fab_job_err),
      .tag_valid         (chunk_rd_valid[RD_FABRIC] && chunk_rd_ready[RD_FABRIC]),
      .tag_ready         (fab_tag_ready),
      .tag_chunk         (chunk_rd[RD_FABRIC].chunk),
      .tag_end           (reader_rd_end[RD_FABRIC]),
      .tag_stopped       (reader_rd_stopped[RD_FABRIC]),
      .rd_data_valid     (rd_data_valid[RD_FABRIC]),
      .rd_data_ready     (rd_data_ready[RD_FABRIC]),
      .rd_data           (rd_data_marked[RD_FABRIC]),
      .credit_ok         (dst_credit_ok),
      .claim_valid       (claim_valid),
      .claim_dst         (claim_dst),
      .unclaimed_valid   (unclaimed_valid),
      .unclaimed_dst     (unclaimed_dst),
      .unclaimed_cells   (unclaimed_cells),
      .spec_done_valid   (spec_done_valid),
      .spec_done_dst     (spec_done_dst),
      .used_valid        (fab_used_valid),
      .used_dst          (fab_used_dst),
      .spec_whole_valid  (fab_spec_whole),
      .covered_done_valid(fab_covered_done),
      .stop_done_valid   (fab_stop_done),
      .park_valid        (fab_park_valid),
      .park_voq          (fab_park_voq),
      .park_word         (fab_park_word),
      .stale_valid       (fab_stale_valid),
      .stale_voq         (fab_stale_voq),
      .stale_word        (fab_stale_word),
      .ctrl_take         (ctrl_take),
      .ctrl_hdr          (fab_ctrl_hdr),
      .ctrl_data         (fab_ctrl_data),
      .tx_valid          (fab_tx_valid),
      .tx_hdr            (fab_tx_hdr),
      .tx_data           (fab_tx_data),
      .rel_valid         (rel_req_valid[RD_FABRIC]),
      .rel_ready         (rel_req_grant[RD_FABRIC]),
      .rel               (rel_req[RD_FABRIC]),
      .evt_cell          (fab_evt_cell),
      .evt_ctrl          (fab_evt_ctrl),
      .evt_pkt           (fab_evt_pkt),
      .evt_err           (fab_evt_err),
      .evt_err_len       (fab_evt_err_len)
  );

  // Chain walks, one per stream
  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_reader
    mzp_oseg_reader #(
        .CHUNK_RD_T(CHUNK_RD_T),
        .NUM_VOQ   ((s == RD_FABRIC) ? NUM_VOQ : 1)
    ) u_reader (
        .clk             (clk),
        .rst_n           (rst_n),
        .run             (run),
        .job_valid       (rd_job_valid[s]),
        .job_ready       (rd_job_ready[s]),
        .job             (rd_job[s]),
        .link_req_valid  (link_req_valid[s]),
        .link_req_grant  (link_req_grant[s]),
        .link_req_chunk  (link_req_chunk[s]),
        .link_rsp_valid  (link_rsp_hit[s]),
        .link_rsp_next   (link_rsp.next),
        .link_rsp_err    (link_rsp.err),
        .cut_valid       ((s == RD_FABRIC) && fab_park_valid),
        .cut_voq         ((s == RD_FABRIC) ? fab_park_voq : '0),
        .job_voq         (reader_voq[s]),
        .job_credit_ok   (reader_credit_ok[s]),
        .push_valid      (reader_push_valid[s]),
        .push_beats      (reader_push_beats[s]),
        .push_stop       (reader_push_stop[s]),
        .chunk_rd_valid  (reader_rd_valid[s]),
        .chunk_rd_ready  (reader_rd_ready[s]),
        .chunk_rd        (chunk_rd[s]),
        .chunk_rd_end    (reader_rd_end[s]),
        .chunk_rd_stopped(reader_rd_stopped[s]),
        .chunk_rd_poison (reader_rd_poison[s])
    );

    // Mark the data of reads behind an uncorrectable link as read errors, so the packet leaves
    // marked bad. The walk goes on with the damaged successor, because only the mark matters and
    // a read of any chunk is harmless. One entry per read in flight, which the memory port's
    // landing space bounds by the reorder buffer's beats.
    logic [$clog2(CFG.rob_beats+1)-1:0] unused_poison_count;

    mzp_fifo #(
        .T    (logic),
        .DEPTH(CFG.rob_beats)
    ) u_poison (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (chunk_rd_valid[s] && chunk_rd_ready[s]),
        .in_ready (poison_in_ready[s]),
        .in_data  (reader_rd_poison[s]),
        .out_valid(poison_valid[s]),
        .out_ready(rd_data_valid[s] && rd_data_ready[s] && rd_data[s].last),
        .out_data (poison_head[s]),
        .count    (unused_poison_count)
    );

    always_comb begin
      rd_data_marked[s] = rd_data[s];
      rd_data_marked[s].err = rd_data[s].err || (poison_valid[s] && poison_head[s]);
    end

    // Hold fabric reads while the formatter has no room for their chunk numbers
    if (s == RD_FABRIC) begin : g_tagged
      assign reader_credit_ok[s] = fab_read_ok;
      assign chunk_rd_valid[s]   = reader_rd_valid[s] && fab_tag_ready;
      assign reader_rd_ready[s]  = chunk_rd_ready[s] && fab_tag_ready;
    end else begin : g_untagged
      assign reader_credit_ok[s] = 1'b1;
      assign chunk_rd_valid[s]   = reader_rd_valid[s];
      assign reader_rd_ready[s]  = chunk_rd_ready[s];
    end

    always_comb begin
      link_req[s] = '0;
      link_req[s].stream = 2'(s);
      link_req[s].chunk = link_req_chunk[s];
    end

    assign link_rsp_hit[s] = link_rsp_valid && (link_rsp.stream == 2'(s));
  end

  // Only the fabric stream cuts jobs short, and only its formatter needs to know where a job ends
  assign unused_rd_end = ^{reader_rd_end[RD_LINE], reader_rd_end[RD_PROC], reader_voq[RD_LINE],
                           reader_voq[RD_PROC], reader_push_valid[RD_LINE],
                           reader_push_valid[RD_PROC], reader_push_beats[RD_LINE],
                           reader_push_beats[RD_PROC], reader_push_stop[RD_LINE],
                           reader_push_stop[RD_PROC], reader_rd_stopped[RD_LINE],
                           reader_rd_stopped[RD_PROC]};

  // Offer link reads without a register, because the chain walk waits on each one
  mzp_oseg_arb #(
      .T      (LINK_RD_T),
      .N      (NUM_STREAMS),
      .OUT_REG(1'b0)
  ) u_link_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_valid(link_req_valid),
      .req_grant(link_req_grant),
      .req_data (link_req),
      .out_valid(link_rd_valid),
      .out_ready(link_rd_ready),
      .out_data (link_rd)
  );

  // Shared release port
  mzp_oseg_arb #(
      .T(RELEASE_T),
      .N(NUM_STREAMS)
  ) u_rel_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_valid(rel_req_valid),
      .req_grant(rel_req_grant),
      .req_data (rel_req),
      .out_valid(rel_valid),
      .out_ready(rel_ready),
      .out_data (rel)
  );

  // Assertions
  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_poison_assert
    a_poison_room :
    assert property (@(posedge clk) disable iff (!rst_n)
        chunk_rd_valid[s] && chunk_rd_ready[s] |-> poison_in_ready[s]);
    a_poison_per_read :
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_data_valid[s] && rd_data_ready[s] && rd_data[s].last |-> poison_valid[s]);
  end
  a_line_cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      line_cmd_valid && !line_cmd_ready |=> line_cmd_valid && $stable(
      line_cmd
  ));
  a_proc_cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      proc_cmd_valid && !proc_cmd_ready |=> proc_cmd_valid && $stable(
      proc_cmd
  ));
  a_ctrl_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      fab_ctrl_valid && !fab_ctrl_ready |=> fab_ctrl_valid && $stable(
      {fab_ctrl_hdr, fab_ctrl_data}
  ));
  a_ready_low_until_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      !run |-> !line_cmd_ready && !proc_cmd_ready && !fab_cmd_ready && !fab_ctrl_ready);
  a_link_rsp_stream :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_rsp_valid |-> 32'(link_rsp.stream) < NUM_STREAMS);
  a_rel_direct_zero :
  assert property (@(posedge clk) disable iff (!rst_n) rel_valid |-> !rel.direct);

endmodule
