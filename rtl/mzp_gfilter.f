rtl/gfilter/mzp_gfilter_pkg.sv
rtl/gfilter/mzp_gfilter_delay.sv
rtl/gfilter/mzp_gfilter_mem.sv
rtl/gfilter/mzp_gfilter_level.sv
rtl/gfilter/mzp_gfilter_search.sv
rtl/gfilter/mzp_gfilter_encode.sv
rtl/gfilter/mzp_gfilter_err_merge.sv
rtl/gfilter/mzp_gfilter_window.sv
rtl/gfilter/mzp_gfilter_regs.sv
rtl/gfilter/mzp_gfilter.sv
