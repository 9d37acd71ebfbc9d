dv/resolve/resolve_tb_pkg.sv
dv/resolve/tb_resolve.sv
