rtl/memport/mzp_memport_chan.sv
rtl/memport/mzp_memport_rob.sv
rtl/memport/mzp_memport_accept.sv
rtl/memport/mzp_memport_ring.sv
rtl/memport/mzp_memport_regs.sv
rtl/memport/mzp_memport.sv
