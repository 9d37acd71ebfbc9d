rtl/resolve/mzp_resolve_pkg.sv
rtl/resolve/mzp_resolve_parse.sv
rtl/resolve/mzp_resolve_regs.sv
rtl/resolve/mzp_resolve_decide.sv
rtl/resolve/mzp_resolve_mcast.sv
rtl/resolve/mzp_resolve_copy.sv
rtl/resolve/mzp_resolve.sv
