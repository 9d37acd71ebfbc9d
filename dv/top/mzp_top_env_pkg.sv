// Top-level verification environment

package mzp_top_env_pkg;

  import mzp_pkg::*;
  import mzp_pkt_pkg::*;
  import mzp_axi_mem_pkg::*;
  // Import std by name, because Verilator stops on the covergroups of the classes without it
  import std::*;

  `include "mzp_top_regs.svh"
  `include "mzp_top_model.svh"
  `include "mzp_top_exchange.svh"
  `include "mzp_top_fabric.svh"
  `include "mzp_top_sb.svh"
  `include "mzp_top_stats_check.svh"
  `include "mzp_top_env.svh"
  `include "mzp_top_errors.svh"
  `include "mzp_top_review.svh"
  `include "mzp_top_default.svh"
  `include "mzp_top_class_tables.svh"
  `include "mzp_top_class.svh"
  `include "mzp_top_congestion.svh"
  `include "mzp_top_ram_errors.svh"
  `include "mzp_top_qstate_errors.svh"
  `include "mzp_top_xchg.svh"
  `include "mzp_top_update_model.svh"
  `include "mzp_top_updates.svh"
  `include "mzp_top_sched_model.svh"
  `include "mzp_top_sched.svh"
  `include "mzp_top_reasm.svh"

endpackage
