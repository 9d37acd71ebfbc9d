rtl/ctrl/mzp_stats_pkg.sv
rtl/ctrl/mzp_stats_bank.sv
rtl/ctrl/mzp_stats_tap.sv
rtl/ctrl/mzp_stats_merge.sv
rtl/ctrl/mzp_stats.sv
