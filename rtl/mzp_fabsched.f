rtl/fabsched/mzp_fabsched.sv
