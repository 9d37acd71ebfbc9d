dv/lib/tb_fifo.sv
