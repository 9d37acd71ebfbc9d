dv/qm/mzp_qm_model.sv
dv/qm/tb_qm.sv
dv/qm/tb_qm_default.sv
