// FIFO, RAM FIFO and skid buffer test against a queue model

module tb_fifo_check #(
    parameter string NAME = "fifo",
    parameter int unsigned KIND = 0,
    parameter int unsigned DEPTH = 5,
    parameter bit READ_REG = 1'b0
) (
    input  logic clk,
    input  logic rst_n,
    output logic done,
    output int   failures
);

  import mzp_pkg::*;

  typedef logic [19:0] word_t;

  localparam int unsigned CW = $clog2(DEPTH + 4);

  logic in_valid;
  logic in_ready;
  word_t in_data;
  logic out_valid;
  logic out_ready;
  word_t out_data;
  logic out_err;
  logic [CW-1:0] count;
  mzp_ram_ctl_t ctl;
  mzp_ram_err_t err;
  logic init_done;

  generate
    if (KIND == 0) begin : g_fifo
      logic [$clog2(DEPTH+1)-1:0] fifo_count;
      mzp_fifo #(
          .T    (word_t),
          .DEPTH(DEPTH)
      ) u_dut (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (in_valid),
          .in_ready (in_ready),
          .in_data  (in_data),
          .out_valid(out_valid),
          .out_ready(out_ready),
          .out_data (out_data),
          .count    (fifo_count)
      );
      assign count = CW'(fifo_count);
      assign out_err = 1'b0;
      assign init_done = 1'b1;
    end else if (KIND == 1) begin : g_fifo_ram
      logic [$clog2(DEPTH+3+READ_REG)-1:0] fifo_count;
      mzp_fifo_ram #(
          .T       (word_t),
          .DEPTH   (DEPTH),
          .RAM_ID  (9),
          .READ_REG(READ_REG)
      ) u_dut (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (in_valid),
          .in_ready (in_ready),
          .in_data  (in_data),
          .out_valid(out_valid),
          .out_ready(out_ready),
          .out_data (out_data),
          .out_err  (out_err),
          .count    (fifo_count),
          .ctl      (ctl),
          .err      (err),
          .init_done(init_done)
      );
      assign count = CW'(fifo_count);
    end else begin : g_skid
      mzp_skid #(
          .T(word_t)
      ) u_dut (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (in_valid),
          .in_ready (in_ready),
          .in_data  (in_data),
          .out_valid(out_valid),
          .out_ready(out_ready),
          .out_data (out_data)
      );
      assign count = '0;
      assign out_err = 1'b0;
      assign init_done = 1'b1;
    end
  endgenerate

  word_t queue[$];
  int unsigned pushes;
  int unsigned pops;
  int unsigned full_cycles;
  int unsigned stream_cycles;

  task automatic fail(input string what);
    failures++;
    if (failures <= 10) $display("  %s: %s", NAME, what);
  endtask

  // Run one phase with the given push and pop probabilities
  bit held;

  task automatic phase(input int cycles, input int push_percent, input int pop_percent);
    for (int c = 0; c < cycles; c++) begin
      // Keep an offered word until it is taken
      if (!held) begin
        in_valid = ($urandom_range(99) < push_percent);
        in_data  = word_t'($urandom);
      end
      out_ready = ($urandom_range(99) < pop_percent);
      @(posedge clk);
      if (KIND != 2 && count != CW'(queue.size())) begin
        fail($sformatf("count %0d, model %0d", count, queue.size()));
      end
      if (KIND == 0 && queue.size() == DEPTH) full_cycles++;
      if (out_valid && out_ready && in_valid && in_ready) stream_cycles++;
      if (out_valid && out_ready) begin
        if (queue.size() == 0) begin
          fail("pop from an empty model");
        end else if (out_data != queue[0] || out_err) begin
          fail($sformatf("popped %h err %0d, model %h", out_data, out_err, queue[0]));
          void'(queue.pop_front());
        end else begin
          void'(queue.pop_front());
        end
        pops++;
      end
      if (in_valid && in_ready) begin
        queue.push_back(in_data);
        pushes++;
        held = 1'b0;
      end else begin
        held = in_valid;
      end
      if (KIND == 0 && !in_ready && queue.size() < DEPTH) fail("not ready below full");
      #1;
    end
  endtask

  initial begin
    done = 1'b0;
    failures = 0;
    pushes = 0;
    pops = 0;
    full_cycles = 0;
    stream_cycles = 0;
    in_valid = 1'b0;
    in_data = '0;
    out_ready = 1'b0;
    ctl = '0;
    held = 1'b0;
    wait (rst_n);
    @(posedge clk);
    #1;

    if (KIND == 1) begin
      $display("%s: initialization", NAME);
      if (in_ready) fail("ready before initialization");
      ctl.init_start = 1'b1;
      @(posedge clk);
      #1;
      ctl = '0;
      while (!init_done) begin
        if (in_ready || out_valid) fail("ready or valid during initialization");
        @(posedge clk);
        #1;
      end
    end

    $display("%s: depth %0d, read register %0d, random push and pop", NAME, DEPTH, READ_REG);
    phase(3000, 50, 50);
    $display("%s: backpressure", NAME);
    phase(2000, 90, 20);
    $display("%s: drain", NAME);
    phase(2000, 20, 90);
    $display("%s: full rate", NAME);
    stream_cycles = 0;
    phase(2000, 100, 100);
    if (stream_cycles < 1900)
      fail($sformatf("only %0d transfers in 2000 cycles at full rate", stream_cycles));
    // Let the last offered word go in, then drain
    while (held) phase(1, 0, 100);
    phase(200, 0, 100);
    if (queue.size() != 0) fail($sformatf("%0d words left after drain", queue.size()));
    if (KIND == 0 && full_cycles == 0) fail("never full");
    $display("%s: %0d pushes, %0d pops, %0d failures", NAME, pushes, pops, failures);
    done = 1'b1;
  end

endmodule

module tb_fifo;

  logic clk;
  logic rst_n;
  logic [5:0] done;
  int failures[6];

  initial clk = 1'b0;
  always #5 clk = !clk;

  initial begin
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
  end

  tb_fifo_check #(
      .NAME ("fifo5"),
      .KIND (0),
      .DEPTH(5)
  ) u_fifo5 (
      .clk(clk),
      .rst_n(rst_n),
      .done(done[0]),
      .failures(failures[0])
  );
  tb_fifo_check #(
      .NAME ("fifo1"),
      .KIND (0),
      .DEPTH(1)
  ) u_fifo1 (
      .clk(clk),
      .rst_n(rst_n),
      .done(done[1]),
      .failures(failures[1])
  );
  tb_fifo_check #(
      .NAME ("fifo_ram"),
      .KIND (1),
      .DEPTH(300)
  ) u_fifo_ram (
      .clk(clk),
      .rst_n(rst_n),
      .done(done[2]),
      .failures(failures[2])
  );
  tb_fifo_check #(
      .NAME ("skid"),
      .KIND (2),
      .DEPTH(2)
  ) u_skid (
      .clk(clk),
      .rst_n(rst_n),
      .done(done[3]),
      .failures(failures[3])
  );

  tb_fifo_check #(
      .NAME    ("fifo_ram_rr"),
      .KIND    (1),
      .DEPTH   (300),
      .READ_REG(1'b1)
  ) u_fifo_ram_rr (
      .clk(clk),
      .rst_n(rst_n),
      .done(done[4]),
      .failures(failures[4])
  );
  tb_fifo_check #(
      .NAME    ("fifo_ram_flops_rr"),
      .KIND    (1),
      .DEPTH   (100),
      .READ_REG(1'b1)
  ) u_fifo_ram_flops_rr (
      .clk(clk),
      .rst_n(rst_n),
      .done(done[5]),
      .failures(failures[5])
  );

  initial begin
    int total;
    wait (&done);
    total = 0;
    foreach (failures[i]) total += failures[i];
    if (total == 0) begin
      $display("PASS fifo");
    end else begin
      $display("FAIL fifo: %0d mismatches", total);
      $fatal(1);
    end
    $finish;
  end

endmodule
