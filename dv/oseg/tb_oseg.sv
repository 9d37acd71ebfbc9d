// Output segmentation testbench

module tb_oseg;

  import mzp_pkg::*;
  import oseg_tb_pkg::*;

  localparam mzp_cfg_t CFG = MZP_CFG_DEFAULT;
  localparam int NUM_PORTS = CFG.num_fab_ports;
  localparam int NUM_VOQ = NUM_PORTS * CFG.num_classes;
  localparam int NUM_ST = NUM_RD_SRC;
  localparam int NUM_RAMS = 4;
  localparam int PORT_ID = 9;
  localparam int WATCHDOG = 20000;
  localparam int LINE_TARGET_X100 = 416;
  localparam int FAB_TARGET_X100 = 95;
  localparam logic [15:0] CSR_BASE = 16'hB000;
  localparam int REG_PORT_ID = 'h000;
  localparam int REG_COUNTER0 = 'h010;

  // Counters in register order
  localparam int CNT_LINE_PKTS = 0;
  localparam int CNT_LINE_BEATS = 1;
  localparam int CNT_LINE_ERRORS = 2;
  localparam int CNT_PROC_PKTS = 3;
  localparam int CNT_PROC_BEATS = 4;
  localparam int CNT_PROC_ERRORS = 5;
  localparam int CNT_FAB_PKTS = 6;
  localparam int CNT_FAB_CELLS = 7;
  localparam int CNT_FAB_ERRORS = 8;
  localparam int CNT_CTRL_CELLS = 9;
  localparam int CNT_PARKS = 10;
  localparam int CNT_PARK_LOST = 11;
  localparam int NUM_COUNTERS = 12;

  // RAMs of the unit and the first Hamming bit of their codewords
  localparam int RAM_PARK = 0;
  localparam int RAM_JOBS = 3;
  localparam int PARK_DATA_W = $bits(mzp_oseg_pkg::park_word_t);
  localparam int JOB_DATA_W = $bits(mzp_oseg_pkg::fab_job_t);
  localparam int JOB_QUEUE_DEPTH = 32;
  localparam int JOB_PREFETCH = 2;

  typedef struct {
    logic [LINE_DATA_W-1:0] data;
    logic [LINE_KEEP_W-1:0] keep;
    bit last;
    bit user;
    logic [IF_W-1:0] tid;
    int head;
  } line_beat_t;

  typedef struct {
    logic [PROC_DATA_W-1:0] data;
    logic [PROC_KEEP_W-1:0] keep;
    bit last;
    bit user;
    int head;
  } proc_beat_t;

  // One fabric copy as the receiver expects it
  class FabCopy;
    int voq;
    int head;
    int nchunks;
    int total;
    int first_bad_beat;
    bit burst_last;
    bit next_same;
    bit parked;
    bit lost;
    byte unsigned bytes[];
  endclass

  typedef struct {
    int due;
    int dst;
    bit preset;
  } credit_t;

  typedef struct {
    int due;
    mzp_deq_rsp_t rsp;
  } qm_rsp_t;

  typedef struct {
    int due;
    logic [MEM_DATA_W-1:0] data;
    bit err;
    bit last;
  } mem_beat_t;

  typedef struct {
    int due;
    int stream;
    int next;
  } link_rsp_t;

  // Clock, reset and the device
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic run = 1'b0;
  always #5 clk = ~clk;

  mzp_ram_ctl_t ram_ctl;
  mzp_ram_err_t [NUM_RAMS-1:0] ram_err;
  logic init_done;
  mzp_csr_req_t csr_req;
  mzp_csr_rsp_t csr_rsp;
  logic [NUM_IRQ-1:0] irq_evt;

  logic line_cmd_valid;
  logic line_cmd_ready;
  mzp_seg_cmd_t line_cmd;
  logic proc_cmd_valid;
  logic proc_cmd_ready;
  mzp_seg_cmd_t proc_cmd;
  logic fab_cmd_valid;
  logic fab_cmd_ready;
  mzp_seg_cmd_t fab_cmd;
  logic [NUM_PORTS-1:0] dst_credit_ok;
  logic [NUM_PORTS-1:0] ctrl_credit_ok;
  logic [NUM_VOQ-1:0] voq_parked;
  logic ctrl_keep;
  logic fab_ctrl_valid;
  logic fab_ctrl_ready;
  logic [CELL_HDR_W-1:0] fab_ctrl_hdr;
  logic [CELL_DATA_W-1:0] fab_ctrl_data;
  logic link_rd_valid;
  logic link_rd_ready;
  mzp_link_rd_t link_rd;
  logic link_rsp_valid;
  mzp_link_rsp_t link_rsp;
  logic [NUM_ST-1:0] chunk_rd_valid;
  logic [NUM_ST-1:0] chunk_rd_ready;
  mzp_chunk_rd_t chunk_rd[NUM_ST];
  logic [NUM_ST-1:0] rd_data_valid;
  logic [NUM_ST-1:0] rd_data_ready;
  mzp_rd_data_t rd_data[NUM_ST];
  logic rel_valid;
  logic rel_ready;
  mzp_release_t rel;
  logic line_tx_tvalid;
  logic line_tx_tready;
  logic [LINE_DATA_W-1:0] line_tx_tdata;
  logic [LINE_KEEP_W-1:0] line_tx_tkeep;
  logic line_tx_tlast;
  logic [IF_W-1:0] line_tx_tid;
  logic line_tx_tuser;
  logic proc_tx_tvalid;
  logic proc_tx_tready;
  logic [PROC_DATA_W-1:0] proc_tx_tdata;
  logic [PROC_KEEP_W-1:0] proc_tx_tkeep;
  logic proc_tx_tlast;
  logic proc_tx_tuser;
  logic fab_tx_valid;
  logic [CELL_HDR_W-1:0] fab_tx_hdr;
  logic [CELL_DATA_W-1:0] fab_tx_data;
  logic fab_tx_credit_valid;
  logic [PORT_W-1:0] fab_tx_credit_dst;

  // Fabric commands from the bench's model or from the fabric scheduler
  bit use_sched;
  logic model_cmd_valid;
  mzp_seg_cmd_t model_cmd;
  logic sched_cmd_valid;
  mzp_seg_cmd_t sched_cmd;
  logic sched_evt_valid;
  logic sched_evt_ready;
  mzp_qevent_t sched_evt;
  logic sched_deq_valid;
  logic sched_deq_ready;
  mzp_deq_req_t sched_deq;
  logic sched_rsp_valid;
  mzp_deq_rsp_t sched_rsp;
  mzp_ram_err_t [3:0] sched_ram_err;
  logic sched_init_done;
  mzp_csr_rsp_t sched_csr_rsp;
  logic [NUM_IRQ-1:0] sched_irq_evt;

  assign fab_cmd_valid = use_sched ? sched_cmd_valid : model_cmd_valid;
  assign fab_cmd = use_sched ? sched_cmd : model_cmd;

  mzp_fabsched #(
      .CFG(CFG)
  ) u_sched (
      .clk           (clk),
      .rst_n         (rst_n),
      .run           (run && use_sched),
      .ram_ctl       (ram_ctl),
      .ram_err       (sched_ram_err),
      .init_done     (sched_init_done),
      .csr_req       (csr_req),
      .csr_rsp       (sched_csr_rsp),
      .irq_evt       (sched_irq_evt),
      .tbl_req_valid   (1'b0),
      .tbl_req_ready   (),
      .tbl_req         ('0),
      .tbl_rsp_valid   (),
      .tbl_rsp         (),
      .tbl_barrier_req (1'b0),
      .tbl_barrier_done(),
      .evt_valid     (sched_evt_valid),
      .evt_ready     (sched_evt_ready),
      .evt           (sched_evt),
      .deq_valid     (sched_deq_valid),
      .deq_ready     (sched_deq_ready),
      .deq           (sched_deq),
      .rsp_valid     (sched_rsp_valid),
      .rsp           (sched_rsp),
      .cmd_valid     (sched_cmd_valid),
      .cmd_ready     (fab_cmd_ready && use_sched),
      .cmd           (sched_cmd),
      .dst_credit_ok (dst_credit_ok),
      .voq_parked    (voq_parked),
      .ctrl_keep     (),
      .ctrl_credit_ok(ctrl_credit_ok),
      .backlog_valid (1'b0),
      .backlog_voq   ('0),
      .backlog_bytes ('0),
      .ctrl_rx_valid (1'b0),
      .ctrl_rx_hdr   ('0),
      .ctrl_rx_data  ('0),
      .ctrl_tx_valid (),
      .ctrl_tx_ready (1'b0),
      .ctrl_tx_hdr   (),
      .ctrl_tx_data  ()
  );

  mzp_stat_evt_t stat_line_err;
  mzp_stat_evt_t stat_proc_err;
  mzp_stat_evt_t stat_fab_err;
  mzp_stat_evt_t stat_park_lost;
  int stat_count[NUM_COUNTERS];
  longint stat_bytes[NUM_COUNTERS];

  mzp_oseg #(
      .CFG(CFG)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .run                (run),
      .ram_ctl            (ram_ctl),
      .ram_err            (ram_err),
      .init_done          (init_done),
      .csr_req            (csr_req),
      .csr_rsp            (csr_rsp),
      .irq_evt            (irq_evt),
      .line_cmd_valid     (line_cmd_valid),
      .line_cmd_ready     (line_cmd_ready),
      .line_cmd           (line_cmd),
      .proc_cmd_valid     (proc_cmd_valid),
      .proc_cmd_ready     (proc_cmd_ready),
      .proc_cmd           (proc_cmd),
      .fab_cmd_valid      (fab_cmd_valid),
      .fab_cmd_ready      (fab_cmd_ready),
      .fab_cmd            (fab_cmd),
      .dst_credit_ok      (dst_credit_ok),
      .ctrl_credit_ok     (ctrl_credit_ok),
      .voq_parked         (voq_parked),
      .ctrl_keep          (ctrl_keep),
      .fab_ctrl_valid     (fab_ctrl_valid),
      .fab_ctrl_ready     (fab_ctrl_ready),
      .fab_ctrl_hdr       (fab_ctrl_hdr),
      .fab_ctrl_data      (fab_ctrl_data),
      .link_rd_valid      (link_rd_valid),
      .link_rd_ready      (link_rd_ready),
      .link_rd            (link_rd),
      .link_rsp_valid     (link_rsp_valid),
      .link_rsp           (link_rsp),
      .chunk_rd_valid     (chunk_rd_valid),
      .chunk_rd_ready     (chunk_rd_ready),
      .chunk_rd           (chunk_rd),
      .rd_data_valid      (rd_data_valid),
      .rd_data_ready      (rd_data_ready),
      .rd_data            (rd_data),
      .rel_valid          (rel_valid),
      .rel_ready          (rel_ready),
      .rel                (rel),
      .line_tx_tvalid     (line_tx_tvalid),
      .line_tx_tready     (line_tx_tready),
      .line_tx_tdata      (line_tx_tdata),
      .line_tx_tkeep      (line_tx_tkeep),
      .line_tx_tlast      (line_tx_tlast),
      .line_tx_tid        (line_tx_tid),
      .line_tx_tuser      (line_tx_tuser),
      .proc_tx_tvalid     (proc_tx_tvalid),
      .proc_tx_tready     (proc_tx_tready),
      .proc_tx_tdata      (proc_tx_tdata),
      .proc_tx_tkeep      (proc_tx_tkeep),
      .proc_tx_tlast      (proc_tx_tlast),
      .proc_tx_tuser      (proc_tx_tuser),
      .fab_tx_valid       (fab_tx_valid),
      .fab_tx_hdr         (fab_tx_hdr),
      .fab_tx_data        (fab_tx_data),
      .fab_tx_credit_valid(fab_tx_credit_valid),
      .fab_tx_credit_dst  (fab_tx_credit_dst),
      .stat_line_err      (stat_line_err),
      .stat_proc_err      (stat_proc_err),
      .stat_fab_err       (stat_fab_err),
      .stat_park_lost     (stat_park_lost)
  );

  // Add up the bad packets that the unit reports to the statistics engine, in the slots of the
  // retired registers
  always @(posedge clk) begin
    if (rst_n) begin
      stat_count[CNT_LINE_ERRORS] += int'(stat_line_err.packets);
      stat_count[CNT_PROC_ERRORS] += int'(stat_proc_err.packets);
      stat_count[CNT_FAB_ERRORS] += int'(stat_fab_err.packets);
      stat_count[CNT_PARK_LOST] += int'(stat_park_lost.packets);
      stat_bytes[CNT_LINE_ERRORS] += longint'(stat_line_err.bytes);
      stat_bytes[CNT_PROC_ERRORS] += longint'(stat_proc_err.bytes);
      stat_bytes[CNT_FAB_ERRORS] += longint'(stat_fab_err.bytes);
      stat_bytes[CNT_PARK_LOST] += longint'(stat_park_lost.bytes);
    end
  end

  // Test settings
  string test_name;
  int seed;
  int num_line;
  int num_proc;
  int num_fab;
  int copy_percent;
  int err_percent;
  int line_ready_percent;
  int proc_ready_percent;
  int rel_ready_percent;
  int mem_ready_percent;
  int ctrl_percent;
  int small_percent;
  int line_len_fixed;
  int init_credits;
  int stall_dst;
  int stall_start_cmds;
  int stall_cycles;
  int fab_gap_percent;
  int inject_period;
  int fab_ports_used;
  int credit_delay;
  int credit_percent;
  int fab_target_x100;
  int stall_init_credits;
  int drip_credits;
  bit check_others;
  bit measure_line;
  bit measure_fab;

  // Injections of double-bit errors and what they are expected to cause
  typedef struct {
    int ram;
    int addr;
  } inject_t;
  inject_t inject_q[$];
  int uncorr_seen[NUM_RAMS];
  int uncorr_expected[NUM_RAMS];
  bit lost_pending[NUM_VOQ];
  int lost_target;
  int lost_planned;
  int park_lost_expected;
  bit mem_hold;
  int queue_test_packets;

  // Bench state
  int cycle;
  int errors;
  int last_progress;
  bit started;
  bit ctrl_stopped;

  // DRAM, links and injected read errors
  byte unsigned dram[POOL_CHUNKS*256];
  int link_next[POOL_CHUNKS];
  bit bad_beat[POOL_CHUNKS*4];
  int next_free[2];
  Packet packets[int];

  // Command queues, one per stream, and the fabric VOQs
  mzp_seg_cmd_t line_q[$];
  mzp_seg_cmd_t proc_q[$];
  mzp_seg_cmd_t fab_q[NUM_VOQ][$];
  int fab_queued;

  // Queue manager model in front of the fabric scheduler
  qm_rsp_t qm_q[$];
  mzp_qevent_t qm_evt_q[$];
  bit qm_announced[NUM_VOQ];
  bit qm_flush_after[int];
  bit qm_flush_next[NUM_VOQ];
  int sched_inflight;
  int fab_flushed;

  // Expected outputs
  line_beat_t line_exp[$];
  proc_beat_t proc_exp[$];
  FabCopy fab_pending[NUM_VOQ][$];
  FabCopy fab_cur[NUM_VOQ];
  int fab_pos[NUM_VOQ];
  int fab_seq[NUM_VOQ];
  FabCopy fab_last_accepted;
  FabCopy fab_accepted[$];
  logic [CELL_HDR_W+CELL_DATA_W-1:0] ctrl_exp[$];
  int completed[int];
  int commands_total;
  int releases_total;

  // Model counters
  int model_count[NUM_COUNTERS];
  longint model_bad_bytes[NUM_COUNTERS];

  // Credits
  credit_t credit_list[$];
  credit_t credit_held[$];
  int granted[NUM_PORTS];
  int sent[NUM_PORTS];

  // Kept credits: a return since the last control cell to a port, and the probe of the stalled port
  bit refilled[NUM_PORTS];
  int keep_takes;
  int keep_probe;
  longint keep_probe_at;
  longint waiting_since;
  int stall_from;
  int stall_until;
  int stall_other_cells;
  int parks_seen;
  int parks_of[NUM_VOQ];
  logic [NUM_VOQ-1:0] parked_prev;

  // Memory port and link models
  mem_beat_t mem_q[NUM_ST][$];
  int mem_reserved[NUM_ST];
  int mem_last_due[NUM_ST];
  int mem_share[NUM_ST];
  link_rsp_t link_q[$];

  // Line throughput
  int line_first_cycle;
  int line_last_cycle;
  int line_packets_seen;
  int fab_first_cycle;
  int fab_last_cycle;
  int fab_cells_seen;
  int fab_beats_read;
  int data_cells_seen;
  bit credits_granted;

  function automatic void fail(string reason);
    errors++;
    $display("FAIL oseg_%s: %s (cycle %0d)", test_name, reason, cycle);
    $fatal(1, "check failed");
  endfunction

  // Build a packet in DRAM with a chain that alternates channels
  function automatic Packet make_packet(int len);
    Packet packet;
    int channel;
    int nbeats;
    packet = new();
    packet.id = packets.num();
    packet.len = len;
    channel = $urandom_range(1);
    for (int i = 0; i < packet.nchunks(); i++) begin
      if (next_free[channel] >= POOL_CHUNKS) $fatal(1, "chunk pool exhausted");
      packet.chunks.push_back(next_free[channel]);
      next_free[channel] += 2;
      channel ^= 1;
    end
    packet.stored = new[packet.stored_bytes()];
    for (int k = 0; k < packet.stored_bytes(); k++) packet.stored[k] = 8'($urandom);
    packet.stored[0] = len[7:0];
    packet.stored[1] = {packet.stored[1][7:6], 6'(len >> 8)};
    for (int i = 0; i < packet.nchunks(); i++) begin
      int chunk;
      chunk = packet.chunks[i];
      for (int k = 0; k < 256; k++) begin
        int offset;
        offset = i * 256 + k;
        dram[chunk*256+k] = (offset < packet.stored_bytes()) ? packet.stored[offset] :
            8'($urandom_range(255, 1));
      end
      link_next[chunk] = (i + 1 < packet.nchunks()) ? packet.chunks[i+1] :
          $urandom_range(POOL_CHUNKS - 1);
    end
    nbeats = (packet.stored_bytes() + 63) / 64;
    packet.first_bad_beat = -1;
    if ($urandom_range(99) < err_percent) begin
      int beat;
      beat = $urandom_range(nbeats - 1);
      bad_beat[packet.chunks[beat/4]*4+beat%4] = 1'b1;
      packet.first_bad_beat = beat;
    end
    packets[packet.chunks[0]] = packet;
    return packet;
  endfunction

  function automatic int random_len();
    if (line_len_fixed != 0) return line_len_fixed;
    if ($urandom_range(99) < small_percent) return $urandom_range(300, 20);
    if ($urandom_range(99) < 70) return $urandom_range(2000, 300);
    return $urandom_range(9216, 2000);
  endfunction

  function automatic mzp_seg_cmd_t make_cmd(Packet packet, mzp_qkind_e kind, int index, int dst,
                                            int cls);
    mzp_seg_cmd_t command;
    command = '0;
    command.desc.flags = 5'($urandom);
    command.desc.flow_hash = 12'($urandom);
    command.desc.flow_id = 14'($urandom);
    command.desc.cls = 3'(cls);
    command.desc.out_if = 8'($urandom);
    command.desc.out_port = 5'(dst);
    command.desc.nchunks = 6'(packet.nchunks());
    command.desc.len = 14'(packet.len);
    command.desc.head = 16'(packet.chunks[0]);
    command.qid.kind = kind;
    command.qid.index = 14'(index);
    return command;
  endfunction

  // Predict line beats: the datagram without its IH, cut at 32 bytes
  function automatic void predict_line(mzp_seg_cmd_t command);
    Packet packet;
    int nbeats;
    packet = packets[int'(command.desc.head)];
    nbeats = (packet.len + 31) / 32;
    for (int b = 0; b < nbeats; b++) begin
      line_beat_t beat;
      beat.data = '0;
      beat.keep = '0;
      for (int k = 0; k < 32; k++) begin
        if (b * 32 + k < packet.len) begin
          beat.data[8*k+:8] = packet.stored[16+b*32+k];
          beat.keep[k] = 1'b1;
        end
      end
      beat.last = (b == nbeats - 1);
      beat.user = beat.last && (packet.first_bad_beat >= 0);
      beat.tid  = command.desc.out_if;
      beat.head = packet.chunks[0];
      line_exp.push_back(beat);
    end
    model_count[CNT_LINE_PKTS]++;
    model_count[CNT_LINE_BEATS] += nbeats;
    if (packet.first_bad_beat >= 0) begin
      model_count[CNT_LINE_ERRORS]++;
      model_bad_bytes[CNT_LINE_ERRORS] += packet.len;
    end
  endfunction

  // Predict processor beats: rebuilt IH and datagram, cut at 8 bytes
  function automatic void predict_proc(mzp_seg_cmd_t command);
    Packet packet;
    byte unsigned bytes[];
    int nbeats;
    packet = packets[int'(command.desc.head)];
    bytes  = outgoing_bytes(packet, command.desc, command.qid, 1'b0);
    nbeats = (bytes.size() + 7) / 8;
    for (int b = 0; b < nbeats; b++) begin
      proc_beat_t beat;
      beat.data = '0;
      beat.keep = '0;
      for (int k = 0; k < 8; k++) begin
        if (b * 8 + k < bytes.size()) begin
          beat.data[8*k+:8] = bytes[b*8+k];
          beat.keep[k] = 1'b1;
        end
      end
      beat.last = (b == nbeats - 1);
      beat.user = beat.last && (packet.first_bad_beat >= 0);
      beat.head = packet.chunks[0];
      proc_exp.push_back(beat);
    end
    model_count[CNT_PROC_PKTS]++;
    model_count[CNT_PROC_BEATS] += nbeats;
    if (packet.first_bad_beat >= 0) begin
      model_count[CNT_PROC_ERRORS]++;
      model_bad_bytes[CNT_PROC_ERRORS] += bytes.size();
    end
  endfunction

  // Record a fabric command in the receiver's expectation
  function automatic void predict_fab(mzp_seg_cmd_t command, bit follow);
    FabCopy copy;
    Packet packet;
    int voq;
    voq = int'(command.qid.index);
    if (fab_last_accepted != null) begin
      fab_last_accepted.next_same = !command.resume && !follow && (fab_last_accepted.voq == voq);
    end
    fab_last_accepted = null;
    if (command.resume) return;
    packet = packets[int'(command.desc.head)];
    copy = new();
    copy.voq = voq;
    copy.head = packet.chunks[0];
    copy.nchunks = packet.nchunks();
    copy.total = packet.stored_bytes();
    copy.first_bad_beat = packet.first_bad_beat;
    copy.burst_last = command.burst_last;
    copy.parked = follow;
    copy.bytes = outgoing_bytes(packet, command.desc, command.qid, 1'b1);
    fab_pending[voq].push_back(copy);
    if (mem_hold) fab_accepted.push_back(copy);
    if (!follow) fab_last_accepted = copy;
    model_count[CNT_FAB_PKTS]++;
    if (packet.first_bad_beat >= 0) begin
      model_count[CNT_FAB_ERRORS]++;
      model_bad_bytes[CNT_FAB_ERRORS] += packet.len;
    end
  endfunction

  // Check one fabric cell against the receiver's rules
  function automatic void check_cell(logic [CELL_HDR_W-1:0] hdr_bits, logic [CELL_DATA_W-1:0] data);
    mzp_cell_hdr_t hdr;
    int voq;
    bit padding;
    bit started_here;
    bit any_data;
    bit exp_err;
    FabCopy last_done;
    hdr = mzp_cell_hdr_t'(hdr_bits);
    if (int'(hdr.dst) >= NUM_PORTS) begin
      fail($sformatf("cell to port %0d out of range", hdr.dst));
      return;
    end
    sent[hdr.dst]++;
    if (sent[hdr.dst] > granted[hdr.dst]) begin
      fail($sformatf(
           "cell to port %0d without credit (%0d sent, %0d granted)",
           hdr.dst,
           sent[hdr.dst],
           granted[hdr.dst]
           ));
    end
    if (hdr.ctype == CELL_CTRL) begin
      if (ctrl_exp.size() == 0) fail("unexpected control cell");
      else if (ctrl_exp.pop_front() != {hdr_bits, data}) fail("control cell changed");
      return;
    end
    if (cycle >= stall_from + 200 && cycle < stall_until && int'(hdr.dst) != stall_dst) begin
      stall_other_cells++;
    end
    data_cells_seen++;
    voq = int'(hdr.dst) * CFG.num_classes + int'(hdr.cls);
    if (hdr.src != PORT_W'(PORT_ID)) fail($sformatf("cell source %0d", hdr.src));
    if (hdr.rsvd != '0) fail("reserved header bits set");
    if (hdr.seq != SEQ_W'(fab_seq[voq])) begin
      fail($sformatf("VOQ %0d sequence %0d, expected %0d", voq, hdr.seq, SEQ_W'(fab_seq[voq])));
    end
    fab_seq[voq]++;
    padding = 1'b0;
    started_here = 1'b0;
    any_data = 1'b0;
    exp_err = 1'b0;
    last_done = null;

    // End a lost copy at its park, which is on a cell boundary, once the next packet starts
    if (fab_cur[voq] != null && fab_cur[voq].lost && hdr.sop && hdr.sop_slot == '0) begin
      fab_cur[voq] = null;
    end

    for (int slot = 0; slot < SLOTS_PER_CELL; slot++) begin
      logic [127:0] quad;
      quad = data[128*slot+:128];
      if (fab_cur[voq] == null && hdr.sop && int'(hdr.sop_slot) == slot && !started_here) begin
        if (padding) fail($sformatf("VOQ %0d packet starts after padding", voq));
        if (fab_pending[voq].size() == 0) begin
          fail($sformatf("VOQ %0d unexpected packet start", voq));
          return;
        end
        fab_cur[voq] = fab_pending[voq].pop_front();
        fab_pos[voq] = 0;
        started_here = 1'b1;
      end
      if (fab_cur[voq] != null) begin
        FabCopy copy;
        copy = fab_cur[voq];
        if (padding) fail($sformatf("VOQ %0d data after padding", voq));
        for (int k = 0; k < 16; k++) begin
          int offset;
          byte unsigned expected;
          offset   = fab_pos[voq] + k;
          expected = (offset < copy.total) ? copy.bytes[offset] : 8'h00;
          if (quad[8*k+:8] != expected) begin
            fail($sformatf(
                 "VOQ %0d head %0d byte %0d is %02x, expected %02x",
                 voq,
                 copy.head,
                 offset,
                 quad[8*k+:8],
                 expected
                 ));
            break;
          end
        end
        if (copy.first_bad_beat >= 0 && fab_pos[voq] / 64 >= copy.first_bad_beat) exp_err = 1'b1;
        any_data = 1'b1;
        fab_pos[voq] += 16;
        if (fab_pos[voq] >= copy.total) begin
          completed[copy.head]++;
          last_done = copy;
          fab_cur[voq] = null;
        end
      end else begin
        if (quad != '0) fail($sformatf("VOQ %0d padding not zero in slot %0d", voq, slot));
        if (!padding && last_done != null && !started_here && last_done.next_same &&
            !last_done.burst_last && !last_done.parked) begin
          fail($sformatf("VOQ %0d cell closed inside a burst", voq));
        end
        padding = 1'b1;
      end
    end
    if (hdr.sop && !started_here) fail($sformatf("VOQ %0d sop without a packet start", voq));
    if (!any_data) fail($sformatf("VOQ %0d cell carries no data", voq));
    if (hdr.err != exp_err)
      fail($sformatf("VOQ %0d cell err %0d, expected %0d", voq, hdr.err, exp_err));
    model_count[CNT_FAB_CELLS]++;
  endfunction

  // Clock-edge bookkeeping
  always @(posedge clk) begin
    if (rst_n) cycle <= cycle + 1;
  end

  // Memory port model: landing space, in-order data with random latency, injected errors
  always @(posedge clk) begin
    for (int s = 0; s < NUM_ST; s++) begin
      if (chunk_rd_valid[s] && chunk_rd_ready[s]) begin
        int first;
        int last;
        int due;
        first = int'(chunk_rd[s].first_beat);
        last  = int'(chunk_rd[s].last_beat);
        due   = cycle + $urandom_range(60, 20);
        if (due < mem_last_due[s]) due = mem_last_due[s];
        mem_last_due[s] = due;
        if (last < first) fail("chunk read with last beat before first");
        for (int b = first; b <= last; b++) begin
          mem_beat_t beat;
          for (int k = 0; k < 64; k++) beat.data[8*k+:8] = dram[int'(chunk_rd[s].chunk)*256+b*64+k];
          beat.err  = bad_beat[int'(chunk_rd[s].chunk)*4+b];
          beat.last = (b == last);
          beat.due  = due;
          mem_q[s].push_back(beat);
        end
        mem_reserved[s] += last - first + 1;
      end
      if (rd_data_valid[s] && rd_data_ready[s]) begin
        if (s == RD_FABRIC) fab_beats_read++;
        void'(mem_q[s].pop_front());
        mem_reserved[s]--;
      end
      chunk_rd_ready[s] <= started && ($urandom_range(
          99
      ) < mem_ready_percent) && (mem_reserved[s] + 4 <= mem_share[s]);
      if (mem_q[s].size() > 0 && mem_q[s][0].due <= cycle && !mem_hold) begin
        rd_data_valid[s] <= 1'b1;
        rd_data[s].data  <= mem_q[s][0].data;
        rd_data[s].err   <= mem_q[s][0].err;
        rd_data[s].last  <= mem_q[s][0].last;
      end else begin
        rd_data_valid[s] <= 1'b0;
      end
    end
  end

  // Buffer manager link reads: in order, one to four cycles
  always @(posedge clk) begin
    link_rsp_t response;
    if (link_rd_valid && link_rd_ready) begin
      response.due = cycle + $urandom_range(3, 1);
      if (link_q.size() > 0 && response.due <= link_q[$].due) response.due = link_q[$].due + 1;
      response.stream = int'(link_rd.stream);
      response.next   = link_next[int'(link_rd.chunk)];
      link_q.push_back(response);
    end
    link_rd_ready  <= started && ($urandom_range(99) < 90);
    link_rsp_valid <= 1'b0;
    if (link_q.size() > 0 && link_q[0].due <= cycle) begin
      response = link_q.pop_front();
      link_rsp_valid  <= 1'b1;
      link_rsp.stream <= 2'(response.stream);
      link_rsp.next   <= 16'(response.next);
      link_rsp.err    <= 1'b0;
    end
  end

  // Line and processor schedulers
  always @(posedge clk) begin
    if (started) begin
      if (line_cmd_valid && line_cmd_ready) begin
        predict_line(line_cmd);
        commands_total++;
      end
      if (!line_cmd_valid || line_cmd_ready) begin
        if (started && line_q.size() > 0 && (measure_line || $urandom_range(99) < 80)) begin
          line_cmd <= line_q.pop_front();
          line_cmd_valid <= 1'b1;
        end else begin
          line_cmd_valid <= 1'b0;
        end
      end
      if (proc_cmd_valid && proc_cmd_ready) begin
        predict_proc(proc_cmd);
        commands_total++;
      end
      if (!proc_cmd_valid || proc_cmd_ready) begin
        if (started && proc_q.size() > 0 && $urandom_range(99) < 70) begin
          proc_cmd <= proc_q.pop_front();
          proc_cmd_valid <= 1'b1;
        end else begin
          proc_cmd_valid <= 1'b0;
        end
      end
    end
  end

  // Fabric scheduler: bursts per VOQ under credit, resumes for parked VOQs
  int burst_voq = -1;
  int burst_left = 0;
  int resume_hold[NUM_VOQ];
  always @(posedge clk) begin
    bit accepted;
    accepted = started && fab_cmd_valid && fab_cmd_ready;
    if (accepted) begin
      predict_fab(fab_cmd, !fab_cmd.resume && voq_parked[int'(fab_cmd.qid.index)]);
      if (fab_cmd.resume && lost_pending[int'(fab_cmd.qid.index)]) begin
        lose_parked(int'(fab_cmd.qid.index));
      end
      if (fab_cmd.resume) resume_hold[int'(fab_cmd.qid.index)] = 6;
      else commands_total++;
      if (use_sched && !fab_cmd.resume) sched_inflight--;
    end
    for (int v = 0; v < NUM_VOQ; v++) if (resume_hold[v] > 0) resume_hold[v]--;
    if (started && !use_sched && (!fab_cmd_valid || accepted)) begin
      int pick;
      pick = -1;
      model_cmd_valid <= 1'b0;
      if (started && (!measure_fab || credits_granted) && $urandom_range(
              99
          ) >= fab_gap_percent) begin
        // Resume a parked VOQ whose destination has credit again
        for (int v = 0; v < NUM_VOQ && pick < 0; v++) begin
          if (voq_parked[v] && resume_hold[v] == 0 && dst_credit_ok[v/CFG.num_classes]) pick = v;
        end
        if (pick >= 0) begin
          mzp_seg_cmd_t command;
          command = '0;
          command.resume = 1'b1;
          command.burst_last = 1'b1;
          command.qid.kind = QK_VOQ;
          command.qid.index = 14'(pick);
          model_cmd <= command;
          model_cmd_valid <= 1'b1;
          burst_left = 0;
        end else begin
          if (burst_left == 0 || burst_voq < 0 || fab_q[burst_voq].size() == 0 ||
              voq_parked[burst_voq] || resume_hold[burst_voq] != 0) begin
            int tries;
            burst_left = 0;
            for (tries = 0; tries < 64; tries++) begin
              int v;
              v = $urandom_range(NUM_VOQ - 1);
              if (fab_q[v].size() > 0 && !voq_parked[v] && resume_hold[v] == 0 &&
                  dst_credit_ok[v/CFG.num_classes]) begin
                burst_voq  = v;
                burst_left = $urandom_range(4, 1);
                break;
              end
            end
          end
          if (burst_left > 0) begin
            mzp_seg_cmd_t command;
            command = fab_q[burst_voq].pop_front();
            fab_queued--;
            burst_left--;
            command.burst_last = (burst_left == 0) || (fab_q[burst_voq].size() == 0);
            if (command.burst_last) burst_left = 0;
            model_cmd <= command;
            model_cmd_valid <= 1'b1;
          end
        end
      end
    end
  end

  // Queue manager: announce each VOQ that holds packets, answer dequeues in order after five cycles
  always @(posedge clk) begin
    if (started && use_sched) begin
      for (int v = 0; v < NUM_VOQ; v++) begin
        if (fab_q[v].size() > 0 && !qm_announced[v]) begin
          mzp_qevent_t event_word;
          event_word = '0;
          event_word.qid.kind = QK_VOQ;
          event_word.qid.index = 14'(v);
          event_word.nonempty = 1'b1;
          event_word.head_len = fab_q[v][0].desc.len;
          qm_evt_q.push_back(event_word);
          qm_announced[v] = 1'b1;
        end
      end
      if (sched_evt_valid && sched_evt_ready) void'(qm_evt_q.pop_front());
      if (sched_deq_valid && sched_deq_ready) begin
        qm_rsp_t response;
        int v;
        v = int'(sched_deq.qid.index);
        response.rsp = '0;
        response.rsp.qid = sched_deq.qid;
        response.due = cycle + 4;
        if (qm_q.size() > 0 && response.due <= qm_q[$].due) response.due = qm_q[$].due + 1;
        if (fab_q[v].size() == 0) begin
          response.rsp.err = 1'b1;
        end else if (qm_flush_next[v]) begin
          // An uncorrectable head or a flush empties the queue and answers with err
          qm_flush_next[v] = 1'b0;
          $display("oseg_%s: VOQ %0d flushed with %0d packets at cycle %0d", test_name, v,
                   fab_q[v].size(), cycle);
          fab_flushed += fab_q[v].size();
          fab_queued -= fab_q[v].size();
          fab_q[v].delete();
          response.rsp.err = 1'b1;
        end else begin
          mzp_seg_cmd_t command;
          command = fab_q[v].pop_front();
          fab_queued--;
          sched_inflight++;
          if (qm_flush_after.exists(int'(command.desc.head))) qm_flush_next[v] = 1'b1;
          response.rsp.desc = command.desc;
          response.rsp.next_valid = fab_q[v].size() > 0;
          if (fab_q[v].size() > 0) response.rsp.next_len = fab_q[v][0].desc.len;
        end
        if (!response.rsp.next_valid) qm_announced[v] = 1'b0;
        qm_q.push_back(response);
      end
    end
    sched_evt_valid <= started && use_sched && qm_evt_q.size() > 0;
    if (qm_evt_q.size() > 0) sched_evt <= qm_evt_q[0];
    sched_deq_ready <= started && use_sched && ($urandom_range(99) < 90);
    sched_rsp_valid <= 1'b0;
    if (qm_q.size() > 0 && qm_q[0].due <= cycle) begin
      sched_rsp_valid <= 1'b1;
      sched_rsp <= qm_q.pop_front().rsp;
    end
  end

  // Count the VOQs of the stalled port that hold packets
  function automatic int stalled_waiting();
    int waiting;
    waiting = 0;
    for (int c = 0; c < CFG.num_classes; c++) begin
      int v;
      v = stall_dst * CFG.num_classes + c;
      if (fab_pending[v].size() != 0 || fab_cur[v] != null || voq_parked[v]) waiting++;
    end
    return waiting;
  endfunction

  // Check that the stalled port left its last credit while packets to it wait
  function automatic void probe_stalled_port();
    int held;
    int waiting;
    held = granted[stall_dst] - sent[stall_dst];
    waiting = stalled_waiting();
    $display("oseg_%s: port %0d holds %0d credits with %0d VOQs waiting, control cell offered",
             test_name, stall_dst, held, waiting);
    if (waiting == 0) fail("no packets wait for the stalled port");
    if (held != 1)
      fail($sformatf("the stalled port holds %0d credits instead of the kept one", held));
  endfunction

  // A control cell must go at once to a port that has had a credit back since its last one
  always @(posedge clk) begin
    if (started && ctrl_keep) begin
      mzp_cell_hdr_t hdr;
      hdr = mzp_cell_hdr_t'(fab_ctrl_hdr);
      if (fab_ctrl_valid && !fab_ctrl_ready && refilled[hdr.dst])
        fail($sformatf("control cell to port %0d waits although a credit is kept", hdr.dst));
      if (fab_ctrl_valid && !fab_ctrl_ready && ctrl_credit_ok[hdr.dst])
        fail($sformatf("control cell to port %0d waits with ctrl_credit_ok high", hdr.dst));
      if (fab_ctrl_valid && fab_ctrl_ready) begin
        refilled[hdr.dst] = 1'b0;
        keep_takes++;
        if (keep_probe == 1 && int'(hdr.dst) == stall_dst) begin
          keep_probe = 2;
          $display("oseg_%s: control cell to the stalled port taken after %0d cycles", test_name,
                   cycle - keep_probe_at);
          if (cycle - keep_probe_at > 2) fail("control cell to the stalled port was held");
        end
      end
      if (fab_tx_credit_valid) refilled[fab_tx_credit_dst] = 1'b1;
    end
  end

  // Control cells from the fabric scheduler
  always @(posedge clk) begin
    if (started) begin
      if (fab_ctrl_valid && fab_ctrl_ready) begin
        ctrl_exp.push_back({fab_ctrl_hdr, fab_ctrl_data});
        model_count[CNT_CTRL_CELLS]++;
      end
      if (!fab_ctrl_valid || fab_ctrl_ready) begin
        if (ctrl_keep && stall_dst >= 0 && stalled_waiting() == 0) waiting_since = cycle;
        if (ctrl_keep && keep_probe == 0 && stall_dst >= 0 && cycle >= stall_from + 300 &&
            cycle >= waiting_since + 300 && cycle < stall_until) begin
          mzp_cell_hdr_t hdr;
          hdr = '0;
          hdr.ctype = CELL_CTRL;
          hdr.dst = 5'(stall_dst);
          hdr.src = 5'(PORT_ID);
          probe_stalled_port();
          fab_ctrl_hdr   <= hdr;
          fab_ctrl_data  <= {CELL_DATA_W / 32{$urandom}};
          fab_ctrl_valid <= 1'b1;
          keep_probe = 1;
          keep_probe_at = cycle;
        end else if (started && !ctrl_stopped && $urandom_range(999) < ctrl_percent) begin
          mzp_cell_hdr_t hdr;
          logic [CELL_DATA_W-1:0] data;
          hdr = '0;
          hdr.ctype = CELL_CTRL;
          do hdr.dst = 5'($urandom_range(NUM_PORTS - 1)); while (int'(hdr.dst) == stall_dst);
          hdr.src = 5'(PORT_ID);
          for (int w = 0; w < CELL_DATA_W / 32; w++) data[32*w+:32] = $urandom;
          fab_ctrl_hdr   <= hdr;
          fab_ctrl_data  <= data;
          fab_ctrl_valid <= 1'b1;
        end else begin
          fab_ctrl_valid <= 1'b0;
        end
      end
    end
  end

  // Fabric credits: initial grant, returns after a delay, one destination stalled for a while
  always @(posedge clk) begin
    if (started && fab_tx_valid) begin
      credit_t entry;
      mzp_cell_hdr_t hdr;
      hdr = mzp_cell_hdr_t'(fab_tx_hdr);
      entry.due = cycle + ((credit_delay > 0) ? credit_delay : $urandom_range(30, 4));
      entry.dst = int'(hdr.dst);
      entry.preset = 1'b0;
      if (int'(hdr.dst) == stall_dst && cycle >= stall_from && cycle < stall_until) begin
        credit_held.push_back(entry);
      end else begin
        credit_list.push_back(entry);
      end
    end
    if (cycle == stall_until) begin
      foreach (credit_held[i]) credit_list.push_back(credit_held[i]);
      credit_held.delete();
    end
    fab_tx_credit_valid <= 1'b0;
    if (started && credit_list.size() == 0) credits_granted <= 1'b1;
    if (started) begin
      for (int i = 0; i < credit_list.size(); i++) begin
        if (credit_list[i].due <= cycle && (credit_percent >= 100 || $urandom_range(
                99
            ) < credit_percent)) begin
          if (int'(credit_list[i].dst) == stall_dst && cycle >= stall_from && cycle < stall_until &&
              !credit_list[i].preset)
            continue;
          fab_tx_credit_valid <= 1'b1;
          fab_tx_credit_dst   <= 5'(credit_list[i].dst);
          granted[credit_list[i].dst]++;
          credit_list.delete(i);
          break;
        end
      end
    end
  end

  // Output monitors and the release checker
  always @(posedge clk) begin
    if (started) begin
      line_tx_tready <= $urandom_range(99) < line_ready_percent;
      proc_tx_tready <= $urandom_range(99) < proc_ready_percent;
      rel_ready <= $urandom_range(99) < rel_ready_percent;
    end
    if (started && line_tx_tvalid && line_tx_tready) begin
      line_beat_t beat;
      last_progress = cycle;
      if (line_first_cycle < 0) line_first_cycle = cycle;
      line_last_cycle = cycle;
      if (line_exp.size() == 0) begin
        fail("unexpected line beat");
      end else begin
        beat = line_exp.pop_front();
        if (line_tx_tkeep != beat.keep)
          fail($sformatf("line tkeep %h, expected %h", line_tx_tkeep, beat.keep));
        for (int k = 0; k < 32; k++) begin
          if (beat.keep[k] && line_tx_tdata[8*k+:8] != beat.data[8*k+:8]) begin
            fail($sformatf(
                 "line head %0d byte %0d of beat is %02x, expected %02x",
                 beat.head,
                 k,
                 line_tx_tdata[8*k+:8],
                 beat.data[8*k+:8]
                 ));
            break;
          end
        end
        if (line_tx_tlast != beat.last) fail("line tlast");
        if (line_tx_tuser != beat.user)
          fail($sformatf("line tuser %0d, expected %0d", line_tx_tuser, beat.user));
        if (line_tx_tid != beat.tid) fail("line tid");
        if (beat.last) begin
          completed[beat.head]++;
          line_packets_seen++;
        end
      end
    end
    if (started && proc_tx_tvalid && proc_tx_tready) begin
      proc_beat_t beat;
      last_progress = cycle;
      if (proc_exp.size() == 0) begin
        fail("unexpected processor beat");
      end else begin
        beat = proc_exp.pop_front();
        if (proc_tx_tkeep != beat.keep) fail("processor tkeep");
        for (int k = 0; k < 8; k++) begin
          if (beat.keep[k] && proc_tx_tdata[8*k+:8] != beat.data[8*k+:8]) begin
            fail($sformatf(
                 "processor head %0d byte %0d is %02x, expected %02x",
                 beat.head,
                 k,
                 proc_tx_tdata[8*k+:8],
                 beat.data[8*k+:8]
                 ));
            break;
          end
        end
        if (proc_tx_tlast != beat.last) fail("processor tlast");
        if (proc_tx_tuser != beat.user) fail("processor tuser");
        if (beat.last) completed[beat.head]++;
      end
    end
    if (started && fab_tx_valid) begin
      if (fab_first_cycle < 0) fab_first_cycle = cycle;
      fab_last_cycle = cycle;
      fab_cells_seen++;
      last_progress = cycle;
      check_cell(fab_tx_hdr, fab_tx_data);
    end
    if (started && rel_valid && rel_ready) begin
      int head;
      head = int'(rel.head);
      last_progress = cycle;
      releases_total++;
      if (rel.direct) fail("release with direct set");
      if (!completed.exists(head) || completed[head] == 0) begin
        fail($sformatf("release of head %0d before its copy left", head));
      end else begin
        completed[head]--;
        if (int'(rel.nchunks) != packets[head].nchunks()) fail("release chunk count");
      end
    end

    // Mark copies of VOQs that park, which may close their cells early
    for (int v = 0; v < NUM_VOQ; v++) begin
      if (started && voq_parked[v] && !parked_prev[v]) begin
        parks_seen++;
        parks_of[v]++;
        if (lost_target > lost_planned && !lost_pending[v]) begin
          // Corrupt the parked word beyond repair and hold the resume until the flip has landed
          inject_q.push_back('{ram: RAM_PARK, addr: v});
          lost_pending[v] = 1'b1;
          resume_hold[v]  = 80;
          lost_planned++;
        end
        if (fab_cur[v] != null) fab_cur[v].parked = 1'b1;
        for (int i = 0; i < fab_pending[v].size(); i++) fab_pending[v][i].parked = 1'b1;
      end
    end
    parked_prev <= voq_parked;
  end

  // Drop the parked copy of a VOQ whose word was corrupted: it is never finished or released
  function automatic void lose_parked(int voq);
    FabCopy copy;
    lost_pending[voq] = 1'b0;
    if (fab_cur[voq] != null) begin
      // Keep checking the cells sent before the park, which can still be on their way
      copy = fab_cur[voq];
      copy.lost = 1'b1;
    end else if (fab_pending[voq].size() > 0) begin
      copy = fab_pending[voq].pop_front();
    end else begin
      fail($sformatf("VOQ %0d resumed without a parked packet", voq));
      return;
    end
    $display("oseg_%s: VOQ %0d resumed with a corrupted word, head %0d is lost", test_name, voq,
             copy.head);
    commands_total--;
    model_count[CNT_FAB_PKTS]--;
    if (copy.first_bad_beat >= 0) begin
      model_count[CNT_FAB_ERRORS]--;
      model_bad_bytes[CNT_FAB_ERRORS] -= copy.total - IH_BYTES;
    end
    park_lost_expected++;
    uncorr_expected[RAM_PARK]++;
  endfunction

  // Flip one bit of a word of a RAM that has no flip outstanding, and scrub often. Words are
  // taken in turn, because a read reports a flip without repairing it and a second flip in the
  // same word would be uncorrectable.
  int injections;
  int corrected;
  int inject_wait[NUM_RAMS];
  int inject_addr[NUM_RAMS];
  int double_gap;
  always @(posedge clk) begin
    int ram;
    ram_ctl.scrub_tick <= started && (inject_period != 0) && ($urandom_range(3) == 0);
    ram_ctl.inj_valid  <= 1'b0;
    ram = $urandom_range(NUM_RAMS - 1);
    if (double_gap > 0) double_gap--;

    // Flip two Hamming bits, which leaves the data intact but cannot be corrected
    if (started && inject_q.size() > 0 && double_gap == 0) begin
      inject_t request;
      request = inject_q.pop_front();
      ram_ctl.inj_valid <= 1'b1;
      ram_ctl.inj_ram   <= 8'(RAMID_OSEG_BASE + request.ram);
      ram_ctl.inj_addr  <= 24'(request.addr);
      ram_ctl.inj_bit0  <= 10'((request.ram == RAM_JOBS) ? JOB_DATA_W : PARK_DATA_W);
      ram_ctl.inj_bit1  <= 10'((request.ram == RAM_JOBS) ? JOB_DATA_W + 1 : PARK_DATA_W + 1);
      ram_ctl.inj_two   <= 1'b1;
      double_gap = 10;
    end else if (started && inject_period != 0 && inject_wait[ram] == 0 && $urandom_range(
            inject_period - 1
        ) == 0) begin
      ram_ctl.inj_valid <= 1'b1;
      ram_ctl.inj_ram   <= 8'(RAMID_OSEG_BASE + ram);
      ram_ctl.inj_addr  <= 24'(inject_addr[ram]);
      inject_addr[ram] = (inject_addr[ram] + 1) % 32;
      ram_ctl.inj_bit0 <= 10'($urandom_range(21));
      ram_ctl.inj_bit1 <= '0;
      ram_ctl.inj_two  <= 1'b0;
      inject_wait[ram] = 2000;
      injections++;
    end
    for (int r = 0; r < NUM_RAMS; r++) begin
      if (inject_wait[r] > 0) inject_wait[r]--;
      if (started && ram_err[r].valid) begin
        if (ram_err[r].uncorr) begin
          uncorr_seen[r]++;
          if (uncorr_seen[r] > uncorr_expected[r]) begin
            fail($sformatf("uncorrectable error reported by RAM %0d", r));
          end
        end else begin
          corrected++;
        end
        inject_wait[r] = 0;
      end
    end
  end

  // Register access
  task automatic csr_access(input bit write, input int offset, input logic [31:0] wdata,
                            output logic [31:0] rdata, input bit want_err = 1'b0);
    int wait_cycles;
    @(posedge clk);
    csr_req.valid <= 1'b1;
    csr_req.we <= write;
    csr_req.addr <= CSR_BASE | 16'(offset);
    csr_req.wdata <= wdata;
    @(posedge clk);
    csr_req <= '0;
    wait_cycles = 0;
    while (!csr_rsp.ack) begin
      @(posedge clk);
      wait_cycles++;
      if (wait_cycles > 16) begin
        fail("register access not answered");
        break;
      end
    end
    rdata = csr_rsp.rdata;
    if (csr_rsp.err != want_err) begin
      fail($sformatf("register access at %h answered with error %0b", offset, csr_rsp.err));
    end
  endtask

  // Load the commands of the chosen test
  task automatic load_traffic();
    for (int i = 0; i < num_line; i++) begin
      Packet packet;
      packet = make_packet(random_len());
      line_q.push_back(
          make_cmd(
          packet, QK_BE, $urandom_range(1023), $urandom_range(NUM_PORTS - 1), $urandom_range(7)));
    end
    for (int i = 0; i < num_proc; i++) begin
      Packet packet;
      if (num_line > 0 && $urandom_range(99) < copy_percent) begin
        packet = packets[int'(line_q[$urandom_range(line_q.size()-1)].desc.head)];
      end else begin
        packet = make_packet(random_len());
      end
      proc_q.push_back(
          make_cmd(
          packet, QK_PROC, $urandom_range(63), $urandom_range(NUM_PORTS - 1), $urandom_range(7)));
    end
    for (int i = 0; i < num_fab; i++) begin
      Packet packet;
      int dst;
      int cls;
      if (fab_ports_used > 0) dst = (5 + 4 * (i % fab_ports_used)) % NUM_PORTS;
      else if (i % 7 == 0 && stall_dst >= 0) dst = stall_dst;
      else dst = $urandom_range(NUM_PORTS - 1);
      cls = $urandom_range(3);
      if (num_line > 0 && $urandom_range(99) < copy_percent) begin
        packet = packets[int'(line_q[$urandom_range(line_q.size()-1)].desc.head)];
      end else begin
        packet = make_packet((dst == stall_dst) ? $urandom_range(6000, 1500) : random_len());
      end
      fab_q[dst*CFG.num_classes+cls].push_back(
          make_cmd(packet, QK_VOQ, dst * CFG.num_classes + cls, dst, cls));
      fab_queued++;
    end
  endtask

  // Add one fabric packet to a VOQ
  function automatic void add_fab(int voq, int len);
    Packet packet;
    packet = make_packet(len);
    fab_q[voq].push_back(make_cmd(packet, QK_VOQ, voq, voq / CFG.num_classes, voq % CFG.num_classes
                         ));
    fab_queued++;
    num_fab++;
  endfunction

  // Directed fabric cases for the fabric scheduler and the stream together. Port 3 has one credit
  // at the start, and VOQ (3,0) is served first because the other traffic goes to ports 4 and up.
  task automatic load_sched_case();
    int stall_voq;
    num_fab   = 0;
    stall_voq = 3 * CFG.num_classes;
    case (test_name)
      // A park with commands behind it, while other ports have traffic
      "schedblock": begin
        for (int n = 0; n < 8; n++) add_fab(stall_voq, 300);
        for (int n = 0; n < 150; n++) begin
          add_fab($urandom_range(4 * CFG.num_classes, NUM_VOQ - 1), $urandom_range(1500, 64));
        end
      end
      // The parked packet parks again after each resume that finds one credit
      "schedrepark": begin
        for (int n = 0; n < 10; n++) add_fab(stall_voq, 400);
        for (int n = 0; n < 40; n++) begin
          add_fab($urandom_range(4 * CFG.num_classes, NUM_VOQ - 1), $urandom_range(1500, 64));
        end
      end
      // Two speculative packets of other VOQs park while a third waits at the stream's input
      "schedspec": begin
        add_fab(stall_voq, 300);
        add_fab(stall_voq + 1, 300);
        for (int n = 0; n < 4; n++) add_fab(stall_voq + 2, 300);
        for (int n = 0; n < 40; n++) begin
          add_fab($urandom_range(4 * CFG.num_classes, NUM_VOQ - 1), $urandom_range(1500, 64));
        end
      end
      // Each burst ends with a dequeue that flushes the queue, and nothing follows the last one
      default: begin
        for (int k = 0; k < 3; k++) begin
          int voq;
          voq = 40 + k;
          add_fab(voq, 70);
          qm_flush_after[int'(fab_q[voq][0].desc.head)] = 1'b1;
          add_fab(voq, 70);
        end
      end
    endcase
    $display("oseg_%s: %0d fabric packets for the fabric scheduler", test_name, num_fab);
  endtask

  function automatic bit drained();
    bit fab_idle;
    fab_idle = 1'b1;
    for (int v = 0; v < NUM_VOQ; v++) begin
      if (fab_pending[v].size() != 0 || (fab_cur[v] != null && !fab_cur[v].lost) || voq_parked[v])
        fab_idle = 1'b0;
    end
    return line_q.size() == 0 && proc_q.size() == 0 && fab_queued == 0 && !line_cmd_valid &&
        !proc_cmd_valid && !fab_cmd_valid && line_exp.size() == 0 && proc_exp.size() == 0 &&
        fab_idle && ctrl_exp.size() == 0 && !fab_ctrl_valid && releases_total == commands_total &&
        sched_inflight == 0 && qm_q.size() == 0;
  endfunction

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    num_line = 120;
    num_proc = 60;
    num_fab = 200;
    copy_percent = 10;
    err_percent = 10;
    line_ready_percent = 80;
    proc_ready_percent = 80;
    rel_ready_percent = 70;
    mem_ready_percent = 90;
    ctrl_percent = 5;
    small_percent = 55;
    line_len_fixed = 0;
    init_credits = 8;
    stall_dst = 3;
    stall_start_cmds = 40;
    stall_cycles = 3000;
    fab_gap_percent = 15;
    inject_period = 0;
    fab_ports_used = 0;
    credit_delay = 0;
    credit_percent = 100;
    fab_target_x100 = 0;
    lost_target = 0;
    use_sched = 1'b0;
    ctrl_keep = 1'b0;
    stall_init_credits = -1;
    drip_credits = 0;
    check_others = 1'b0;
    measure_line = 1'b0;
    measure_fab = 1'b0;
    case (test_name)
      "rate": begin
        num_line = 400;
        num_proc = 0;
        num_fab = 0;
        copy_percent = 0;
        err_percent = 0;
        line_ready_percent = 100;
        rel_ready_percent = 100;
        mem_ready_percent = 100;
        ctrl_percent = 0;
        line_len_fixed = 65;
        stall_dst = -1;
        measure_line = 1'b1;
      end
      "park": begin
        num_line = 0;
        num_proc = 0;
        num_fab = 300;
        copy_percent = 0;
        init_credits = 3;
        stall_start_cmds = 20;
        stall_cycles = 4000;
        ctrl_percent = 0;
      end
      // Parks while the memory port takes few reads and every port gets its credits back late
      "parkdram": begin
        num_line = 0;
        num_proc = 0;
        use_sched = 1'b1;
        num_fab = 300;
        copy_percent = 0;
        init_credits = 16;
        credit_delay = 40;
        credit_percent = 30;
        mem_ready_percent = 15;
        stall_dst = -1;
        ctrl_percent = 0;
      end
      "pack": begin
        num_line = 0;
        num_proc = 0;
        num_fab = 400;
        copy_percent = 0;
        init_credits = 32;
        stall_dst = -1;
        fab_gap_percent = 40;
      end
      "ecc": begin
        init_credits  = 4;
        inject_period = 40;
      end
      "fabrate", "fabcells": begin
        num_line = 0;
        num_proc = 0;
        num_fab = (test_name == "fabrate") ? 1000 : 60;
        copy_percent = 0;
        err_percent = 0;
        init_credits = 32;
        stall_dst = -1;
        fab_gap_percent = 0;
        ctrl_percent = 0;
        mem_ready_percent = 100;
        rel_ready_percent = 100;
        line_len_fixed = (test_name == "fabrate") ? 65 : 9216;
        fab_ports_used = (test_name == "fabrate") ? 1 : 4;
        measure_fab = 1'b1;
      end
      // Long packets under a fixed fabric credit delay, to one port or to four
      "fabone", "fabfour": begin
        num_line = 0;
        num_proc = 0;
        num_fab = (test_name == "fabone") ? 40 : 60;
        copy_percent = 0;
        err_percent = 0;
        init_credits = 32;
        credit_delay = 20;
        stall_dst = -1;
        fab_gap_percent = 0;
        ctrl_percent = 0;
        mem_ready_percent = 100;
        rel_ready_percent = 100;
        line_len_fixed = 9216;
        fab_ports_used = (test_name == "fabone") ? 1 : 4;
        fab_target_x100 = FAB_TARGET_X100;
        measure_fab = 1'b1;
      end
      // Double-bit errors in the job queue and in the words of parked packets
      "lost": begin
        num_line = 30;
        num_proc = 20;
        num_fab = 150;
        err_percent = 5;
        init_credits = 4;
        ctrl_percent = 0;
        lost_target = 6;
      end
      "random", "reset": init_credits = 16;
      // One credit per port kept for control cells while a port is stalled
      "ctrlkeep": begin
        num_line = 0;
        num_proc = 0;
        num_fab = 300;
        copy_percent = 0;
        init_credits = 3;
        stall_start_cmds = 20;
        stall_cycles = 20000;
        ctrl_percent = 20;
        ctrl_keep = 1'b1;
      end
      // The fabric scheduler in front of the fabric stream
      "schedpark": begin
        use_sched = 1'b1;
        num_line = 0;
        num_proc = 0;
        num_fab = 300;
        copy_percent = 0;
        init_credits = 3;
        stall_start_cmds = 20;
        stall_cycles = 4000;
        ctrl_percent = 0;
      end
      "schedblock", "schedrepark", "schedspec", "schedclose": begin
        use_sched = 1'b1;
        num_line = 0;
        num_proc = 0;
        copy_percent = 0;
        ctrl_percent = 0;
        num_fab = 0;
        init_credits = 16;
        stall_start_cmds = 0;
        stall_init_credits = 1;
        case (test_name)
          "schedblock": begin
            stall_cycles = 15000;
            check_others = 1'b1;
          end
          "schedrepark": begin
            stall_cycles = 1 << 24;
            drip_credits = 6;
          end
          "schedspec": stall_cycles = 3000;
          default: stall_dst = -1;
        endcase
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    $display("oseg_%s: seed %0d, %0d line, %0d processor and %0d fabric packets", test_name, seed,
             num_line, num_proc, num_fab);

    mem_share[RD_LINE] = 96;
    mem_share[RD_FABRIC] = 96;
    mem_share[RD_PROC] = 64;
    next_free[0] = 0;
    next_free[1] = 1;
    quiet_inputs();

    // Traffic from reset to the end, or cut by a reset halfway
    reset_models();
    if (test_name == "lost") begin
      bring_up();
      job_queue_errors();
    end
    if (use_sched && !(test_name inside {"schedpark", "parkdram"})) load_sched_case();
    else load_traffic();
    if (test_name != "lost") bring_up();
    if (test_name == "reset") begin
      run_traffic(1'b1);
      reset_midway();
      reset_models();
      load_traffic();
      bring_up();
    end
    run_traffic(1'b0);
    final_checks();
    if (ctrl_keep) begin
      $display("oseg_%s: %0d control cells under kept credits", test_name, keep_takes);
      if (keep_probe != 2) fail("the stalled port was never probed with a control cell");
      if (keep_takes < 20) fail("too few control cells under kept credits");
    end

    if (errors == 0) $display("PASS oseg_%s", test_name);
    else begin
      $display("FAIL oseg_%s: %0d errors", test_name, errors);
      $fatal(1, "failed");
    end
    $finish;
  end

  // Hold the read data while fabric jobs queue up, corrupt every word of the job queue, and expect
  // err in the cells of each job that was still in the RAM rather than in its prefetch buffer
  task automatic job_queue_errors();
    localparam int NUM_JOBS = 10;
    int first;
    $display("oseg_%s: job queue errors with %0d packets held in the queue", test_name, NUM_JOBS);
    mem_hold = 1'b1;
    first = fab_accepted.size();
    for (int i = 0; i < NUM_JOBS; i++) begin
      Packet packet;
      int voq;
      // Whole cells only, so that no close job is queued between the packets
      packet = make_packet(112);
      voq = i * CFG.num_classes;
      fab_q[voq].push_back(make_cmd(packet, QK_VOQ, voq, i, 0));
      fab_queued++;
    end
    while (fab_queued != 0 || fab_cmd_valid) @(posedge clk);
    repeat (40) @(posedge clk);
    if (fab_accepted.size() != first + NUM_JOBS) fail("job queue packets not all accepted");
    queue_test_packets = NUM_JOBS;
    for (int i = first + JOB_PREFETCH; i < fab_accepted.size(); i++) begin
      if (fab_accepted[i].first_bad_beat < 0) begin
        model_count[CNT_FAB_ERRORS]++;
        model_bad_bytes[CNT_FAB_ERRORS] += fab_accepted[i].total - IH_BYTES;
      end
      fab_accepted[i].first_bad_beat = 0;
      uncorr_expected[RAM_JOBS]++;
    end
    for (int a = 0; a < JOB_QUEUE_DEPTH; a++) inject_q.push_back('{ram: RAM_JOBS, addr: a});
    while (inject_q.size() != 0) @(posedge clk);
    repeat (40) @(posedge clk);
    mem_hold = 1'b0;
    while (!drained()) @(posedge clk);
    $display("oseg_%s: job queue drained at cycle %0d", test_name, cycle);
  endtask

  // Inputs at rest
  task automatic quiet_inputs();
    ram_ctl = '0;
    csr_req = '0;
    line_cmd_valid = 1'b0;
    proc_cmd_valid = 1'b0;
    model_cmd_valid = 1'b0;
    fab_ctrl_valid = 1'b0;
    sched_evt_valid = 1'b0;
    sched_evt = '0;
    sched_deq_ready = 1'b0;
    sched_rsp_valid = 1'b0;
    sched_rsp = '0;
    line_cmd = '0;
    proc_cmd = '0;
    model_cmd = '0;
    fab_ctrl_hdr = '0;
    fab_ctrl_data = '0;
    link_rd_ready = 1'b0;
    link_rsp_valid = 1'b0;
    link_rsp = '0;
    chunk_rd_ready = '0;
    rd_data_valid = '0;
    for (int s = 0; s < NUM_ST; s++) rd_data[s] = '0;
    rel_ready = 1'b0;
    line_tx_tready = 1'b0;
    proc_tx_tready = 1'b0;
    fab_tx_credit_valid = 1'b0;
    fab_tx_credit_dst = '0;
  endtask

  // Forget everything in flight, as the models must across a reset
  task automatic reset_models();
    line_q.delete();
    proc_q.delete();
    for (int v = 0; v < NUM_VOQ; v++) begin
      fab_q[v].delete();
      fab_pending[v].delete();
      fab_cur[v] = null;
      fab_pos[v] = 0;
      fab_seq[v] = 0;
    end
    fab_queued = 0;
    qm_q.delete();
    qm_evt_q.delete();
    qm_flush_after.delete();
    for (int v = 0; v < NUM_VOQ; v++) begin
      qm_announced[v]  = 1'b0;
      qm_flush_next[v] = 1'b0;
    end
    sched_inflight = 0;
    fab_flushed = 0;
    fab_last_accepted = null;
    fab_accepted.delete();
    inject_q.delete();
    for (int r = 0; r < NUM_RAMS; r++) begin
      uncorr_seen[r] = 0;
      uncorr_expected[r] = 0;
    end
    for (int v = 0; v < NUM_VOQ; v++) lost_pending[v] = 1'b0;
    lost_planned = 0;
    park_lost_expected = 0;
    mem_hold = 1'b0;
    queue_test_packets = 0;
    line_exp.delete();
    proc_exp.delete();
    ctrl_exp.delete();
    completed.delete();
    commands_total = 0;
    releases_total = 0;
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      model_count[i] = 0;
      stat_count[i] = 0;
      model_bad_bytes[i] = 0;
      stat_bytes[i] = 0;
    end
    credit_list.delete();
    credit_held.delete();
    for (int d = 0; d < NUM_PORTS; d++) begin
      granted[d] = 0;
      sent[d] = 0;
      refilled[d] = 1'b0;
    end
    keep_takes = 0;
    keep_probe = 0;
    keep_probe_at = 0;
    waiting_since = 0;
    stall_from = 1 << 30;
    stall_until = 1 << 30;
    stall_other_cells = 0;
    parks_seen = 0;
    for (int v = 0; v < NUM_VOQ; v++) parks_of[v] = 0;
    parked_prev = '0;
    for (int s = 0; s < NUM_ST; s++) begin
      mem_q[s].delete();
      mem_reserved[s] = 0;
      mem_last_due[s] = 0;
    end
    link_q.delete();
    line_first_cycle = -1;
    line_last_cycle = 0;
    line_packets_seen = 0;
    fab_first_cycle = -1;
    fab_last_cycle = 0;
    fab_cells_seen = 0;
    fab_beats_read = 0;
    data_cells_seen = 0;
    credits_granted = 1'b0;
  endtask

  // Reset, initialize the RAMs, set the port number and start
  task automatic bring_up();
    logic [31:0] value;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // Access the registers and offer a command in the first cycle after reset
    csr_req.valid <= 1'b1;
    csr_req.we <= 1'b0;
    csr_req.addr <= CSR_BASE | 16'(REG_PORT_ID);
    if (line_q.size() > 0) begin
      line_cmd <= line_q.pop_front();
      line_cmd_valid <= 1'b1;
    end
    @(posedge clk);
    csr_req <= '0;
    @(posedge clk);
    if (!csr_rsp.ack || csr_rsp.err || csr_rsp.rdata != '0) begin
      fail("register read in the first cycle after reset");
    end
    ram_ctl.init_start <= 1'b1;
    @(posedge clk);
    ram_ctl.init_start <= 1'b0;
    while (!init_done || (use_sched && !sched_init_done)) begin
      @(posedge clk);
      if (line_cmd_ready || proc_cmd_ready || fab_cmd_ready || fab_ctrl_ready) begin
        fail("command accepted during initialization");
      end
    end
    $display("oseg_%s: RAMs initialized at cycle %0d", test_name, cycle);
    csr_access(1'b1, REG_PORT_ID, 32'(PORT_ID), value);
    csr_access(1'b0, REG_PORT_ID, '0, value);
    if (value != 32'(PORT_ID)) fail($sformatf("PORT_ID reads %0d", value));
    if (line_cmd_ready || proc_cmd_ready || fab_cmd_ready) fail("command accepted before run");
    run <= 1'b1;
    started <= 1'b1;
    @(posedge clk);
    for (int d = 0; d < NUM_PORTS; d++) begin
      int credits;
      credits = (d == stall_dst && stall_init_credits >= 0) ? stall_init_credits : init_credits;
      for (int c = 0; c < credits; c++)
      credit_list.push_back('{due: cycle, dst: d, preset: 1'b1});
    end
    last_progress = cycle;
  endtask

  // Reset in the middle of traffic and check that every port goes quiet
  task automatic reset_midway();
    $display("oseg_%s: reset at cycle %0d with %0d of %0d copies released", test_name, cycle,
             releases_total, commands_total);
    started <= 1'b0;
    rst_n <= 1'b0;
    run <= 1'b0;
    @(posedge clk);
    quiet_inputs();
    repeat (3) begin
      @(posedge clk);
      if (line_tx_tvalid || proc_tx_tvalid || fab_tx_valid || rel_valid || link_rd_valid ||
          chunk_rd_valid != '0 || line_cmd_ready || proc_cmd_ready || fab_cmd_ready ||
          fab_ctrl_ready || rd_data_ready != '0 || voq_parked != '0 || dst_credit_ok != '0) begin
        fail("a port is active during reset");
      end
    end
  endtask

  // Run until every copy is out and released, or until half are accepted
  task automatic run_traffic(bit halfway);
    int report_at;
    int total;
    int drips;
    int drip_at;
    total = num_line + num_proc + num_fab;
    report_at = cycle + 5000;
    drips = 0;
    drip_at = 0;
    while (halfway ? (commands_total < total / 2) : !drained()) begin
      @(posedge clk);

      // Give the stalled port one credit at a time while it has a parked VOQ, then all of them
      if (drip_credits > 0 && stall_dst >= 0 && cycle < stall_until && cycle >= drip_at &&
          !dst_credit_ok[stall_dst] &&
          voq_parked[stall_dst*CFG.num_classes+:CFG.num_classes] != '0) begin
        drip_at = cycle + 200;
        if (drips < drip_credits) begin
          credit_list.push_back('{due: cycle, dst: stall_dst, preset: 1'b1});
          drips++;
          $display("oseg_%s: one credit to port %0d at cycle %0d (%0d of %0d)", test_name,
                   stall_dst, cycle, drips, drip_credits);
        end else begin
          stall_until = cycle + 2;
          $display("oseg_%s: port %0d returns credits again at cycle %0d", test_name, stall_dst,
                   stall_until);
        end
      end

      // Traffic to the other ports must drain while the stalled port has no credit
      if (check_others && cycle == stall_until) begin
        for (int v = 0; v < NUM_VOQ; v++) begin
          if (v / CFG.num_classes == stall_dst) continue;
          if (fab_q[v].size() != 0 || fab_pending[v].size() != 0 || fab_cur[v] != null) begin
            fail($sformatf(
                 "VOQ %0d still has %0d queued and %0d accepted packets after port %0d was stalled for %0d cycles",
                 v,
                 fab_q[v].size(),
                 fab_pending[v].size(),
                 stall_dst,
                 stall_cycles
                 ));
          end
        end
        $display("oseg_%s: other ports drained while port %0d had no credit", test_name, stall_dst);
      end
      if (stall_dst >= 0 && stall_from == (1 << 30) && commands_total >= stall_start_cmds) begin
        stall_from  = cycle;
        stall_until = cycle + stall_cycles;
        $display("oseg_%s: port %0d stops returning credits at cycle %0d", test_name, stall_dst,
                 cycle);
      end
      if (cycle >= report_at) begin
        report_at = cycle + 5000;
        $display("oseg_%s: cycle %0d, %0d of %0d copies released, %0d parks", test_name, cycle,
                 releases_total, total, parks_seen);
      end
      if (cycle - last_progress > WATCHDOG) begin
        for (int v = 0; v < NUM_VOQ; v++) begin
          if (fab_pending[v].size() != 0 || fab_cur[v] != null || voq_parked[v] ||
              fab_q[v].size() != 0) begin
            $display("oseg_%s: VOQ %0d has %0d queued, %0d expected, %s, parked %0d, credit %0d",
                     test_name, v, fab_q[v].size(), fab_pending[v].size(),
                     (fab_cur[v] != null) ? $sformatf("packet open at byte %0d", fab_pos[v])
                     : "no open packet", voq_parked[v], dst_credit_ok[v/CFG.num_classes]);
          end
        end
        $display("FAIL oseg_%s: no progress for %0d cycles (%0d line, %0d processor beats left)",
                 test_name, WATCHDOG, line_exp.size(), proc_exp.size());
        $fatal(1, "hang");
      end
    end
  endtask

  // Counters and scenario checks once traffic has drained
  task automatic final_checks();
    logic [31:0] value;

    // Stop offering control cells, so that none is taken while the counters are read
    ctrl_stopped = 1'b1;
    for (
        int wait_cycles = 0;
        wait_cycles < 1000 && (fab_ctrl_valid || ctrl_exp.size() != 0);
        wait_cycles++
    ) begin
      @(posedge clk);
    end
    repeat (20) @(posedge clk);
    $display("oseg_%s: drained at cycle %0d, %0d copies released", test_name, cycle,
             releases_total);
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      if (i == CNT_PARKS || i == CNT_PARK_LOST) continue;
      if (i == CNT_LINE_ERRORS || i == CNT_PROC_ERRORS || i == CNT_FAB_ERRORS) begin
        csr_access(1'b0, REG_COUNTER0 + 4 * i, '0, value, 1'b1);
        value = stat_count[i];
      end else begin
        csr_access(1'b0, REG_COUNTER0 + 4 * i, '0, value);
      end
      if (int'(value) != model_count[i]) begin
        fail($sformatf("counter %0d reads %0d, expected %0d", i, value, model_count[i]));
      end
    end
    csr_access(1'b0, REG_COUNTER0 + 4 * CNT_PARKS, '0, value);
    if (int'(value) != parks_seen) fail($sformatf("park counter %0d, %0d seen", value, parks_seen));
    csr_access(1'b0, REG_COUNTER0 + 4 * CNT_PARK_LOST, '0, value, 1'b1);
    $display("oseg_%s: bad packets reported, line %0d (%0d bytes), processor %0d (%0d bytes)",
             test_name, stat_count[CNT_LINE_ERRORS], stat_bytes[CNT_LINE_ERRORS],
             stat_count[CNT_PROC_ERRORS], stat_bytes[CNT_PROC_ERRORS]);
    $display("oseg_%s: bad fabric packets reported, %0d (%0d bytes)", test_name,
             stat_count[CNT_FAB_ERRORS], stat_bytes[CNT_FAB_ERRORS]);
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      if (stat_bytes[i] != model_bad_bytes[i]) begin
        fail($sformatf(
             "counter %0d reported %0d bytes to the statistics, expected %0d",
             i,
             stat_bytes[i],
             model_bad_bytes[i]
             ));
      end
    end
    if (stat_count[CNT_PARK_LOST] != park_lost_expected) begin
      fail($sformatf(
           "%0d parked packets lost reported to the statistics, expected %0d",
           stat_count[CNT_PARK_LOST],
           park_lost_expected
           ));
    end
    for (int r = 0; r < NUM_RAMS; r++) begin
      if (uncorr_seen[r] != uncorr_expected[r]) begin
        fail($sformatf(
             "RAM %0d reported %0d uncorrectable reads, expected %0d",
             r,
             uncorr_seen[r],
             uncorr_expected[r]
             ));
      end
    end
    if (lost_target != 0) begin
      $display("oseg_%s: %0d parked packets lost, %0d jobs read with an uncorrectable error",
               test_name, park_lost_expected, uncorr_seen[RAM_JOBS]);
      if (park_lost_expected == 0) fail("no parked packet was resumed from a corrupted word");
    end
    if (releases_total != num_line + num_proc + num_fab + queue_test_packets - park_lost_expected -
        fab_flushed) begin
      fail("not every copy was released");
    end
    if (num_fab > 0) begin
      $display("oseg_%s: %0d fabric beats read for %0d data cells", test_name, fab_beats_read,
               data_cells_seen);
    end
    if (drip_credits > 0) begin
      $display("oseg_%s: VOQ %0d parked %0d times", test_name, stall_dst * CFG.num_classes,
               parks_of[stall_dst*CFG.num_classes]);
      if (parks_of[stall_dst*CFG.num_classes] <= drip_credits / 2) begin
        fail("the stalled VOQ did not park again after its resumes");
      end
    end
    if (stall_dst >= 0) begin
      $display("oseg_%s: %0d parks, %0d cells to other ports while port %0d was stalled",
               test_name, parks_seen, stall_other_cells, stall_dst);
      if (stall_other_cells == 0) fail("other ports stopped while one port had no credit");
      if (test_name == "park" && parks_seen == 0) fail("no packet parked");
    end
    if (test_name == "parkdram") begin
      $display("oseg_%s: %0d parks with every port short of credit", test_name, parks_seen);
      if (parks_seen == 0) fail("no packet parked");
    end
    if (inject_period != 0) begin
      $display("oseg_%s: %0d single-bit errors injected, %0d corrected reads reported", test_name,
               injections, corrected);
      if (corrected == 0) fail("no injected error was found");
    end
    if (measure_fab) begin
      int span;
      span = fab_last_cycle - fab_first_cycle + 1;
      $display(
          "oseg_%s: fabric, %0d packets of %0d bytes to %0d ports with %0d credits each, %0d cells in %0d cycles, %0d.%02d cells per cycle, %0d.%02d cycles per packet",
          test_name, num_fab, line_len_fixed, fab_ports_used, init_credits, fab_cells_seen, span,
          fab_cells_seen / span, fab_cells_seen * 100 / span % 100, span / num_fab,
          span * 100 / num_fab % 100);
      if (test_name == "fabrate" && span * 100 / num_fab > LINE_TARGET_X100) begin
        fail("fabric below 10 Gb/s of 65-byte packets to one port");
      end
      if (fab_target_x100 != 0 && fab_cells_seen * 100 / span < fab_target_x100) begin
        fail($sformatf(
             "fabric below %0d.%02d cells per cycle with a %0d-cycle credit delay",
             fab_target_x100 / 100,
             fab_target_x100 % 100,
             credit_delay
             ));
      end
    end
    if (measure_line) begin
      int x100;
      x100 = (line_last_cycle - line_first_cycle + 1) * 100 / line_packets_seen;
      $display(
          "oseg_%s: line, %0d packets of %0d bytes in %0d cycles, %0d.%02d cycles per packet (target %0d.%02d)",
          test_name, line_packets_seen, line_len_fixed, line_last_cycle - line_first_cycle + 1,
          x100 / 100, x100 % 100, LINE_TARGET_X100 / 100, LINE_TARGET_X100 % 100);
      if (x100 > LINE_TARGET_X100) fail("line throughput below 10 Gb/s of 65-byte packets");
    end
  endtask

endmodule
