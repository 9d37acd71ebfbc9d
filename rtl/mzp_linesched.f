rtl/linesched/mzp_linesched_pkg.sv
rtl/linesched/mzp_linesched_shaper.sv
rtl/linesched/mzp_linesched_cal_find.sv
rtl/linesched/mzp_linesched_cal_rams.sv
rtl/linesched/mzp_linesched_cal.sv
rtl/linesched/mzp_linesched_proc.sv
rtl/linesched/mzp_linesched_tbl.sv
rtl/linesched/mzp_linesched_regs.sv
rtl/linesched/mzp_linesched_cmdq.sv
rtl/linesched/mzp_linesched_flight.sv
rtl/linesched/mzp_linesched_beq.sv
rtl/linesched/mzp_linesched_lens.sv
rtl/linesched/mzp_linesched_behold.sv
rtl/linesched/mzp_linesched.sv
