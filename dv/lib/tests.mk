TESTS += lib_secded
lib_secded_TOP      := tb_secded
lib_secded_FILES    := rtl/mzp_pkg.f rtl/mzp_lib.f dv/lib/tb_secded.f
lib_secded_PLUSARGS :=
lib_secded_SEEDS    := 1

TESTS += lib_ram
lib_ram_TOP      := tb_ram
lib_ram_FILES    := rtl/mzp_pkg.f rtl/mzp_lib.f rtl/mzp_sim_macros.f dv/lib/tb_ram.f
lib_ram_PLUSARGS :=
lib_ram_SEEDS    := 1 2

TESTS += lib_fifo
lib_fifo_TOP      := tb_fifo
lib_fifo_FILES    := rtl/mzp_pkg.f rtl/mzp_lib.f rtl/mzp_sim_macros.f dv/lib/tb_fifo.f
lib_fifo_PLUSARGS :=
lib_fifo_SEEDS    := 1 2
