// Simulation of the formal checks

module tb_formal;

  localparam int unsigned CYCLES = 40000;
  localparam int unsigned RESET_EVERY = 700;
  localparam int unsigned NUM_FIFO = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [NUM_FIFO-1:0] in_valid;
  logic [NUM_FIFO-1:0][3:0] in_data;
  logic [NUM_FIFO-1:0] out_ready;
  logic [5:0] track;
  logic scrub_tick;
  logic inj_valid;
  logic [9:0] inj_bit;
  logic [2:0] inj_addr;
  logic [39:0] req;
  logic [39:0] mask;
  logic [5:0] ptr;
  logic free_pop;
  logic free_push;
  logic [2:0] free_push_desc;
  logic [2:0] held[$];
  int unsigned tracked_pops[NUM_FIFO];
  int unsigned free_pops;
  int unsigned injections;
  int unsigned failures;
  logic [NUM_FIFO-1:0] stalled = '0;

  always #5 clk = !clk;

  // Checks under test
  for (genvar k = 0; k < NUM_FIFO; k++) begin : g_fifo
    mzp_fifo_check #(
        .KIND (k),
        .DEPTH(4)
    ) u_check (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid[k]),
        .in_data  (in_data[k]),
        .out_ready(out_ready[k]),
        .track    (track),
        .scrub_tick(scrub_tick),
        .inj_valid(inj_valid && (k == 1 || k == 2)),
        .inj_bit  (inj_bit),
        .inj_addr (inj_addr)
    );
  end

  mzp_rr_pick_check #(
      .N(40)
  ) u_rr (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (req),
      .mask (mask),
      .ptr  (ptr)
  );

  mzp_qm_free_check #(
      .NUM_DESC(8)
  ) u_free (
      .clk       (clk),
      .rst_n     (rst_n),
      .pop       (free_pop),
      .push      (free_push),
      .push_desc (free_push_desc),
      .scrub_tick(scrub_tick),
      .inj_valid (1'b0),
      .inj_bit   ('0),
      .inj_addr  ('0)
  );

  // Note the entries offered and not taken at each edge
  always @(posedge clk) begin
    for (int k = 0; k < NUM_FIFO; k++) stalled[k] <= in_valid[k] && !fifo_ready(k);
  end

  // Count the tracked pops that the order checks compared
  always_ff @(posedge clk) begin
    for (int k = 0; k < NUM_FIFO; k++) begin
      case (k)
        0: if (rst_n && g_fifo[0].u_check.pop && g_fifo[0].u_check.pops == track) tracked_pops[0]++;
        1: if (rst_n && g_fifo[1].u_check.pop && g_fifo[1].u_check.pops == track) tracked_pops[1]++;
        2: if (rst_n && g_fifo[2].u_check.pop && g_fifo[2].u_check.pops == track) tracked_pops[2]++;
        default:
        if (rst_n && g_fifo[3].u_check.pop && g_fifo[3].u_check.pops == track) tracked_pops[3]++;
      endcase
    end
    if (rst_n && free_pop) free_pops++;
  end

  function automatic bit fifo_ready(int k);
    case (k)
      0: return g_fifo[0].u_check.in_ready;
      1: return g_fifo[1].u_check.in_ready;
      2: return g_fifo[2].u_check.in_ready;
      default: return g_fifo[3].u_check.in_ready;
    endcase
  endfunction

  // Drive legal random stimulus, with a reset now and then
  initial begin
    int unsigned since_reset;
    bit injected;
    in_valid = '0;
    in_data = '0;
    out_ready = '0;
    track = 6'($urandom_range(0, 15));
    scrub_tick = 1'b0;
    inj_valid = 1'b0;
    inj_bit = '0;
    inj_addr = '0;
    req = '0;
    mask = '0;
    ptr = '0;
    free_pop = 1'b0;
    free_push = 1'b0;
    free_push_desc = '0;
    since_reset = 0;
    injected = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle % 5000 == 0) $display("formal sim: cycle %0d", cycle);
      since_reset++;
      if (since_reset == RESET_EVERY) begin
        rst_n = 1'b0;
        held.delete();
        track = 6'($urandom_range(0, 15));
        injected = 1'b0;
      end else if (since_reset == RESET_EVERY + 2) begin
        rst_n = 1'b1;
        since_reset = 0;
      end
      // Hold an offered entry until it is taken, as the skid buffer requires
      for (int k = 0; k < NUM_FIFO; k++) begin
        if (!stalled[k] || !rst_n) begin
          in_valid[k] = ($urandom_range(0, 3) != 0);
          in_data[k] = 4'($urandom);
        end
        out_ready[k] = ($urandom_range(0, 2) != 0);
      end
      scrub_tick = ($urandom_range(0, 7) == 0);
      inj_valid = !injected && ($urandom_range(0, 200) == 0);
      if (inj_valid) begin
        injected = 1'b1;
        injections++;
      end
      inj_bit = 10'($urandom_range(0, 8));
      inj_addr = 3'($urandom_range(0, 3));
      req = {$urandom, $urandom};
      mask = {$urandom, $urandom};
      ptr = 6'($urandom_range(0, 39));

      // Pop only a valid head and return only descriptors held
      free_pop = rst_n && u_free.init_done && u_free.head_valid && ($urandom_range(0, 2) != 0);
      free_push = rst_n && u_free.init_done && (held.size() != 0) && ($urandom_range(0, 2) == 0);
      if (free_push) begin
        int unsigned idx;
        idx = $urandom_range(0, held.size() - 1);
        free_push_desc = held[idx];
        held.delete(idx);
      end
      if (free_pop) held.push_back(u_free.head);
    end

    $display("formal sim: tracked pops %0d %0d %0d %0d, free-list pops %0d, injections %0d",
             tracked_pops[0], tracked_pops[1], tracked_pops[2], tracked_pops[3], free_pops,
             injections);
    for (int k = 0; k < NUM_FIFO; k++) begin
      if (tracked_pops[k] < 20) begin
        $display("FAIL: FIFO kind %0d compared only %0d pops", k, tracked_pops[k]);
        failures++;
      end
    end
    if (free_pops < 1000) begin
      $display("FAIL: free list popped only %0d times", free_pops);
      failures++;
    end
    if (failures == 0) $display("PASS formal_sim");
    $finish;
  end

endmodule
