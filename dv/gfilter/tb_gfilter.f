dv/gfilter/gfilter_tb_pkg.sv
dv/gfilter/tb_gfilter.sv
