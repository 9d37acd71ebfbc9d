dv/route/route_tb_pkg.sv
dv/route/tb_route.sv
