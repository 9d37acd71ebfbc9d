// Top-level testbench

module tb_top;

  import mzp_pkg::*;
  import mzp_top_env_pkg::*;

  parameter int unsigned BUILD = MZP_BUILD_SMALL;
  localparam mzp_cfg_t CFG = mzp_cfg_preset(BUILD);

  logic clk = 1'b0;
  always #5 clk = ~clk;

  mzp_top_ctl_if ctl (.clk(clk));
  mzp_top_backdoor_if backdoor (.clk(clk));
  `include "tb_top_harness.svh"

  mzp_top_env env;

  initial begin
    env = new(CFG, ctl, axil, line_rx, line_tx, proc_rx, proc_tx, fab, mem0, mem1);
    backdoor.dut_path = $sformatf("%m.dut");
    env.backdoor = backdoor;
    env.run_test();
  end

endmodule
