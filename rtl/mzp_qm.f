rtl/qm/mzp_qm_fifo2.sv
rtl/qm/mzp_qm_free.sv
rtl/qm/mzp_qm_pipe.sv
rtl/qm/mzp_qm.sv
