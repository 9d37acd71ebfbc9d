REASM_FILES := rtl/mzp_pkg.f rtl/mzp_lib.f rtl/mzp_sim_macros.f rtl/mzp_reasm.f dv/reasm/tb_reasm.f

TESTS += reasm_ctx_all
reasm_ctx_all_TOP      := tb_reasm
reasm_ctx_all_FILES    := $(REASM_FILES)
reasm_ctx_all_PLUSARGS := +test=ctx_all
reasm_ctx_all_SEEDS    := 1 2

TESTS += reasm_drops
reasm_drops_TOP      := tb_reasm
reasm_drops_FILES    := $(REASM_FILES)
reasm_drops_PLUSARGS := +test=drops
reasm_drops_SEEDS    := 1 2

TESTS += reasm_runts
reasm_runts_TOP      := tb_reasm
reasm_runts_FILES    := $(REASM_FILES)
reasm_runts_PLUSARGS := +test=runts
reasm_runts_SEEDS    := 1 2



TESTS += reasm_line_rate
reasm_line_rate_TOP      := tb_reasm
reasm_line_rate_FILES    := $(REASM_FILES)
reasm_line_rate_PLUSARGS := +test=line_rate
reasm_line_rate_SEEDS    := 1 2

TESTS += reasm_proc_cut_short
reasm_proc_cut_short_TOP      := tb_reasm
reasm_proc_cut_short_FILES    := $(REASM_FILES)
reasm_proc_cut_short_PLUSARGS := +test=proc_cut_short
reasm_proc_cut_short_SEEDS    := 1 2

TESTS += reasm_cell_rate
reasm_cell_rate_TOP      := tb_reasm
reasm_cell_rate_FILES    := $(REASM_FILES)
reasm_cell_rate_PLUSARGS := +test=cell_rate
reasm_cell_rate_SEEDS    := 1 2

TESTS += reasm_cell_rate_long
reasm_cell_rate_long_TOP      := tb_reasm
reasm_cell_rate_long_FILES    := $(REASM_FILES)
reasm_cell_rate_long_PLUSARGS := +test=cell_rate_long
reasm_cell_rate_long_SEEDS    := 1

TESTS += reasm_cell_rate_default
reasm_cell_rate_default_TOP      := tb_reasm_default
reasm_cell_rate_default_FILES    := $(REASM_FILES)
reasm_cell_rate_default_PLUSARGS := +test=cell_rate
reasm_cell_rate_default_SEEDS    := 1

TESTS += reasm_random
reasm_random_TOP      := tb_reasm
reasm_random_FILES    := $(REASM_FILES)
reasm_random_PLUSARGS := +test=random
reasm_random_SEEDS    := 1 2 3

TESTS += reasm_ctx_all_default
reasm_ctx_all_default_TOP      := tb_reasm_default
reasm_ctx_all_default_FILES    := $(REASM_FILES)
reasm_ctx_all_default_PLUSARGS := +test=ctx_all
reasm_ctx_all_default_SEEDS    := 1



TESTS += reasm_random_default
reasm_random_default_TOP      := tb_reasm_default
reasm_random_default_FILES    := $(REASM_FILES)
reasm_random_default_PLUSARGS := +test=random
reasm_random_default_SEEDS    := 1

TESTS += reasm_line_rate_default
reasm_line_rate_default_TOP      := tb_reasm_default
reasm_line_rate_default_FILES    := $(REASM_FILES)
reasm_line_rate_default_PLUSARGS := +test=line_rate
reasm_line_rate_default_SEEDS    := 1

TESTS += reasm_ecc_corr
reasm_ecc_corr_TOP      := tb_reasm
reasm_ecc_corr_FILES    := $(REASM_FILES)
reasm_ecc_corr_PLUSARGS := +test=ecc_corr
reasm_ecc_corr_SEEDS    := 1 2

TESTS += reasm_ecc_uncorr
reasm_ecc_uncorr_TOP      := tb_reasm
reasm_ecc_uncorr_FILES    := $(REASM_FILES)
reasm_ecc_uncorr_PLUSARGS := +test=ecc_uncorr
reasm_ecc_uncorr_SEEDS    := 1 2

TESTS += reasm_ecc_state
reasm_ecc_state_TOP      := tb_reasm
reasm_ecc_state_FILES    := $(REASM_FILES)
reasm_ecc_state_PLUSARGS := +test=ecc_state
reasm_ecc_state_SEEDS    := 1 2

TESTS += reasm_proc_timeout
reasm_proc_timeout_TOP      := tb_reasm
reasm_proc_timeout_FILES    := $(REASM_FILES)
reasm_proc_timeout_PLUSARGS := +test=proc_timeout
reasm_proc_timeout_SEEDS    := 1 2

TESTS += reasm_wrerr_next
reasm_wrerr_next_TOP      := tb_reasm
reasm_wrerr_next_FILES    := $(REASM_FILES)
reasm_wrerr_next_PLUSARGS := +test=wrerr_next
reasm_wrerr_next_SEEDS    := 1 2

TESTS += reasm_ecc_rest
reasm_ecc_rest_TOP      := tb_reasm
reasm_ecc_rest_FILES    := $(REASM_FILES)
reasm_ecc_rest_PLUSARGS := +test=ecc_rest
reasm_ecc_rest_SEEDS    := 1 2

TESTS += reasm_claim_wrap
reasm_claim_wrap_TOP      := tb_reasm
reasm_claim_wrap_FILES    := $(REASM_FILES)
reasm_claim_wrap_PLUSARGS := +test=claim_wrap
reasm_claim_wrap_SEEDS    := 1 2

TESTS += reasm_pool_refused
reasm_pool_refused_TOP      := tb_reasm
reasm_pool_refused_FILES    := $(REASM_FILES)
reasm_pool_refused_PLUSARGS := +test=pool_refused
reasm_pool_refused_SEEDS    := 1 2
