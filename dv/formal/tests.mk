TESTS += formal_sim
formal_sim_TOP      := tb_formal
formal_sim_FILES    := rtl/mzp_pkg.f rtl/mzp_lib.f rtl/mzp_sim_macros.f rtl/mzp_qm.f rtl/mzp_route.f dv/formal/tb_formal.f
formal_sim_PLUSARGS :=
formal_sim_SEEDS    := 1 2

TESTS += formal_chan_sim
formal_chan_sim_TOP      := tb_formal
formal_chan_sim_FILES    := rtl/mzp_pkg.f rtl/mzp_lib.f rtl/mzp_sim_macros.f rtl/mzp_qm.f rtl/mzp_route.f dv/formal/tb_formal.f
formal_chan_sim_PLUSARGS := +chan
formal_chan_sim_SEEDS    := 1 9 10
