// Memory port channel

module mzp_memport_chan #(
    parameter mzp_pkg::mzp_cfg_t CFG = mzp_pkg::MZP_CFG_DEFAULT,
    parameter int unsigned SLOT_W = 8,
    parameter int unsigned BATCH_W = 5,
    parameter int unsigned WR_QUEUE_DEPTH = 4,
    parameter int unsigned RD_QUEUE_DEPTH = 4,
    parameter int unsigned WR_OUTSTANDING = 32,
    localparam int unsigned ADDR_W = mzp_pkg::MEM_ADDR_W,
    localparam int unsigned DATA_W = mzp_pkg::MEM_DATA_W,
    localparam int unsigned STRB_W = mzp_pkg::MEM_STRB_W,
    localparam int unsigned ID_W = mzp_pkg::MEM_ID_W,
    localparam int unsigned STREAM_W = 2
) (
    input logic clk,
    input logic rst_n,
    input logic run,

    // Batch limits and stream regions of the reorder buffer
    input logic [BATCH_W-1:0] rd_batch,
    input logic [BATCH_W-1:0] wr_batch,
    input logic [mzp_pkg::NUM_RD_SRC-1:0][SLOT_W-1:0] region_first,
    input logic [mzp_pkg::NUM_RD_SRC-1:0][SLOT_W-1:0] region_last,

    // Chunk writes
    input  logic              chunk_wr_valid,
    output logic              chunk_wr_ready,
    input  logic [ADDR_W-1:0] chunk_wr_addr,
    input  logic [DATA_W-1:0] chunk_wr_data,
    input  logic [STRB_W-1:0] chunk_wr_strb,

    // Ring writes
    input  logic              ring_wr_valid,
    output logic              ring_wr_ready,
    input  logic [ADDR_W-1:0] ring_wr_addr,
    input  logic [DATA_W-1:0] ring_wr_data,

    // Write responses
    output logic chunk_wr_done,
    output logic ring_wr_done,
    output logic wr_done_err,

    // Accepted reads
    input  logic                rd_valid,
    output logic                rd_ready,
    input  logic [  ADDR_W-1:0] rd_addr,
    input  logic [         1:0] rd_len,
    input  logic                rd_ring,
    input  logic [STREAM_W-1:0] rd_stream,
    input  logic [  SLOT_W-1:0] rd_slot,

    // Returned read beats
    input  logic              beat_ready,
    output logic              beat_valid,
    output logic              beat_ring,
    output logic [SLOT_W-1:0] beat_slot,
    output logic [DATA_W-1:0] beat_data,
    output logic              beat_err,

    // Counter events
    output logic wr_beat_evt,
    output logic wr_err_evt,
    output logic rd_beat_evt,
    output logic rd_err_evt,

    // AXI4 master
    output logic [  ID_W-1:0] awid,
    output logic [ADDR_W-1:0] awaddr,
    output logic [       7:0] awlen,
    output logic [       2:0] awsize,
    output logic [       1:0] awburst,
    output logic              awvalid,
    input  logic              awready,
    output logic [DATA_W-1:0] wdata,
    output logic [STRB_W-1:0] wstrb,
    output logic              wlast,
    output logic              wvalid,
    input  logic              wready,
    input  logic [  ID_W-1:0] bid,
    input  logic [       1:0] bresp,
    input  logic              bvalid,
    output logic              bready,
    output logic [  ID_W-1:0] arid,
    output logic [ADDR_W-1:0] araddr,
    output logic [       7:0] arlen,
    output logic [       2:0] arsize,
    output logic [       1:0] arburst,
    output logic              arvalid,
    input  logic              arready,
    input  logic [  ID_W-1:0] rid,
    input  logic [DATA_W-1:0] rdata,
    input  logic [       1:0] rresp,
    input  logic              rlast,
    input  logic              rvalid,
    output logic              rready
);

  import mzp_pkg::*;

  localparam int unsigned NUM_IDS = CFG.rd_outstanding;
  localparam int unsigned IDX_W = $clog2(NUM_IDS);
  localparam logic [2:0] SIZE_64B = 3'd6;
  localparam logic [1:0] BURST_INCR = 2'b01;

  typedef enum logic {
    MODE_READ  = 1'b0,
    MODE_WRITE = 1'b1
  } mode_e;

  typedef struct packed {
    logic ring;
    logic [STRB_W-1:0] strb;
    logic [DATA_W-1:0] data;
    logic [ADDR_W-1:0] addr;
  } wr_entry_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [STREAM_W-1:0] stream;
    logic ring;
    logic [1:0] len;
    logic [ADDR_W-1:0] addr;
  } rd_entry_t;

  typedef struct packed {
    logic [STRB_W-1:0] strb;
    logic [DATA_W-1:0] data;
  } w_beat_t;

  typedef struct packed {
    logic [IDX_W-1:0] id;
    logic [1:0] len;
    logic [ADDR_W-1:0] addr;
  } ar_t;

  // Write arbitration
  logic wr_pick_ring;
  logic wr_rr_ring;
  wr_entry_t wr_in;
  logic wr_in_valid;
  logic wr_in_ready;
  logic wr_out_valid;
  wr_entry_t wr_out;
  logic [$clog2(WR_QUEUE_DEPTH+1)-1:0] wr_count;

  // Write issue
  logic aw_free;
  logic w_free;
  logic load_wr;
  logic tag_in_ready;
  logic tag_out_valid;
  logic tag_out_ring;
  logic [$clog2(WR_OUTSTANDING+1)-1:0] tag_count;
  logic b_valid_q;
  logic b_err_q;
  w_beat_t w_in;
  w_beat_t w_out;

  // Read issue
  rd_entry_t rd_in;
  logic rd_out_valid;
  rd_entry_t rd_out;
  logic [$clog2(RD_QUEUE_DEPTH+1)-1:0] rd_count;
  logic [NUM_IDS-1:0] id_busy;
  logic id_free_any;
  logic [IDX_W-1:0] id_free;
  logic ar_free;
  logic load_ar;
  ar_t ar_in;
  ar_t ar_out;

  // Read ID table
  logic id_ring_q[NUM_IDS];
  logic [STREAM_W-1:0] id_stream_q[NUM_IDS];
  logic [SLOT_W-1:0] id_slot_q[NUM_IDS];
  logic [1:0] id_left_q[NUM_IDS];

  // Read return stage
  logic r_valid_q;
  logic [IDX_W-1:0] r_id_q;
  logic [DATA_W-1:0] r_data_q;
  logic r_err_q;
  logic r_last_q;
  logic [SLOT_W-1:0] beat_slot_next;
  logic [SLOT_W-1:0] beat_first;
  logic [SLOT_W-1:0] beat_last;

  // Batch state
  mode_e mode_q;
  logic [BATCH_W-1:0] batch_count_q;
  logic rd_waiting;
  logic wr_waiting;
  logic rd_can;
  logic wr_can;
  logic batch_end;
  logic [BATCH_W-1:0] batch_limit;
  logic [BATCH_W-1:0] batch_count_next;
  logic issue;
  mode_e issue_mode;

  // Pick between chunk and ring writes, alternating under contention
  always_comb begin
    wr_pick_ring = ring_wr_valid && (!chunk_wr_valid || wr_rr_ring);
    wr_in_valid  = run && (chunk_wr_valid || ring_wr_valid);
    wr_in.ring   = wr_pick_ring;
    wr_in.addr   = wr_pick_ring ? ring_wr_addr : chunk_wr_addr;
    wr_in.data   = wr_pick_ring ? ring_wr_data : chunk_wr_data;
    wr_in.strb   = wr_pick_ring ? '1 : chunk_wr_strb;
  end

  assign chunk_wr_ready = run && wr_in_ready && !wr_pick_ring;
  assign ring_wr_ready  = run && wr_in_ready && wr_pick_ring;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_rr_ring <= 1'b0;
    end else if (wr_in_valid && wr_in_ready) begin
      wr_rr_ring <= !wr_pick_ring;
    end
  end

  mzp_fifo #(
      .T    (wr_entry_t),
      .DEPTH(WR_QUEUE_DEPTH)
  ) u_wr_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wr_in_valid),
      .in_ready (wr_in_ready),
      .in_data  (wr_in),
      .out_valid(wr_out_valid),
      .out_ready(load_wr),
      .out_data (wr_out),
      .count    (wr_count)
  );

  // Queue accepted reads
  always_comb begin
    rd_in.addr = rd_addr;
    rd_in.len = rd_len;
    rd_in.ring = rd_ring;
    rd_in.stream = rd_stream;
    rd_in.slot = rd_slot;
  end

  mzp_fifo #(
      .T    (rd_entry_t),
      .DEPTH(RD_QUEUE_DEPTH)
  ) u_rd_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rd_valid),
      .in_ready (rd_ready),
      .in_data  (rd_in),
      .out_valid(rd_out_valid),
      .out_ready(load_ar),
      .out_data (rd_out),
      .count    (rd_count)
  );

  // Find the lowest free read ID
  always_comb begin
    id_free_any = 1'b0;
    id_free = '0;
    for (int i = NUM_IDS - 1; i >= 0; i--) begin
      if (!id_busy[i]) begin
        id_free_any = 1'b1;
        id_free = IDX_W'(i);
      end
    end
  end

  // Issue the batch's kind, or the other kind in a cycle where the batch's kind cannot go
  assign rd_waiting = rd_out_valid && id_free_any;
  assign wr_waiting = wr_out_valid && tag_in_ready;
  assign rd_can = rd_waiting && ar_free;
  assign wr_can = wr_waiting && aw_free && w_free;
  assign load_ar = run && rd_can && ((mode_q == MODE_READ) || !wr_can);
  assign load_wr = run && wr_can && ((mode_q == MODE_WRITE) || !rd_can);
  assign issue = load_ar || load_wr;
  assign issue_mode = load_wr ? MODE_WRITE : MODE_READ;

  // An issue of the other kind starts a new batch of that kind
  assign batch_count_next = (issue_mode == mode_q) ? batch_count_q + 1'b1 : BATCH_W'(1);
  assign batch_limit = load_wr ? wr_batch : rd_batch;
  assign batch_end = issue && (batch_count_next >= batch_limit);

  // At the end of a batch turn to the other kind if it waits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_q <= MODE_WRITE;
      batch_count_q <= '0;
    end else if (issue) begin
      if (batch_end) begin
        batch_count_q <= '0;
        if (issue_mode == MODE_READ) mode_q <= wr_waiting ? MODE_WRITE : MODE_READ;
        else mode_q <= rd_waiting ? MODE_READ : MODE_WRITE;
      end else begin
        batch_count_q <= batch_count_next;
        mode_q <= issue_mode;
      end
    end
  end

  // Buffer the write address and data apart, so that each AXI channel drains on its own ready
  assign w_in = '{strb: wr_out.strb, data: wr_out.data};

  mzp_skid #(
      .T(logic [ADDR_W-1:0])
  ) u_aw_buf (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (load_wr),
      .in_ready (aw_free),
      .in_data  (wr_out.addr),
      .out_valid(awvalid),
      .out_ready(awready),
      .out_data (awaddr)
  );

  mzp_skid #(
      .T(w_beat_t)
  ) u_w_buf (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (load_wr),
      .in_ready (w_free),
      .in_data  (w_in),
      .out_valid(wvalid),
      .out_ready(wready),
      .out_data (w_out)
  );

  // Remember the requester of every write in flight
  mzp_fifo #(
      .T    (logic),
      .DEPTH(WR_OUTSTANDING)
  ) u_tag_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (load_wr),
      .in_ready (tag_in_ready),
      .in_data  (wr_out.ring),
      .out_valid(tag_out_valid),
      .out_ready(b_valid_q),
      .out_data (tag_out_ring),
      .count    (tag_count)
  );

  // Register write responses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
      b_err_q   <= 1'b0;
    end else begin
      b_valid_q <= bvalid;
      b_err_q   <= bvalid && bresp[1];
    end
  end

  assign chunk_wr_done = b_valid_q && !tag_out_ring;
  assign ring_wr_done = b_valid_q && tag_out_ring;
  assign wr_done_err = b_err_q;

  // Buffer the read address
  assign ar_in = '{id: id_free, len: rd_out.len, addr: rd_out.addr};

  mzp_skid #(
      .T(ar_t)
  ) u_ar_buf (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (load_ar),
      .in_ready (ar_free),
      .in_data  (ar_in),
      .out_valid(arvalid),
      .out_ready(arready),
      .out_data (ar_out)
  );

  // Register returned read beats
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
      r_id_q    <= '0;
      r_err_q   <= 1'b0;
      r_last_q  <= 1'b0;
    end else begin
      r_valid_q <= rvalid && rready;
      if (rvalid && rready) begin
        r_id_q   <= IDX_W'(rid);
        r_err_q  <= rresp[1];
        r_last_q <= rlast;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rvalid && rready) r_data_q <= rdata;
  end

  // Step a stream beat to the next slot of its region
  always_comb begin
    beat_first = '0;
    beat_last  = '0;
    for (int s = 0; s < NUM_RD_SRC; s++) begin
      if (id_stream_q[r_id_q] == STREAM_W'(s)) begin
        beat_first = region_first[s];
        beat_last  = region_last[s];
      end
    end
    beat_slot_next = id_slot_q[r_id_q] + 1'b1;
    if (id_slot_q[r_id_q] == beat_last) beat_slot_next = beat_first;
  end

  // Track read IDs from issue to last beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_busy <= '0;
      for (int i = 0; i < NUM_IDS; i++) begin
        id_ring_q[i]   <= 1'b0;
        id_stream_q[i] <= '0;
        id_slot_q[i]   <= '0;
        id_left_q[i]   <= '0;
      end
    end else begin
      if (r_valid_q) begin
        id_slot_q[r_id_q] <= beat_slot_next;
        id_left_q[r_id_q] <= id_left_q[r_id_q] - 1'b1;
        if (r_last_q) id_busy[r_id_q] <= 1'b0;
      end
      if (load_ar) begin
        id_busy[id_free]     <= 1'b1;
        id_ring_q[id_free]   <= rd_out.ring;
        id_stream_q[id_free] <= rd_out.stream;
        id_slot_q[id_free]   <= rd_out.slot;
        id_left_q[id_free]   <= rd_out.len;
      end
    end
  end

  assign beat_valid = r_valid_q;
  assign beat_ring  = id_ring_q[r_id_q];
  assign beat_slot  = id_slot_q[r_id_q];
  assign beat_data  = r_data_q;
  assign beat_err   = r_err_q;

  // Only the error bit of a response matters, and the queue levels are not needed
  logic unused_ok;
  assign unused_ok = ^{bresp[0], rresp[0], wr_count, tag_count, rd_count};

  // Count beats and error responses
  assign wr_beat_evt = wvalid && wready;
  assign wr_err_evt = b_valid_q && b_err_q;
  assign rd_beat_evt = r_valid_q;
  assign rd_err_evt = r_valid_q && r_err_q;

  // Drive the AXI4 master
  assign awid = '0;
  assign awlen = '0;
  assign awsize = SIZE_64B;
  assign awburst = BURST_INCR;
  assign wdata = w_out.data;
  assign wstrb = w_out.strb;
  assign wlast = 1'b1;
  assign bready = 1'b1;
  assign arid = ID_W'(ar_out.id);
  assign araddr = ar_out.addr;
  assign arlen = 8'(ar_out.len);
  assign arsize = SIZE_64B;
  assign arburst = BURST_INCR;
  assign rready = beat_ready;

  // Assertions
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      {arid, araddr, arlen}
  ));
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      awaddr
  ));
  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb}
  ));
  a_no_issue_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) !run |-> !load_ar && !load_wr);
  a_one_kind :
  assert property (@(posedge clk) disable iff (!rst_n) !(load_ar && load_wr));
  a_no_idle_issue :
  assert property (@(posedge clk) disable iff (!rst_n) run && (rd_can || wr_can) |-> issue);
  a_rd_push_ready :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> rd_ready);
  a_b_expected :
  assert property (@(posedge clk) disable iff (!rst_n) b_valid_q |-> tag_out_valid)
  else $error("mzp_memport_chan: write response with no write in flight");
  a_b_id :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid |-> bid == '0);
  a_r_id_busy :
  assert property (@(posedge clk) disable iff (!rst_n) r_valid_q |-> id_busy[r_id_q])
  else $error("mzp_memport_chan: read data for an idle ID");
  a_r_id_range :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> 32'(rid) < NUM_IDS);
  a_r_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_valid_q |-> r_last_q == (id_left_q[r_id_q] == '0))
  else $error("mzp_memport_chan: RLAST does not match the burst length");
  a_load_free_id :
  assert property (@(posedge clk) disable iff (!rst_n) load_ar |-> !id_busy[id_free]);

endmodule
