dv/reasm/tb_reasm.sv
dv/reasm/tb_reasm_default.sv
