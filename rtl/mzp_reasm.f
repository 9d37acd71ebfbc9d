rtl/reasm/mzp_reasm_pkg.sv
rtl/reasm/mzp_reasm_fifo2.sv
rtl/reasm/mzp_reasm_wrq.sv
rtl/reasm/mzp_reasm_outq.sv
rtl/reasm/mzp_reasm_cellq.sv
rtl/reasm/mzp_reasm_werr.sv
rtl/reasm/mzp_reasm_fab_place.sv
rtl/reasm/mzp_reasm_fab_cell.sv
rtl/reasm/mzp_reasm_finq.sv
rtl/reasm/mzp_reasm_scan.sv
rtl/reasm/mzp_reasm_ctxram.sv
rtl/reasm/mzp_reasm_line_in.sv
rtl/reasm/mzp_reasm_line.sv
rtl/reasm/mzp_reasm_fab.sv
rtl/reasm/mzp_reasm_pgear.sv
rtl/reasm/mzp_reasm_alloc.sv
rtl/reasm/mzp_reasm_commit.sv
rtl/reasm/mzp_reasm.sv
