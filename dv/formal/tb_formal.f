dv/formal/mzp_fifo_check.sv
dv/formal/mzp_rr_pick_check.sv
dv/formal/mzp_qm_free_check.sv
dv/formal/tb_formal.sv
rtl/bufmgr/mzp_bufmgr_chan.sv
rtl/fabsched/mzp_fabsched_pkg.sv
rtl/fabsched/mzp_fabsched_alloc.sv
dv/formal/mzp_bufmgr_chan_check.sv
dv/formal/mzp_fabsched_alloc_check.sv
dv/formal/mzp_secded_check.sv
dv/formal/mzp_qm_order_check.sv
dv/formal/mzp_route_update_check.sv
