BUFMGR_FILES := rtl/mzp_pkg.f rtl/mzp_lib.f rtl/mzp_sim_macros.f rtl/mzp_bufmgr.f dv/bufmgr/tb_bufmgr.f

TESTS += bufmgr_random
bufmgr_random_TOP      := tb_bufmgr
bufmgr_random_FILES    := $(BUFMGR_FILES)
bufmgr_random_PLUSARGS := +test=random
bufmgr_random_SEEDS    := 1 2
bufmgr_random_DUT      := mzp_bufmgr

TESTS += bufmgr_errors
bufmgr_errors_TOP      := tb_bufmgr
bufmgr_errors_FILES    := $(BUFMGR_FILES)
bufmgr_errors_PLUSARGS := +test=errors
bufmgr_errors_SEEDS    := 1 2
bufmgr_errors_DUT      := mzp_bufmgr

TESTS += bufmgr_spill_race
bufmgr_spill_race_TOP      := tb_bufmgr
bufmgr_spill_race_FILES    := $(BUFMGR_FILES)
bufmgr_spill_race_PLUSARGS := +test=spill_race
bufmgr_spill_race_SEEDS    := 1 2
bufmgr_spill_race_DUT      := mzp_bufmgr

TESTS += bufmgr_congestion
bufmgr_congestion_TOP      := tb_bufmgr
bufmgr_congestion_FILES    := $(BUFMGR_FILES)
bufmgr_congestion_PLUSARGS := +test=congestion
bufmgr_congestion_SEEDS    := 1 2
bufmgr_congestion_DUT      := mzp_bufmgr

TESTS += bufmgr_pipeline
bufmgr_pipeline_TOP      := tb_bufmgr
bufmgr_pipeline_FILES    := $(BUFMGR_FILES)
bufmgr_pipeline_PLUSARGS := +test=pipeline
bufmgr_pipeline_SEEDS    := 1
bufmgr_pipeline_DUT      := mzp_bufmgr

TESTS += bufmgr_reset
bufmgr_reset_TOP      := tb_bufmgr
bufmgr_reset_FILES    := $(BUFMGR_FILES)
bufmgr_reset_PLUSARGS := +test=reset
bufmgr_reset_SEEDS    := 1 2
bufmgr_reset_DUT      := mzp_bufmgr

TESTS += bufmgr_full
bufmgr_full_TOP      := tb_bufmgr_full
bufmgr_full_FILES    := $(BUFMGR_FILES)
bufmgr_full_PLUSARGS := +test=random
bufmgr_full_SEEDS    := 1
bufmgr_full_DUT      := mzp_bufmgr

TESTS += bufmgr_ecc
bufmgr_ecc_TOP      := tb_bufmgr
bufmgr_ecc_FILES    := $(BUFMGR_FILES)
bufmgr_ecc_PLUSARGS := +test=ecc
bufmgr_ecc_SEEDS    := 1
bufmgr_ecc_DUT      := mzp_bufmgr
