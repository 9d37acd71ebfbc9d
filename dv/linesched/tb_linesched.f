dv/linesched/tb_linesched.sv
