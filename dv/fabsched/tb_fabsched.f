dv/fabsched/tb_fabsched.sv
