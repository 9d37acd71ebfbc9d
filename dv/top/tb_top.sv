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

  // Route table backdoor. The write ports of one wrapper at a time are forced while the environment
  // streams its words, so every word goes through the wrapper's own SECDED encoder. The banks share
  // one write-data net, which a force on a port reaches, so the RAMs are written one after another.
  `define MZP_TB_FORCE_RAM(index, path) \
    initial begin \
      forever begin \
        @(posedge backdoor.active[index]); \
        force path.req = backdoor.valid[index]; \
        force path.we = backdoor.valid[index]; \
        force path.addr = backdoor.addr[index]; \
        force path.wdata = backdoor.data[index]; \
        @(negedge backdoor.active[index]); \
        release path.req; \
        release path.we; \
        release path.addr; \
        release path.wdata; \
      end \
    end

  `MZP_TB_FORCE_RAM(0, dut.u_route.u_root4)
  `MZP_TB_FORCE_RAM(1, dut.u_route.u_root6)
  `MZP_TB_FORCE_RAM(2, dut.u_route.u_ring.g_bank[0].u_bank)
  `MZP_TB_FORCE_RAM(3, dut.u_route.u_ring.g_bank[1].u_bank)
  `MZP_TB_FORCE_RAM(4, dut.u_route.u_ring.g_bank[2].u_bank)
  `MZP_TB_FORCE_RAM(5, dut.u_route.u_ring.g_bank[3].u_bank)
  `MZP_TB_FORCE_RAM(6, dut.u_route.u_ring.g_bank[4].u_bank)
  `MZP_TB_FORCE_RAM(7, dut.u_route.u_ring.g_bank[5].u_bank)
  `MZP_TB_FORCE_RAM(8, dut.u_route.u_result.u_result)
  `undef MZP_TB_FORCE_RAM

  mzp_top_env env;

  initial begin
    env = new(CFG, ctl, axil, line_rx, line_tx, proc_rx, proc_tx, fab, mem0, mem1);
    env.backdoor = backdoor;
    env.run_test();
  end

endmodule
