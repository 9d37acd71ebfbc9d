rtl/oseg/mzp_oseg_pkg.sv
rtl/oseg/mzp_oseg_arb.sv
rtl/oseg/mzp_oseg_reader.sv
rtl/oseg/mzp_oseg_line.sv
rtl/oseg/mzp_oseg_proc.sv
rtl/oseg/mzp_oseg_fab_plan.sv
rtl/oseg/mzp_oseg_fab_credit.sv
rtl/oseg/mzp_oseg_fab_cell.sv
rtl/oseg/mzp_oseg_regs.sv
rtl/oseg/mzp_oseg.sv
