dv/exact/exact_tb_pkg.sv
dv/exact/tb_exact.sv
