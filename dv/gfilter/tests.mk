# General filter bench

GFILTER_RTL := rtl/mzp_pkg.f rtl/mzp_lib.f rtl/mzp_sim_macros.f rtl/mzp_gfilter.f
GFILTER_FILES := $(GFILTER_RTL) dv/gfilter/tb_gfilter.f

TESTS += gfilter_random
gfilter_random_TOP      := tb_gfilter
gfilter_random_FILES    := $(GFILTER_FILES)
gfilter_random_PLUSARGS := +test=random
gfilter_random_SEEDS    := 1 2
gfilter_random_DUT      := mzp_gfilter

TESTS += gfilter_rate
gfilter_rate_TOP      := tb_gfilter
gfilter_rate_FILES    := $(GFILTER_FILES)
gfilter_rate_PLUSARGS := +test=rate
gfilter_rate_SEEDS    := 1
gfilter_rate_DUT      := mzp_gfilter

TESTS += gfilter_swap
gfilter_swap_TOP      := tb_gfilter
gfilter_swap_FILES    := $(GFILTER_FILES)
gfilter_swap_PLUSARGS := +test=swap
gfilter_swap_SEEDS    := 1 2
gfilter_swap_DUT      := mzp_gfilter

TESTS += gfilter_barrier
gfilter_barrier_TOP      := tb_gfilter
gfilter_barrier_FILES    := $(GFILTER_FILES)
gfilter_barrier_PLUSARGS := +test=barrier
gfilter_barrier_SEEDS    := 1
gfilter_barrier_DUT      := mzp_gfilter

TESTS += gfilter_ecc
gfilter_ecc_TOP      := tb_gfilter
gfilter_ecc_FILES    := $(GFILTER_FILES)
gfilter_ecc_PLUSARGS := +test=ecc
gfilter_ecc_SEEDS    := 1 2
gfilter_ecc_DUT      := mzp_gfilter

TESTS += gfilter_ecc_burst
gfilter_ecc_burst_TOP      := tb_gfilter
gfilter_ecc_burst_FILES    := $(GFILTER_FILES)
gfilter_ecc_burst_PLUSARGS := +test=ecc_burst
gfilter_ecc_burst_SEEDS    := 1 2
gfilter_ecc_burst_DUT      := mzp_gfilter

TESTS += gfilter_reset
gfilter_reset_TOP      := tb_gfilter
gfilter_reset_FILES    := $(GFILTER_FILES)
gfilter_reset_PLUSARGS := +test=reset
gfilter_reset_SEEDS    := 1
gfilter_reset_DUT      := mzp_gfilter

TESTS += gfilter_rules64
gfilter_rules64_TOP      := tb_gfilter_rules64
gfilter_rules64_FILES    := $(GFILTER_RTL) dv/gfilter/tb_gfilter_rules64.f
gfilter_rules64_PLUSARGS := +test=random
gfilter_rules64_SEEDS    := 1
gfilter_rules64_DUT      := mzp_gfilter

TESTS += gfilter_rules64_ecc
gfilter_rules64_ecc_TOP      := tb_gfilter_rules64
gfilter_rules64_ecc_FILES    := $(GFILTER_RTL) dv/gfilter/tb_gfilter_rules64.f
gfilter_rules64_ecc_PLUSARGS := +test=ecc
gfilter_rules64_ecc_SEEDS    := 1 2 3 4 5 6 7 8
gfilter_rules64_ecc_DUT      := mzp_gfilter

TESTS += gfilter_rules512
gfilter_rules512_TOP      := tb_gfilter_rules512
gfilter_rules512_FILES    := $(GFILTER_RTL) dv/gfilter/tb_gfilter_rules512.f
gfilter_rules512_PLUSARGS := +test=random
gfilter_rules512_SEEDS    := 1
gfilter_rules512_DUT      := mzp_gfilter
