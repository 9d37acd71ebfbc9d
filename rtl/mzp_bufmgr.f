rtl/bufmgr/mzp_bufmgr_chan.sv
rtl/bufmgr/mzp_bufmgr_count.sv
rtl/bufmgr/mzp_bufmgr_link.sv
rtl/bufmgr/mzp_bufmgr_regs.sv
rtl/bufmgr/mzp_bufmgr.sv
