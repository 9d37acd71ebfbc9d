dv/linesched/tb_linesched.sv
dv/formal/mzp_sched_progress_props.sv
dv/formal/mzp_linesched_progress_bind.sv
