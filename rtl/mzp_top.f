-f rtl/mzp_lib.f
-f rtl/mzp_ctrl.f
-f rtl/mzp_reasm.f
-f rtl/mzp_bufmgr.f
-f rtl/mzp_memport.f
-f rtl/mzp_route.f
-f rtl/mzp_exact.f
-f rtl/mzp_gfilter.f
-f rtl/mzp_resolve.f
-f rtl/mzp_qm.f
-f rtl/mzp_linesched.f
-f rtl/mzp_fabsched.f
-f rtl/mzp_oseg.f
rtl/mzp_top.sv
