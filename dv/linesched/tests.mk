LINESCHED_FILES := rtl/mzp_pkg.f rtl/mzp_lib.f rtl/mzp_linesched.f dv/linesched/tb_linesched.f

TESTS += linesched_random
linesched_random_TOP      := tb_linesched
linesched_random_FILES    := $(LINESCHED_FILES)
linesched_random_PLUSARGS := +test=random
linesched_random_SEEDS    := 1 2
linesched_random_DUT      := mzp_linesched

TESTS += linesched_share
linesched_share_TOP      := tb_linesched
linesched_share_FILES    := $(LINESCHED_FILES)
linesched_share_PLUSARGS := +test=share
linesched_share_SEEDS    := 1 2

TESTS += linesched_mixed
linesched_mixed_TOP      := tb_linesched
linesched_mixed_FILES    := $(LINESCHED_FILES)
linesched_mixed_PLUSARGS := +test=mixed
linesched_mixed_SEEDS    := 1

TESTS += linesched_rate
linesched_rate_TOP      := tb_linesched
linesched_rate_FILES    := $(LINESCHED_FILES)
linesched_rate_PLUSARGS := +test=rate
linesched_rate_SEEDS    := 1

TESTS += linesched_reset
linesched_reset_TOP      := tb_linesched
linesched_reset_FILES    := $(LINESCHED_FILES)
linesched_reset_PLUSARGS := +test=reset
linesched_reset_SEEDS    := 1 2
