+incdir+dv/ctrl
dv/ctrl/ctrl_axil_if.sv
dv/ctrl/ctrl_tb_pkg.sv
dv/ctrl/tb_scrub.sv
