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
dv/top/tb_top.sv
dv/top/tb_top_default.sv
dv/top/tb_top_if16.sv
dv/top/tb_top_ports4.sv
dv/top/tb_top_ports32.sv
dv/top/tb_agents.sv
dv/top/tb_top_flows1k.sv
dv/top/tb_top_flows16k.sv
dv/top/tb_top_rules64.sv
dv/top/tb_top_rules512.sv
