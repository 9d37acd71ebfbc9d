rtl/ctrl/mzp_ctrl_pkg.sv
rtl/ctrl/mzp_ctrl_axil.sv
rtl/ctrl/mzp_ctrl_init.sv
rtl/ctrl/mzp_ctrl_regs.sv
rtl/ctrl/mzp_ctrl_ecc.sv
rtl/ctrl/mzp_ctrl_tbl.sv
rtl/ctrl/mzp_ctrl.sv
