dv/bufmgr/tb_bufmgr.sv
