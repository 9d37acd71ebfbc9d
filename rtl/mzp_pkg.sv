// Monzonite-PP shared definitions

package mzp_pkg;

  // Configuration
  typedef struct packed {
    int unsigned num_if;
    int unsigned num_fab_ports;
    int unsigned num_classes;
    int unsigned num_flows;
    int unsigned num_rules;
    int unsigned num_chunks;
    int unsigned num_desc;
    int unsigned route_node_words;
    int unsigned route_root_bits;
    int unsigned num_mc_groups;
    int unsigned num_proc_queues;
    int unsigned free_cache_depth;
    int unsigned rob_beats;
    int unsigned rd_outstanding;
    int unsigned commit_depth;
    int unsigned reorder_depth;
    int unsigned fab_rx_fifo_cells;
  } mzp_cfg_t;

  localparam mzp_cfg_t MZP_CFG_DEFAULT = '{
      num_if: 256,
      num_fab_ports: 16,
      num_classes: 8,
      num_flows: 4096,
      num_rules: 256,
      num_chunks: 65536,
      num_desc: 65536,
      route_node_words: 40960,
      route_root_bits: 12,
      num_mc_groups: 1024,
      num_proc_queues: 64,
      free_cache_depth: 512,
      rob_beats: 256,
      rd_outstanding: 32,
      commit_depth: 64,
      reorder_depth: 128,
      fab_rx_fifo_cells: 32
  };

  // Build presets, selected by the top's BUILD parameter
  localparam int unsigned MZP_BUILD_DEFAULT = 0;
  localparam int unsigned MZP_BUILD_IF16 = 1;
  localparam int unsigned MZP_BUILD_PORTS4 = 2;
  localparam int unsigned MZP_BUILD_PORTS32 = 3;
  localparam int unsigned MZP_BUILD_FLOWS1K = 4;
  localparam int unsigned MZP_BUILD_FLOWS16K = 5;
  localparam int unsigned MZP_BUILD_RULES64 = 6;
  localparam int unsigned MZP_BUILD_RULES512 = 7;
  localparam int unsigned MZP_BUILD_SMALL = 8;
  localparam int unsigned MZP_NUM_BUILDS = 9;

  function automatic mzp_cfg_t mzp_cfg_preset(int unsigned build);
    mzp_cfg_t cfg;
    cfg = MZP_CFG_DEFAULT;
    case (build)
      MZP_BUILD_IF16: cfg.num_if = 16;
      MZP_BUILD_PORTS4: cfg.num_fab_ports = 4;
      MZP_BUILD_PORTS32: cfg.num_fab_ports = 32;
      MZP_BUILD_FLOWS1K: cfg.num_flows = 1024;
      MZP_BUILD_FLOWS16K: cfg.num_flows = 16384;
      MZP_BUILD_RULES64: cfg.num_rules = 64;
      MZP_BUILD_RULES512: cfg.num_rules = 512;
      // Reduced tables for layout and for fast unit benches
      MZP_BUILD_SMALL: begin
        cfg.num_if = 16;
        cfg.num_fab_ports = 4;
        cfg.num_flows = 1024;
        cfg.num_rules = 64;
        cfg.num_chunks = 4096;
        cfg.num_desc = 4096;
        cfg.route_node_words = 4096;
        cfg.num_mc_groups = 256;
        cfg.free_cache_depth = 128;
      end
      default: ;
    endcase
    return cfg;
  endfunction

  // Field widths, sized for the largest preset
  localparam int unsigned CHUNK_W = 16;
  localparam int unsigned DESC_W = 16;
  localparam int unsigned IF_W = 8;
  localparam int unsigned PORT_W = 5;
  localparam int unsigned CLASS_W = 3;
  localparam int unsigned FLOW_W = 14;
  localparam int unsigned RULE_W = 9;
  localparam int unsigned QIDX_W = 14;
  localparam int unsigned LEN_W = 14;
  localparam int unsigned NCHUNK_W = 6;
  localparam int unsigned TS_W = 24;
  localparam int unsigned HASH_W = 12;
  localparam int unsigned MCG_W = 10;
  localparam int unsigned PQ_W = 6;
  localparam int unsigned SEQ_W = 8;
  localparam int unsigned TAG_W = 7;
  localparam int unsigned PRIO_W = 4;

  // Packet geometry in bytes
  localparam int unsigned IH_BYTES = 16;
  localparam int unsigned CHUNK_BYTES = 256;
  localparam int unsigned BEAT_BYTES = 64;
  localparam int unsigned BEATS_PER_CHUNK = 4;
  localparam int unsigned HDR_BYTES = 128;
  localparam int unsigned MAX_PKT_BYTES = 9216;
  localparam int unsigned CELL_BYTES = 64;
  localparam int unsigned SLOT_BYTES = 16;
  localparam int unsigned SLOTS_PER_CELL = 4;
  localparam int unsigned MAX_COPIES = 16;

  // Interface widths at the ports
  localparam int unsigned LINE_DATA_W = 256;
  localparam int unsigned LINE_KEEP_W = LINE_DATA_W / 8;
  localparam int unsigned PROC_DATA_W = 64;
  localparam int unsigned PROC_KEEP_W = PROC_DATA_W / 8;
  localparam int unsigned CELL_DATA_W = 512;
  localparam int unsigned CELL_HDR_W = 64;
  localparam int unsigned MEM_DATA_W = 512;
  localparam int unsigned MEM_STRB_W = MEM_DATA_W / 8;
  localparam int unsigned MEM_ADDR_W = 32;
  localparam int unsigned MEM_ID_W = 5;
  localparam int unsigned CSR_ADDR_W = 16;
  localparam int unsigned CSR_DATA_W = 32;
  localparam int unsigned TBL_DATA_W = 512;
  localparam int unsigned TBL_ADDR_W = 20;
  localparam int unsigned TBL_ID_W = 6;

  typedef logic [CHUNK_W-1:0] mzp_chunk_t;
  typedef logic [LEN_W-1:0] mzp_len_t;
  typedef logic [NCHUNK_W-1:0] mzp_nchunk_t;

  // SECDED check bits: Hamming bits plus one overall parity bit
  function automatic int unsigned mzp_ecc_bits(int unsigned data_w);
    int unsigned r;
    r = 1;
    while ((1 << r) < data_w + r + 1) r++;
    return r + 1;
  endfunction

  // Internal header
  typedef enum logic [1:0] {
    SRC_LINE   = 2'd0,
    SRC_FABRIC = 2'd1,
    SRC_PROC   = 2'd2
  } mzp_src_e;

  typedef enum logic [1:0] {
    CMD_INGRESS = 2'd0,
    CMD_EGRESS  = 2'd1,
    CMD_DIRECT  = 2'd2,
    CMD_CREDIT  = 2'd3
  } mzp_cmd_e;

  typedef struct packed {
    logic cpu;
    logic exc;
    logic rsv;
    logic mon;
    logic mc;
  } mzp_flags_t;

  // Byte k of the header is bits [8k+7:8k]; the first field listed is the most significant
  typedef struct packed {
    logic [PQ_W-1:0] credit_queue;
    logic [3:0] credit_count;
    mzp_flags_t flags;
    logic [TS_W-1:0] timestamp;
    logic [1:0] qkind;
    logic [QIDX_W-1:0] qindex;
    logic [FLOW_W-1:0] flow_id;
    logic [HASH_W-1:0] flow_hash;
    logic [CLASS_W-1:0] cls;
    logic [IF_W-1:0] out_if;
    logic [PORT_W-1:0] out_port;
    logic [IF_W-1:0] in_if;
    logic [PORT_W-1:0] in_port;
    mzp_cmd_e cmd;
    mzp_src_e src;
    logic [LEN_W-1:0] len;
  } mzp_ih_t;

  // Queue identifier
  typedef enum logic [1:0] {
    QK_VOQ  = 2'd0,
    QK_FLOW = 2'd1,
    QK_BE   = 2'd2,
    QK_PROC = 2'd3
  } mzp_qkind_e;

  typedef struct packed {
    mzp_qkind_e kind;
    logic [QIDX_W-1:0] index;
  } mzp_qid_t;

  // Fabric cell sideband header
  typedef enum logic {
    CELL_DATA = 1'b0,
    CELL_CTRL = 1'b1
  } mzp_cell_type_e;

  typedef struct packed {
    logic [37:0] rsvd;
    logic err;
    logic [1:0] sop_slot;
    logic sop;
    logic [SEQ_W-1:0] seq;
    logic [CLASS_W-1:0] cls;
    logic [PORT_W-1:0] src;
    logic [PORT_W-1:0] dst;
    mzp_cell_type_e ctype;
  } mzp_cell_hdr_t;

  // Descriptor as stored by the queue manager
  typedef struct packed {
    mzp_flags_t flags;
    logic [HASH_W-1:0] flow_hash;
    logic [FLOW_W-1:0] flow_id;
    logic [CLASS_W-1:0] cls;
    logic [IF_W-1:0] out_if;
    logic [PORT_W-1:0] out_port;
    mzp_nchunk_t nchunks;
    mzp_len_t len;
    mzp_chunk_t head;
  } mzp_desc_t;

  // Reassembly to resolution: one committed packet
  typedef struct packed {
    logic [HDR_BYTES*8-1:0] hdr;
    mzp_ih_t ih;
    mzp_chunk_t head;
    mzp_nchunk_t nchunks;
  } mzp_hdr_rec_t;

  // Buffer manager: allocation, copy counts and releases
  typedef struct packed {
    logic first;
    mzp_chunk_t prev;
  } mzp_alloc_req_t;

  typedef struct packed {
    logic ok;
    mzp_chunk_t chunk;
  } mzp_alloc_rsp_t;

  typedef struct packed {
    logic [4:0] count;
    mzp_chunk_t head;
  } mzp_count_wr_t;

  typedef struct packed {
    logic direct;
    mzp_nchunk_t nchunks;
    mzp_chunk_t head;
  } mzp_release_t;

  // Link reads from output segmentation, answered in request order
  typedef struct packed {
    logic [1:0] stream;
    mzp_chunk_t chunk;
  } mzp_link_rd_t;

  typedef struct packed {
    logic [1:0] stream;
    logic err;
    mzp_chunk_t next;
  } mzp_link_rsp_t;

  typedef struct packed {
    logic [CHUNK_W:0] free_chan1;
    logic [CHUNK_W:0] free_chan0;
  } mzp_buf_status_t;

  // Memory port requests
  typedef struct packed {
    logic [MEM_DATA_W-1:0] data;
    logic [MEM_STRB_W-1:0] strb;
    logic [1:0] beat;
    mzp_chunk_t chunk;
  } mzp_chunk_wr_t;

  typedef struct packed {
    logic [MEM_DATA_W-1:0] data;
    logic [14:0] ring_beat;
    logic chan;
  } mzp_ring_wr_t;

  typedef struct packed {
    logic err;
    logic chan;
  } mzp_wr_rsp_t;

  typedef struct packed {
    logic [1:0] last_beat;
    logic [1:0] first_beat;
    mzp_chunk_t chunk;
  } mzp_chunk_rd_t;

  typedef struct packed {
    logic [MEM_DATA_W-1:0] data;
    logic err;
    logic last;
  } mzp_rd_data_t;

  typedef struct packed {
    logic [14:0] ring_beat;
    logic chan;
  } mzp_ring_rd_t;

  typedef struct packed {
    logic [MEM_DATA_W-1:0] data;
    logic err;
    logic chan;
  } mzp_ring_data_t;

  // Read requesters of the memory port's reorder buffer
  localparam int unsigned RD_LINE = 0;
  localparam int unsigned RD_FABRIC = 1;
  localparam int unsigned RD_PROC = 2;
  localparam int unsigned NUM_RD_SRC = 3;

  // Release sources of the buffer manager
  localparam int unsigned REL_REASM = 0;
  localparam int unsigned REL_RESOLVE = 1;
  localparam int unsigned REL_QM = 2;
  localparam int unsigned REL_OSEG = 3;
  localparam int unsigned NUM_REL_SRC = 4;

  // Route lookup
  typedef enum logic [1:0] {
    RT_FORWARD = 2'd0,
    RT_DROP    = 2'd1,
    RT_PROC    = 2'd2
  } mzp_route_action_e;

  typedef struct packed {
    logic [15:0] rsvd;
    mzp_route_action_e action;
    logic [CLASS_W-1:0] cls;
    logic cls_valid;
    logic [IF_W-1:0] out_if;
    logic [PORT_W-1:0] out_port;
  } mzp_route_result_t;

  typedef struct packed {
    logic [127:0] addr;
    logic v6;
    logic [TAG_W-1:0] tag;
  } mzp_route_req_t;

  typedef struct packed {
    mzp_route_result_t result;
    logic err;
    logic hit;
    logic [TAG_W-1:0] tag;
  } mzp_route_rsp_t;

  // Flow key of the classifiers, addresses in network byte order from bit 127 down
  typedef struct packed {
    logic [127:0] src_addr;
    logic [127:0] dst_addr;
    logic [7:0] proto;
    logic [15:0] src_l4;
    logic [15:0] dst_l4;
    logic v6;
  } mzp_flow_key_t;

  // Classification action, shared by exact match entries and filter rules
  typedef enum logic [2:0] {
    ACT_FORWARD = 3'd0,
    ACT_QUEUE   = 3'd1,
    ACT_PROC    = 3'd2,
    ACT_DROP    = 3'd3,
    ACT_MCAST   = 3'd4
  } mzp_act_kind_e;

  // arg is the queue (kind in 15:14, index in 13:0) for ACT_QUEUE, the processor queue for
  // ACT_PROC and the multicast group for ACT_MCAST
  typedef struct packed {
    logic [PRIO_W-1:0] prio;
    logic cls_valid;
    logic [CLASS_W-1:0] cls;
    mzp_act_kind_e kind;
    logic [15:0] arg;
  } mzp_action_t;

  // Exact match
  typedef struct packed {
    mzp_flow_key_t key;
    logic [31:0] crc;
    logic egress;
    logic [LEN_W-1:0] len;
    logic [TAG_W-1:0] tag;
  } mzp_exact_req_t;

  typedef struct packed {
    mzp_action_t action;
    logic [FLOW_W-1:0] flow_id;
    logic err;
    logic hit;
    logic [TAG_W-1:0] tag;
  } mzp_exact_rsp_t;

  // General filter
  typedef struct packed {
    mzp_flow_key_t key;
    logic egress;
    mzp_src_e src;
    logic [PORT_W-1:0] in_port;
    logic [IF_W-1:0] in_if;
    logic [TAG_W-1:0] tag;
  } mzp_gf_req_t;

  typedef struct packed {
    mzp_action_t mon_action;
    logic [RULE_W-1:0] mon_rule;
    logic mon_hit;
    mzp_action_t excl_action;
    logic [RULE_W-1:0] excl_rule;
    logic excl_hit;
    logic err;
    logic [TAG_W-1:0] tag;
  } mzp_gf_rsp_t;

  // Multicast list entry: one copy
  typedef struct packed {
    logic [IF_W-1:0] out_if;
    logic [15:0] qid;
  } mzp_mc_copy_t;

  // Statistics event: packets and their bytes added to one unit counter in one cycle
  localparam int unsigned STAT_EVT_PKTS_W = 17;
  localparam int unsigned STAT_EVT_BYTES_W = LEN_W + 3;

  typedef struct packed {
    logic [STAT_EVT_PKTS_W-1:0]  packets;
    logic [STAT_EVT_BYTES_W-1:0] bytes;
  } mzp_stat_evt_t;

  // Queue manager
  typedef struct packed {
    mzp_desc_t desc;
    mzp_qid_t  qid;
  } mzp_enq_t;

  typedef struct packed {mzp_qid_t qid;} mzp_deq_req_t;

  // Lengths held ahead for a reserved-flow queue, the head's included
  localparam int unsigned LEN_AHEAD = 3;

  typedef struct packed {
    mzp_len_t ahead_len;
    logic ahead_valid;
    mzp_nchunk_t next_nchunks;
    mzp_len_t next_len;
    logic next_valid;
    logic err;
    mzp_desc_t desc;
    mzp_qid_t qid;
  } mzp_deq_rsp_t;

  typedef struct packed {
    mzp_len_t join_len;
    logic join_valid;
    mzp_nchunk_t head_nchunks;
    mzp_len_t head_len;
    logic nonempty;
    mzp_qid_t qid;
  } mzp_qevent_t;

  // Schedulers to output segmentation
  typedef struct packed {
    logic resume;
    logic burst_last;
    mzp_desc_t desc;
    mzp_qid_t qid;
  } mzp_seg_cmd_t;

  // Control: register bus, table window, RAM control and errors
  typedef struct packed {
    logic valid;
    logic we;
    logic [CSR_ADDR_W-1:0] addr;
    logic [CSR_DATA_W-1:0] wdata;
  } mzp_csr_req_t;

  typedef struct packed {
    logic ack;
    logic err;
    logic [CSR_DATA_W-1:0] rdata;
  } mzp_csr_rsp_t;

  typedef struct packed {
    logic we;
    logic [TBL_ID_W-1:0] table_id;
    logic [TBL_ADDR_W-1:0] addr;
    logic [TBL_DATA_W-1:0] wdata;
  } mzp_tbl_req_t;

  typedef struct packed {
    logic err;
    logic [TBL_DATA_W-1:0] rdata;
  } mzp_tbl_rsp_t;

  typedef struct packed {
    logic init_start;
    logic scrub_tick;
    logic inj_valid;
    logic [7:0] inj_ram;
    logic [23:0] inj_addr;
    logic [9:0] inj_bit0;
    logic [9:0] inj_bit1;
    logic inj_two;
  } mzp_ram_ctl_t;

  typedef struct packed {
    logic valid;
    logic uncorr;
    logic [23:0] addr;
  } mzp_ram_err_t;

  // Register map: one 4 KiB block per unit
  localparam logic [3:0] CSR_BLK_CTRL = 4'h0;
  localparam logic [3:0] CSR_BLK_REASM = 4'h1;
  localparam logic [3:0] CSR_BLK_BUFMGR = 4'h2;
  localparam logic [3:0] CSR_BLK_MEMPORT = 4'h3;
  localparam logic [3:0] CSR_BLK_ROUTE = 4'h4;
  localparam logic [3:0] CSR_BLK_EXACT = 4'h5;
  localparam logic [3:0] CSR_BLK_GFILTER = 4'h6;
  localparam logic [3:0] CSR_BLK_RESOLVE = 4'h7;
  localparam logic [3:0] CSR_BLK_QM = 4'h8;
  localparam logic [3:0] CSR_BLK_LINESCHED = 4'h9;
  localparam logic [3:0] CSR_BLK_FABSCHED = 4'hA;
  localparam logic [3:0] CSR_BLK_OSEG = 4'hB;
  localparam logic [3:0] CSR_BLK_STATS = 4'hC;

  // Table identifiers of the indirect window
  localparam logic [TBL_ID_W-1:0] TBL_ROUTE_ROOT4 = 6'd0;
  localparam logic [TBL_ID_W-1:0] TBL_ROUTE_ROOT6 = 6'd1;
  localparam logic [TBL_ID_W-1:0] TBL_ROUTE_BANK0 = 6'd2;
  localparam logic [TBL_ID_W-1:0] TBL_ROUTE_RESULT = 6'd8;
  localparam logic [TBL_ID_W-1:0] TBL_QM_QCFG = 6'd16;
  localparam logic [TBL_ID_W-1:0] TBL_EXACT_BASE = 6'd24;
  localparam logic [TBL_ID_W-1:0] TBL_GFILTER_BASE = 6'd32;
  localparam logic [TBL_ID_W-1:0] TBL_GFILTER_SWAP = 6'd47;
  localparam logic [TBL_ID_W-1:0] TBL_RESOLVE_BASE = 6'd48;
  localparam logic [TBL_ID_W-1:0] TBL_SCHED_BASE = 6'd56;
  localparam logic [TBL_ID_W-1:0] TBL_FABSCHED_BASE = 6'd60;

  // Table owners on the window
  localparam int unsigned TBL_OWN_ROUTE = 0;
  localparam int unsigned TBL_OWN_QM = 1;
  localparam int unsigned TBL_OWN_EXACT = 2;
  localparam int unsigned TBL_OWN_GFILTER = 3;
  localparam int unsigned TBL_OWN_RESOLVE = 4;
  localparam int unsigned TBL_OWN_SCHED = 5;
  localparam int unsigned TBL_OWN_FABSCHED = 6;
  localparam int unsigned NUM_TBL_OWN = 7;

  // RAM identifiers for error injection and the error collector
  localparam int unsigned NUM_RAM_IDS = 128;
  localparam int unsigned RAM_ERR_ADDR_W = 23;
  localparam int unsigned RAMID_REASM_BASE = 0;
  localparam int unsigned RAMID_BUFMGR_BASE = 8;
  localparam int unsigned RAMID_MEMPORT_BASE = 14;
  localparam int unsigned RAMID_ROUTE_BASE = 16;
  localparam int unsigned RAMID_EXACT_BASE = 26;
  localparam int unsigned RAMID_GFILTER_BASE = 32;
  localparam int unsigned RAMID_RESOLVE_BASE = 38;
  localparam int unsigned RAMID_QM_BASE = 42;
  localparam int unsigned RAMID_LINESCHED_BASE = 48;
  localparam int unsigned RAMID_FABSCHED_BASE = 54;
  localparam int unsigned RAMID_OSEG_BASE = 56;
  localparam int unsigned RAMID_STATS_BASE = 60;
  localparam int unsigned RAMID_REASM_EXT_BASE = 64;
  localparam int unsigned RAMID_QM_EXT_BASE = 68;
  localparam int unsigned RAMID_LINESCHED_EXT_BASE = 72;
  localparam int unsigned RAMID_FABSCHED_EXT_BASE = 80;

  // Interrupt status bits
  localparam int unsigned IRQ_INIT_DONE = 0;
  localparam int unsigned IRQ_ECC_CORR = 1;
  localparam int unsigned IRQ_ECC_UNCORR = 2;
  localparam int unsigned IRQ_REASM_DROP = 3;
  localparam int unsigned IRQ_BUF_LEAK = 4;
  localparam int unsigned IRQ_MEM_ERR = 5;
  localparam int unsigned IRQ_ROUTE_ERR = 6;
  localparam int unsigned IRQ_QM_ERR = 7;
  localparam int unsigned IRQ_QM_DROP = 8;
  localparam int unsigned IRQ_TBL_DONE = 9;
  localparam int unsigned IRQ_OSEG_ERR = 10;
  localparam int unsigned NUM_IRQ = 16;

endpackage
