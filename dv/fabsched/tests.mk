FABSCHED_FILES := rtl/mzp_pkg.f rtl/mzp_lib.f rtl/mzp_sim_macros.f rtl/mzp_fabsched.f dv/fabsched/tb_fabsched.f

TESTS += fabsched_random
fabsched_random_TOP      := tb_fabsched
fabsched_random_FILES    := $(FABSCHED_FILES)
fabsched_random_PLUSARGS := +test=random
fabsched_random_SEEDS    := 1 2
fabsched_random_DUT      := mzp_fabsched

TESTS += fabsched_burst
fabsched_burst_TOP      := tb_fabsched
fabsched_burst_FILES    := $(FABSCHED_FILES)
fabsched_burst_PLUSARGS := +test=burst
fabsched_burst_SEEDS    := 1 2

TESTS += fabsched_reset
fabsched_reset_TOP      := tb_fabsched
fabsched_reset_FILES    := $(FABSCHED_FILES)
fabsched_reset_PLUSARGS := +test=reset
fabsched_reset_SEEDS    := 1 2

TESTS += fabsched_rate
fabsched_rate_TOP      := tb_fabsched
fabsched_rate_FILES    := $(FABSCHED_FILES)
fabsched_rate_PLUSARGS := +test=rate
fabsched_rate_SEEDS    := 1

TESTS += fabsched_close
fabsched_close_TOP      := tb_fabsched
fabsched_close_FILES    := $(FABSCHED_FILES)
fabsched_close_PLUSARGS := +test=close
fabsched_close_SEEDS    := 1

TESTS += fabsched_hold
fabsched_hold_TOP      := tb_fabsched
fabsched_hold_FILES    := $(FABSCHED_FILES)
fabsched_hold_PLUSARGS := +test=hold
fabsched_hold_SEEDS    := 1 2
