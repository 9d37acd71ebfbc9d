rtl/exact/mzp_exact_pkg.sv
rtl/exact/mzp_exact_bank.sv
rtl/exact/mzp_exact_count.sv
rtl/exact/mzp_exact_regs.sv
rtl/exact/mzp_exact.sv
