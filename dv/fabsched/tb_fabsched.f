dv/fabsched/tb_fabsched.sv
dv/formal/mzp_sched_progress_props.sv
dv/formal/mzp_fabsched_progress_bind.sv
