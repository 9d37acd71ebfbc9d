rtl/qm/mzp_qm_free.sv
dv/formal/mzp_fifo_check.sv
dv/formal/mzp_rr_pick_check.sv
dv/formal/mzp_qm_free_check.sv
dv/formal/tb_formal.sv
