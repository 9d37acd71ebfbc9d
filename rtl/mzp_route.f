rtl/route/mzp_route_step.sv
rtl/route/mzp_route_ring.sv
rtl/route/mzp_route_result.sv
rtl/route/mzp_route_regs.sv
rtl/route/mzp_route.sv
