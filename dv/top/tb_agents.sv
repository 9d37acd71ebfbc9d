// Stream agents looped back to back, without the block

module tb_agents;

  import mzp_pkg::*;
  import mzp_pkt_pkg::*;
  import mzp_top_env_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  mzp_axis_if #(
      .DATA_W(LINE_DATA_W),
      .ID_W  (IF_W)
  ) line (
      .clk  (clk),
      .rst_n(rst_n)
  );
  mzp_axis_if #(
      .DATA_W(PROC_DATA_W),
      .ID_W  (1)
  ) proc (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Collect what the sinks take, in order per port
  class loop_sink extends mzp_pkt_sink;
    mzp_packet sent[8][$];
    int unsigned errors;
    int unsigned seen;
    string name;
    function new(string name);
      this.name = name;
      errors = 0;
      seen = 0;
    endfunction
    virtual function void take(mzp_packet pkt, bit tuser, longint unsigned cycle);
      mzp_packet want;
      seen++;
      if (pkt.out_if >= 8 || sent[pkt.out_if].size() == 0) begin
        errors++;
        $display("ERROR %s: packet of %0d bytes that was never sent", name, pkt.size());
        return;
      end
      want = sent[pkt.out_if].pop_front();
      if (pkt.data != want.data || tuser != want.abort) begin
        errors++;
        $display("ERROR %s: %s came back as %0d bytes, tuser %0d", name, want.describe(),
                 pkt.size(), tuser);
      end
      if (name == "line" && pkt.out_if != want.in_if) begin
        errors++;
        $display("ERROR %s: %s came back on interface %0d", name, want.describe(), pkt.out_if);
      end
    endfunction
  endclass

  mzp_axis_source #(LINE_DATA_W, IF_W) line_source;
  mzp_axis_sink #(LINE_DATA_W, IF_W) line_sink;
  mzp_axis_source #(PROC_DATA_W, 1) proc_source;
  mzp_axis_sink #(PROC_DATA_W, 1) proc_sink;
  loop_sink line_check;
  loop_sink proc_check;

  initial begin
    int unsigned sizes[$] = '{1, 31, 32, 33, 64, 65, 129, 1500, 9216};
    int unsigned failures;
    line_check = new("line");
    proc_check = new("proc");
    line_source = new(line, "line source");
    line_sink = new(line, "line sink", line_check);
    proc_source = new(proc, "proc source");
    proc_sink = new(proc, "proc sink", proc_check);
    line_source.interleave_pct = 0;
    line_source.idle_pct = 20;
    line_sink.ready_pct = 60;
    proc_source.idle_pct = 10;
    proc_sink.ready_pct = 70;
    line_source.run();
    line_sink.run();
    proc_source.run();
    proc_sink.run();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // Packets of every size class, some with an abort on the last beat
    for (int i = 0; i < 90; i++) begin
      mzp_packet pkt;
      pkt = new();
      pkt.id = i;
      pkt.in_if = i % 5;
      pkt.resize(sizes[i%sizes.size()], i);
      if (i % 7 == 3) begin
        pkt.abort = 1'b1;
        pkt.abort_beat = (pkt.size() - 1) / (LINE_DATA_W / 8);
      end
      line_check.sent[pkt.in_if].push_back(pkt);
      line_source.send(pkt);
      pkt = pkt.copy();
      pkt.in_if = 0;
      if (pkt.abort) pkt.abort_beat = (pkt.size() - 1) / (PROC_DATA_W / 8);
      proc_check.sent[0].push_back(pkt);
      proc_source.send(pkt);
    end
    fork
      wait (line_source.idle() && proc_source.idle());
      repeat (100000) @(posedge clk);
    join_any
    repeat (20) @(posedge clk);
    $display("line: %0d packets in %0d beats, proc: %0d packets in %0d beats", line_check.seen,
             line_sink.beats, proc_check.seen, proc_sink.beats);
    failures = line_check.errors + proc_check.errors + line_sink.errors + proc_sink.errors;
    if (line_check.seen != 90 || proc_check.seen != 90) failures++;
    if (failures == 0) begin
      $display("PASS top_agents");
      $finish;
    end else begin
      $display("FAIL top_agents: %0d packets wrong or missing", failures);
      $fatal(1, "top_agents failed");
    end
  end

endmodule
