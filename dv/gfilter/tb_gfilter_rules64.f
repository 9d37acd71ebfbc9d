dv/formal/mzp_gfilter_err_merge_props.sv
dv/gfilter/gfilter_tb_pkg.sv
dv/gfilter/tb_gfilter.sv
dv/gfilter/tb_gfilter_rules64.sv
