dv/fabsched/tb_fabsched_xchg.sv
