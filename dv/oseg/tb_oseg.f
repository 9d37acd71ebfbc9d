dv/oseg/oseg_tb_pkg.sv
dv/oseg/tb_oseg.sv
