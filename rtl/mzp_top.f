-f rtl/mzp_lib.f
-f rtl/mzp_ctrl.f
rtl/mzp_top.sv
