TESTS += formal_sim
formal_sim_TOP      := tb_formal
formal_sim_FILES    := rtl/mzp_pkg.f rtl/mzp_lib.f rtl/mzp_sim_macros.f dv/formal/tb_formal.f
formal_sim_PLUSARGS :=
formal_sim_SEEDS    := 1 2
