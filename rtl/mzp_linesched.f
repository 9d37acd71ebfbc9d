rtl/linesched/mzp_linesched_pkg.sv
rtl/linesched/mzp_linesched_shaper.sv
rtl/linesched/mzp_linesched_cal.sv
rtl/linesched/mzp_linesched_proc.sv
rtl/linesched/mzp_linesched.sv
