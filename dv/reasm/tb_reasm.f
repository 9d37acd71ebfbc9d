dv/reasm/tb_reasm.sv
dv/reasm/tb_reasm_default.sv
dv/formal/mzp_reasm_commit_props.sv
dv/formal/mzp_reasm_commit_bind.sv
