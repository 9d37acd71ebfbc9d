rtl/qm/mzp_qm_pkg.sv
rtl/qm/mzp_qm_fifo2.sv
rtl/qm/mzp_qm_free.sv
rtl/qm/mzp_qm_mem.sv
rtl/qm/mzp_qm_stats.sv
rtl/qm/mzp_qm_deq.sv
rtl/qm/mzp_qm_enq.sv
rtl/qm/mzp_qm_backlog.sv
rtl/qm/mzp_qm_pipe.sv
rtl/qm/mzp_qm.sv
