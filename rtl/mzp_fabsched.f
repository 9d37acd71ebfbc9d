rtl/fabsched/mzp_fabsched_pkg.sv
rtl/fabsched/mzp_fabsched_alloc.sv
rtl/fabsched/mzp_fabsched_kept.sv
rtl/fabsched/mzp_fabsched_xchg_in.sv
rtl/fabsched/mzp_fabsched_xchg_cells.sv
rtl/fabsched/mzp_fabsched_xchg.sv
rtl/fabsched/mzp_fabsched_pace.sv
rtl/fabsched/mzp_fabsched.sv
