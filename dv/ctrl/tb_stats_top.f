+incdir+dv/top
dv/common/mzp_axi_if.sv
dv/common/mzp_axi_mem.sv
dv/common/mzp_axis_if.sv
dv/common/mzp_axil_if.sv
dv/common/mzp_fab_if.sv
dv/common/mzp_pkt_pkg.sv
dv/top/mzp_top_ctl_if.sv
dv/top/mzp_top_backdoor_if.sv
dv/top/mzp_top_env_pkg.sv
dv/top/mzp_top_cover.sv
dv/ctrl/tb_stats_top.sv
