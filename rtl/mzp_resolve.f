rtl/resolve/mzp_resolve_pkg.sv
rtl/resolve/mzp_resolve_parse.sv
rtl/resolve/mzp_resolve_regs.sv
rtl/resolve/mzp_resolve.sv
