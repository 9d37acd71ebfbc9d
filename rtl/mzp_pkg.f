rtl/mzp_pkg.sv
