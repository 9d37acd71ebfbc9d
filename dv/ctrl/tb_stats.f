dv/ctrl/tb_stats.sv
