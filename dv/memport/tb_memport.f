dv/common/mzp_axi_if.sv
dv/common/mzp_axi_mem.sv
dv/memport/tb_memport.sv
