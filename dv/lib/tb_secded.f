dv/lib/tb_secded.sv
