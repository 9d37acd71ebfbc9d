// Reassembly

module mzp_reasm #(
    parameter mzp_pkg::mzp_cfg_t CFG = mzp_pkg::MZP_CFG_DEFAULT,
    parameter type alloc_req_t = mzp_pkg::mzp_alloc_req_t,
    parameter type alloc_rsp_t = mzp_pkg::mzp_alloc_rsp_t,
    parameter type chunk_wr_t = mzp_pkg::mzp_chunk_wr_t,
    parameter type wr_rsp_t = mzp_pkg::mzp_wr_rsp_t,
    parameter type release_t = mzp_pkg::mzp_release_t,
    parameter type hdr_rec_t = mzp_pkg::mzp_hdr_rec_t,
    parameter int unsigned RAM_ID_BASE = mzp_pkg::RAMID_REASM_BASE,
    localparam int unsigned NUM_RAMS = 8
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         run,
    input  mzp_pkg::mzp_ram_ctl_t                        ram_ctl,
    output mzp_pkg::mzp_ram_err_t                        ram_err  [NUM_RAMS],
    output logic                                         init_done,
    input  mzp_pkg::mzp_csr_req_t                        csr_req,
    output mzp_pkg::mzp_csr_rsp_t                        csr_rsp,
    output logic                  [mzp_pkg::NUM_IRQ-1:0] irq_evt,

    // Statistics events: drops by reason, and cells lost to a full fabric receive FIFO
    output mzp_pkg::mzp_stat_evt_t [mzp_reasm_pkg::NUM_REASONS-1:0] stat_drop,
    output mzp_pkg::mzp_stat_evt_t                                  stat_overflow,

    // Line receive
    input  logic                            line_rx_tvalid,
    output logic                            line_rx_tready,
    input  logic [mzp_pkg::LINE_DATA_W-1:0] line_rx_tdata,
    input  logic [mzp_pkg::LINE_KEEP_W-1:0] line_rx_tkeep,
    input  logic                            line_rx_tlast,
    input  logic [       mzp_pkg::IF_W-1:0] line_rx_tid,
    input  logic                            line_rx_tuser,

    // Fabric receive and control cells
    input  logic                            fab_rx_valid,
    input  logic [ mzp_pkg::CELL_HDR_W-1:0] fab_rx_hdr,
    input  logic [mzp_pkg::CELL_DATA_W-1:0] fab_rx_data,
    output logic                            fab_rx_credit,
    output logic                            ctrl_cell_valid,
    output logic [ mzp_pkg::CELL_HDR_W-1:0] ctrl_cell_hdr,
    output logic [mzp_pkg::CELL_DATA_W-1:0] ctrl_cell_data,

    // Processor receive
    input  logic                            proc_rx_tvalid,
    output logic                            proc_rx_tready,
    input  logic [mzp_pkg::PROC_DATA_W-1:0] proc_rx_tdata,
    input  logic [mzp_pkg::PROC_KEEP_W-1:0] proc_rx_tkeep,
    input  logic                            proc_rx_tlast,
    input  logic                            proc_rx_tuser,

    // Buffer manager
    output logic       alloc_req_valid,
    input  logic       alloc_req_ready,
    output alloc_req_t alloc_req,
    input  logic       alloc_rsp_valid,
    input  alloc_rsp_t alloc_rsp,
    output logic       rel_valid,
    input  logic       rel_ready,
    output release_t   rel,

    // Memory port, one write stream per channel
    output logic      chunk_wr_valid[2],
    input  logic      chunk_wr_ready[2],
    output chunk_wr_t chunk_wr      [2],
    input  logic      wr_rsp_valid  [2],
    input  wr_rsp_t   wr_rsp        [2],

    // Resolution
    output logic     hdr_rec_valid,
    input  logic     hdr_rec_ready,
    output hdr_rec_t hdr_rec
);

  import mzp_pkg::*;
  import mzp_reasm_pkg::*;

  localparam int unsigned NUM_DROP_EV = 6;
  localparam logic [23:0] TIMEOUT_RESET = 24'h010000;

  // Register offsets
  localparam logic [11:0] REG_TIMEOUT = 12'h000;
  localparam logic [11:0] REG_STATUS = 12'h004;
  localparam logic [11:0] REG_COMMITTED = 12'h010;

  logic [TS_W-1:0] now;
  logic [TS_W-1:0] timeout;
  logic [NUM_PATHS-1:0] path_init_done;
  logic commit_init_done;
  logic scan_init_done;

  // Free-running arrival clock
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) now <= '0;
    else now <= now + 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Paths

  logic pool_want[NUM_PATHS];
  logic pool_refused[NUM_PATHS];
  logic pool_req_sent[NUM_PATHS];
  logic pool_rsp_valid[NUM_PATHS];
  logic areq_valid[NUM_PATHS];
  logic areq_ready[NUM_PATHS];
  mzp_reasm_areq_t areq[NUM_PATHS];
  logic slot_wr[NUM_PATHS];
  mzp_reasm_slot_t slot_wr_data;
  logic [CTX_W-1:0] slot_wr_ctx;
  logic path_wr_valid[NUM_PATHS];
  logic path_wr_ready[NUM_PATHS];
  mzp_reasm_wr_t path_wr[NUM_PATHS];
  logic path_wr_valid1[NUM_PATHS];
  logic path_wr_ready1[NUM_PATHS];
  mzp_reasm_wr_t path_wr1[NUM_PATHS];
  logic fin_valid[NUM_PATHS];
  logic fin_ready[NUM_PATHS];
  mzp_reasm_fin_t fin[NUM_PATHS];
  logic [MARK_W-1:0] fin_mark[NUM_PATHS];
  logic [MARK_W-1:0] path_wr_popped[NUM_PATHS];
  logic beat0_push[NUM_PATHS];
  logic beat0_room[NUM_PATHS];
  mzp_reasm_wr_t beat0_wr;
  logic prel_valid[NUM_PATHS];
  logic prel_ready[NUM_PATHS];
  mzp_release_t prel[NUM_PATHS];
  logic [1:0] err_valid;
  mzp_reasm_tag_t err_tag[2];
  logic [NUM_DROP_EV-1:0] drop_valid;
  mzp_reasm_reason_e drop_reason[NUM_DROP_EV];
  logic [DLEN_W-1:0] drop_bytes[NUM_DROP_EV];
  logic fab_overflow;
  logic commit_event;
  mzp_alloc_rsp_t pool_rsp;

  mzp_reasm_beat_t line_beat;
  mzp_ram_err_t line_ram_err[2];
  mzp_ram_err_t fab_ram_err[3];
  mzp_ram_err_t proc_ram_err[2];
  logic [1:0] fab_drop_valid;
  mzp_reasm_reason_e fab_drop_reason[2];
  logic [DLEN_W-1:0] fab_drop_bytes[2];
  logic [1:0] commit_drop_valid;
  mzp_reasm_reason_e commit_drop_reason[2];
  logic [DLEN_W-1:0] commit_drop_bytes[2];

  // Count the line bytes of a beat
  always_comb begin
    line_beat.data   = line_rx_tdata;
    line_beat.nbytes = '0;
    for (int i = 0; i < LINE_KEEP_W; i++) begin
      line_beat.nbytes = line_beat.nbytes + NBYTES_W'(line_rx_tkeep[i]);
    end
    line_beat.last = line_rx_tlast;
    line_beat.aborted = line_rx_tuser;
    line_beat.cut = 1'b0;
    line_beat.ctx = CTX_W'(line_rx_tid);
    line_beat.ih = '0;
  end

  localparam int unsigned LINE_AW = $clog2(CFG.num_if);
  localparam int unsigned FAB_AW = $clog2(CFG.num_fab_ports * 8);

  logic line_tmo_valid;
  logic [LINE_AW-1:0] line_tmo_ctx;
  logic line_tmo_done;
  logic line_shadow_wr;
  logic [LINE_AW-1:0] line_shadow_ctx;
  mzp_reasm_shadow_t line_shadow;
  logic fab_tmo_valid;
  logic [FAB_AW-1:0] fab_tmo_ctx;
  logic fab_tmo_done;
  logic fab_shadow_wr;
  logic [FAB_AW-1:0] fab_shadow_ctx;
  mzp_reasm_shadow_t fab_shadow;
  mzp_reasm_shadow_t proc_shadow;
  logic proc_tmo;
  logic [TS_W-1:0] proc_tmo_seen;
  mzp_ram_err_t scan_ram_err[2];

  mzp_reasm_scan #(
      .NUM_LINE   (CFG.num_if),
      .NUM_FAB    (CFG.num_fab_ports * 8),
      .RAM_ID_LINE(RAM_ID_BASE + 1),
      .RAM_ID_FAB (RAM_ID_BASE + 3)
  ) u_scan (
      .clk            (clk),
      .rst_n          (rst_n),
      .run            (run),
      .now            (now),
      .timeout        (timeout),
      .line_shadow_wr (line_shadow_wr),
      .line_shadow_ctx(line_shadow_ctx),
      .line_shadow    (line_shadow),
      .fab_shadow_wr  (fab_shadow_wr),
      .fab_shadow_ctx (fab_shadow_ctx),
      .fab_shadow     (fab_shadow),
      .proc_shadow    (proc_shadow),
      .line_tmo_valid (line_tmo_valid),
      .line_tmo_ctx   (line_tmo_ctx),
      .line_tmo_done  (line_tmo_done),
      .fab_tmo_valid  (fab_tmo_valid),
      .fab_tmo_ctx    (fab_tmo_ctx),
      .fab_tmo_done   (fab_tmo_done),
      .proc_tmo       (proc_tmo),
      .proc_tmo_seen  (proc_tmo_seen),
      .ram_ctl        (ram_ctl),
      .ram_err        (scan_ram_err),
      .init_done      (scan_init_done)
  );

  mzp_reasm_line #(
      .PATH        (PATH_LINE),
      .NUM_CTX     (CFG.num_if),
      .HAS_IH      (1'b0),
      .POOL_DEPTH  (8),
      .WR_DEPTH    (10),
      .FIN_DEPTH   (2),
      .RAM_ID_STATE(RAM_ID_BASE + 0),
      .RAM_ID_AUX  (RAM_ID_BASE + 1)
  ) u_line (
      .clk           (clk),
      .rst_n         (rst_n),
      .run           (run),
      .now           (now),
      .timeout       (timeout),
      .in_valid      (line_rx_tvalid),
      .in_ready      (line_rx_tready),
      .in_beat       (line_beat),
      .pool_want     (pool_want[PATH_LINE]),
      .pool_refused  (pool_refused[PATH_LINE]),
      .pool_req_sent (pool_req_sent[PATH_LINE]),
      .pool_rsp_valid(pool_rsp_valid[PATH_LINE]),
      .pool_rsp      (pool_rsp),
      .areq_valid    (areq_valid[PATH_LINE]),
      .areq_ready    (areq_ready[PATH_LINE]),
      .areq          (areq[PATH_LINE]),
      .slot_wr       (slot_wr[PATH_LINE]),
      .slot_wr_ctx   (slot_wr_ctx),
      .slot_wr_data  (slot_wr_data),
      .wr_valid      (path_wr_valid[PATH_LINE]),
      .wr_ready      (path_wr_ready[PATH_LINE]),
      .wr            (path_wr[PATH_LINE]),
      .wr_valid1     (path_wr_valid1[PATH_LINE]),
      .wr_ready1     (path_wr_ready1[PATH_LINE]),
      .wr1           (path_wr1[PATH_LINE]),
      .wr_popped     (path_wr_popped[PATH_LINE]),
      .beat0_push    (beat0_push[PATH_LINE]),
      .beat0_wr      (beat0_wr),
      .beat0_room    (beat0_room[PATH_LINE]),
      .fin_valid     (fin_valid[PATH_LINE]),
      .fin_ready     (fin_ready[PATH_LINE]),
      .fin           (fin[PATH_LINE]),
      .fin_head_mark (fin_mark[PATH_LINE]),
      .rel_valid     (prel_valid[PATH_LINE]),
      .rel_ready     (prel_ready[PATH_LINE]),
      .rel           (prel[PATH_LINE]),
      .err_valid     (err_valid),
      .err_tag       (err_tag),
      .drop_valid    (drop_valid[0]),
      .drop_reason   (drop_reason[0]),
      .drop_bytes    (drop_bytes[0]),
      .tmo_valid     (line_tmo_valid),
      .tmo_ctx       (line_tmo_ctx),
      .tmo_done      (line_tmo_done),
      .shadow_wr     (line_shadow_wr),
      .shadow_ctx    (line_shadow_ctx),
      .shadow        (line_shadow),
      .ram_ctl       (ram_ctl),
      .ram_err       (line_ram_err),
      .init_done     (path_init_done[PATH_LINE])
  );

  mzp_reasm_fab #(
      .CFG         (CFG),
      .POOL_DEPTH  (8),
      .WR_DEPTH    (12),
      .FIN_DEPTH   (4),
      .REQ_DEPTH   (32),
      .REL_DEPTH   (4),
      .RAM_ID_STATE(RAM_ID_BASE + 2),
      .RAM_ID_AUX  (RAM_ID_BASE + 3),
      .RAM_ID_FIFO (RAM_ID_BASE + 4)
  ) u_fab (
      .clk            (clk),
      .rst_n          (rst_n),
      .run            (run),
      .now            (now),
      .timeout        (timeout),
      .fab_rx_valid   (fab_rx_valid),
      .fab_rx_hdr     (fab_rx_hdr),
      .fab_rx_data    (fab_rx_data),
      .fab_rx_credit  (fab_rx_credit),
      .overflow       (fab_overflow),
      .ctrl_cell_valid(ctrl_cell_valid),
      .ctrl_cell_hdr  (ctrl_cell_hdr),
      .ctrl_cell_data (ctrl_cell_data),
      .pool_want      (pool_want[PATH_FAB]),
      .pool_refused   (pool_refused[PATH_FAB]),
      .pool_req_sent  (pool_req_sent[PATH_FAB]),
      .pool_rsp_valid (pool_rsp_valid[PATH_FAB]),
      .pool_rsp       (pool_rsp),
      .areq_valid     (areq_valid[PATH_FAB]),
      .areq_ready     (areq_ready[PATH_FAB]),
      .areq           (areq[PATH_FAB]),
      .slot_wr        (slot_wr[PATH_FAB]),
      .slot_wr_ctx    (slot_wr_ctx),
      .slot_wr_data   (slot_wr_data),
      .wr_valid       (path_wr_valid[PATH_FAB]),
      .wr_ready       (path_wr_ready[PATH_FAB]),
      .wr             (path_wr[PATH_FAB]),
      .wr_valid1      (path_wr_valid1[PATH_FAB]),
      .wr_ready1      (path_wr_ready1[PATH_FAB]),
      .wr1            (path_wr1[PATH_FAB]),
      .wr_popped      (path_wr_popped[PATH_FAB]),
      .beat0_push     (beat0_push[PATH_FAB]),
      .beat0_wr       (beat0_wr),
      .beat0_room     (beat0_room[PATH_FAB]),
      .fin_valid      (fin_valid[PATH_FAB]),
      .fin_ready      (fin_ready[PATH_FAB]),
      .fin            (fin[PATH_FAB]),
      .fin_head_mark  (fin_mark[PATH_FAB]),
      .rel_valid      (prel_valid[PATH_FAB]),
      .rel_ready      (prel_ready[PATH_FAB]),
      .rel            (prel[PATH_FAB]),
      .err_valid      (err_valid),
      .err_tag        (err_tag),
      .tmo_valid      (fab_tmo_valid),
      .tmo_ctx        (fab_tmo_ctx),
      .tmo_done       (fab_tmo_done),
      .shadow_wr      (fab_shadow_wr),
      .shadow_ctx     (fab_shadow_ctx),
      .shadow         (fab_shadow),
      .drop_valid     (fab_drop_valid),
      .drop_reason    (fab_drop_reason),
      .drop_bytes     (fab_drop_bytes),
      .ram_ctl        (ram_ctl),
      .ram_err        (fab_ram_err),
      .init_done      (path_init_done[PATH_FAB])
  );

  logic pgear_valid;
  logic pgear_ready;
  mzp_reasm_beat_t pgear_beat;
  logic unused_proc_tmo_done;
  logic unused_proc_shadow_wr;
  logic [0:0] unused_proc_shadow_ctx;
  mzp_reasm_shadow_t unused_proc_shadow;

  mzp_reasm_pgear u_pgear (
      .clk           (clk),
      .rst_n         (rst_n),
      .run           (run),
      .now           (now),
      .shadow        (proc_shadow),
      .tmo           (proc_tmo),
      .tmo_seen      (proc_tmo_seen),
      .proc_rx_tvalid(proc_rx_tvalid),
      .proc_rx_tready(proc_rx_tready),
      .proc_rx_tdata (proc_rx_tdata),
      .proc_rx_tkeep (proc_rx_tkeep),
      .proc_rx_tlast (proc_rx_tlast),
      .proc_rx_tuser (proc_rx_tuser),
      .out_valid     (pgear_valid),
      .out_ready     (pgear_ready),
      .out_beat      (pgear_beat)
  );

  mzp_reasm_line #(
      .PATH        (PATH_PROC),
      .NUM_CTX     (1),
      .HAS_IH      (1'b1),
      .WR_DEPTH    (3),
      .FIN_DEPTH   (2),
      .RAM_ID_STATE(RAM_ID_BASE + 5),
      .RAM_ID_AUX  (RAM_ID_BASE + 6)
  ) u_proc (
      .clk           (clk),
      .rst_n         (rst_n),
      .run           (run),
      .now           (now),
      .timeout       (timeout),
      .in_valid      (pgear_valid),
      .in_ready      (pgear_ready),
      .in_beat       (pgear_beat),
      .pool_want     (pool_want[PATH_PROC]),
      .pool_refused  (pool_refused[PATH_PROC]),
      .pool_req_sent (pool_req_sent[PATH_PROC]),
      .pool_rsp_valid(pool_rsp_valid[PATH_PROC]),
      .pool_rsp      (pool_rsp),
      .areq_valid    (areq_valid[PATH_PROC]),
      .areq_ready    (areq_ready[PATH_PROC]),
      .areq          (areq[PATH_PROC]),
      .slot_wr       (slot_wr[PATH_PROC]),
      .slot_wr_ctx   (slot_wr_ctx),
      .slot_wr_data  (slot_wr_data),
      .wr_valid      (path_wr_valid[PATH_PROC]),
      .wr_ready      (path_wr_ready[PATH_PROC]),
      .wr            (path_wr[PATH_PROC]),
      .wr_valid1     (path_wr_valid1[PATH_PROC]),
      .wr_ready1     (path_wr_ready1[PATH_PROC]),
      .wr1           (path_wr1[PATH_PROC]),
      .wr_popped     (path_wr_popped[PATH_PROC]),
      .beat0_push    (beat0_push[PATH_PROC]),
      .beat0_wr      (beat0_wr),
      .beat0_room    (beat0_room[PATH_PROC]),
      .fin_valid     (fin_valid[PATH_PROC]),
      .fin_ready     (fin_ready[PATH_PROC]),
      .fin           (fin[PATH_PROC]),
      .fin_head_mark (fin_mark[PATH_PROC]),
      .rel_valid     (prel_valid[PATH_PROC]),
      .rel_ready     (prel_ready[PATH_PROC]),
      .rel           (prel[PATH_PROC]),
      .err_valid     (err_valid),
      .err_tag       (err_tag),
      .drop_valid    (drop_valid[1]),
      .drop_reason   (drop_reason[1]),
      .drop_bytes    (drop_bytes[1]),
      .tmo_valid     (1'b0),
      .tmo_ctx       (1'b0),
      .tmo_done      (unused_proc_tmo_done),
      .shadow_wr     (unused_proc_shadow_wr),
      .shadow_ctx    (unused_proc_shadow_ctx),
      .shadow        (unused_proc_shadow),
      .ram_ctl       (ram_ctl),
      .ram_err       (proc_ram_err),
      .init_done     (path_init_done[PATH_PROC])
  );

  assign drop_valid[3:2] = fab_drop_valid;
  assign drop_reason[2]  = fab_drop_reason[0];
  assign drop_reason[3]  = fab_drop_reason[1];
  assign drop_bytes[2]   = fab_drop_bytes[0];
  assign drop_bytes[3]   = fab_drop_bytes[1];

  // ---------------------------------------------------------------------------
  // Commit

  logic crel_valid;
  logic crel_ready;
  mzp_release_t crel;

  mzp_reasm_commit #(
      .CFG       (CFG),
      .chunk_wr_t(chunk_wr_t),
      .wr_rsp_t  (wr_rsp_t),
      .hdr_rec_t (hdr_rec_t),
      .RAM_ID    (RAM_ID_BASE + 7)
  ) u_commit (
      .clk            (clk),
      .rst_n          (rst_n),
      .fin_valid      (fin_valid),
      .fin_ready      (fin_ready),
      .fin            (fin),
      .fin_mark       (fin_mark),
      .path_wr_valid  (path_wr_valid),
      .path_wr_ready  (path_wr_ready),
      .path_wr        (path_wr),
      .path_wr_valid1 (path_wr_valid1),
      .path_wr_ready1 (path_wr_ready1),
      .path_wr1       (path_wr1),
      .path_wr_popped (path_wr_popped),
      .path_beat0_room(beat0_room),
      .path_beat0_push(beat0_push),
      .beat0_wr       (beat0_wr),
      .chunk_wr_valid (chunk_wr_valid),
      .chunk_wr_ready (chunk_wr_ready),
      .chunk_wr       (chunk_wr),
      .wr_rsp_valid   (wr_rsp_valid),
      .wr_rsp         (wr_rsp),
      .err_valid      (err_valid),
      .err_tag        (err_tag),
      .rel_valid      (crel_valid),
      .rel_ready      (crel_ready),
      .rel            (crel),
      .hdr_rec_valid  (hdr_rec_valid),
      .hdr_rec_ready  (hdr_rec_ready),
      .hdr_rec        (hdr_rec),
      .drop_valid     (commit_drop_valid),
      .drop_reason    (commit_drop_reason),
      .drop_bytes     (commit_drop_bytes),
      .commit_event   (commit_event),
      .ram_ctl        (ram_ctl),
      .ram_err        (ram_err[7]),
      .init_done      (commit_init_done)
  );

  assign drop_valid[5:4] = commit_drop_valid;
  assign drop_reason[4] = commit_drop_reason[0];
  assign drop_reason[5] = commit_drop_reason[1];
  assign drop_bytes[4] = commit_drop_bytes[0];
  assign drop_bytes[5] = commit_drop_bytes[1];

  // The shadow words of the scan report with their path's auxiliary RAMs
  assign ram_err[0] = line_ram_err[0];
  assign ram_err[1] = line_ram_err[1].valid ? line_ram_err[1] : scan_ram_err[0];
  assign ram_err[2] = fab_ram_err[0];
  assign ram_err[3] = fab_ram_err[1].valid ? fab_ram_err[1] : scan_ram_err[1];
  assign ram_err[4] = fab_ram_err[2];
  assign ram_err[5] = proc_ram_err[0];
  assign ram_err[6] = proc_ram_err[1];
  assign init_done = (&path_init_done) && commit_init_done && scan_init_done;

  // ---------------------------------------------------------------------------
  // Chunk allocation

  mzp_reasm_alloc #(
      .alloc_req_t(alloc_req_t),
      .alloc_rsp_t(alloc_rsp_t)
  ) u_alloc (
      .clk            (clk),
      .rst_n          (rst_n),
      .areq_valid     (areq_valid),
      .areq_ready     (areq_ready),
      .areq           (areq),
      .pool_want      (pool_want),
      .pool_refused   (pool_refused),
      .pool_req_sent  (pool_req_sent),
      .pool_rsp_valid (pool_rsp_valid),
      .pool_rsp       (pool_rsp),
      .slot_wr        (slot_wr),
      .slot_wr_ctx    (slot_wr_ctx),
      .slot_wr_data   (slot_wr_data),
      .alloc_req_valid(alloc_req_valid),
      .alloc_req_ready(alloc_req_ready),
      .alloc_req      (alloc_req),
      .alloc_rsp_valid(alloc_rsp_valid),
      .alloc_rsp      (alloc_rsp)
  );

  // ---------------------------------------------------------------------------
  // Releases

  localparam int unsigned NUM_REL = NUM_PATHS + 1;
  logic rel_src_valid[NUM_REL];
  release_t rel_src[NUM_REL];
  logic [1:0] rel_rr;
  logic [1:0] rel_pick;
  logic rel_any;
  logic rel_load;

  always_comb begin
    for (int p = 0; p < NUM_PATHS; p++) begin
      rel_src_valid[p] = prel_valid[p];
      rel_src[p] = prel[p];
    end
    rel_src_valid[NUM_PATHS] = crel_valid;
    rel_src[NUM_PATHS] = crel;
    rel_any = 1'b0;
    rel_pick = rel_rr;
    for (int i = NUM_REL - 1; i >= 0; i--) begin
      logic [1:0] s;
      s = 2'(rel_rr + 2'(i));
      if (rel_src_valid[s]) begin
        rel_any  = 1'b1;
        rel_pick = s;
      end
    end
  end

  assign rel_load = rel_any && (!rel_valid || rel_ready);

  always_comb begin
    for (int p = 0; p < NUM_PATHS; p++) prel_ready[p] = rel_load && (rel_pick == 2'(p));
    crel_ready = rel_load && (rel_pick == 2'(NUM_PATHS));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_valid <= 1'b0;
      rel_rr <= '0;
    end else begin
      if (rel_load) begin
        rel_valid <= 1'b1;
        rel_rr <= rel_pick + 1'b1;
      end else if (rel_ready) begin
        rel_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rel_load) rel <= rel_src[rel_pick];
  end

  // ---------------------------------------------------------------------------
  // Registers and counters

  logic [31:0] committed_count;
  logic [NUM_DROP_EV-1:0] drop_valid_q;
  mzp_reasm_reason_e drop_reason_q[NUM_DROP_EV];
  logic [DLEN_W-1:0] drop_bytes_q[NUM_DROP_EV];
  logic commit_event_q;
  logic overflow_q;
  logic csr_hit;
  logic [11:0] csr_offset;
  logic [CSR_DATA_W-1:0] csr_rdata;
  logic csr_decoded;

  assign csr_hit = csr_req.valid && (csr_req.addr[15:12] == CSR_BLK_REASM);
  assign csr_offset = csr_req.addr[11:0];

  // Register the events before counting, because some come late from the RAM decoders
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_valid_q <= '0;
      drop_reason_q <= '{default: DROP_NONE};
      drop_bytes_q <= '{default: '0};
      commit_event_q <= 1'b0;
      overflow_q <= 1'b0;
    end else begin
      drop_valid_q <= drop_valid;
      drop_reason_q <= drop_reason;
      drop_bytes_q <= drop_bytes;
      commit_event_q <= commit_event;
      overflow_q <= fab_overflow;
    end
  end

  // Count commits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      committed_count <= '0;
    end else begin
      committed_count <= committed_count + 32'(commit_event_q);
    end
  end

  // Report the registered drops, with their bytes, and the overflows to the statistics
  always_comb begin
    stat_drop = '0;
    for (int r = 1; r < NUM_REASONS; r++) begin
      for (int e = 0; e < NUM_DROP_EV; e++) begin
        if (drop_valid_q[e] && (drop_reason_q[e] == mzp_reasm_reason_e'(r))) begin
          stat_drop[r].packets = stat_drop[r].packets + 1'b1;
          stat_drop[r].bytes   = stat_drop[r].bytes + STAT_EVT_BYTES_W'(drop_bytes_q[e]);
        end
      end
    end
    stat_overflow = '0;
    stat_overflow.packets = STAT_EVT_PKTS_W'(overflow_q);
  end

  // Decode a register read
  always_comb begin
    csr_rdata   = '0;
    csr_decoded = 1'b1;
    if (csr_offset == REG_TIMEOUT) begin
      csr_rdata = 32'(timeout);
    end else if (csr_offset == REG_STATUS) begin
      csr_rdata = 32'(init_done);
    end else if (csr_offset == REG_COMMITTED) begin
      csr_rdata = committed_count;
    end else begin
      csr_decoded = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timeout <= TIMEOUT_RESET;
      csr_rsp <= '0;
    end else begin
      csr_rsp <= '0;
      if (csr_hit) begin
        csr_rsp.ack   <= 1'b1;
        csr_rsp.err   <= !csr_decoded;
        csr_rsp.rdata <= csr_req.we ? '0 : csr_rdata;
        if (csr_req.we && (csr_offset == REG_TIMEOUT)) timeout <= csr_req.wdata[TS_W-1:0];
      end
    end
  end

  // Register the drop event
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_evt <= '0;
    end else begin
      irq_evt <= '0;
      irq_evt[IRQ_REASM_DROP] <= |drop_valid;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions

  a_rel_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rel_valid && !rel_ready |=> rel_valid && $stable(
      rel
  ));
  a_idle_before_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      !run |-> !line_rx_tready && !proc_rx_tready && !fab_rx_credit);
  a_csr_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !csr_hit |=> !csr_rsp.ack);

endmodule
