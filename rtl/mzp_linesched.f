rtl/linesched/mzp_linesched.sv
