dv/lib/tb_ram.sv
