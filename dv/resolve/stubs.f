dv/resolve/stubs/mzp_exact.sv
dv/resolve/stubs/mzp_gfilter.sv
