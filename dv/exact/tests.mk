# Exact match bench

EXACT_FILES := rtl/mzp_pkg.f rtl/mzp_lib.f rtl/mzp_sim_macros.f rtl/mzp_exact.f dv/exact/tb_exact.f
EXACT_TESTS := random rate counters update barrier limit ecc reset

define exact_test
TESTS += exact_$(1)
exact_$(1)_TOP      := tb_exact
exact_$(1)_FILES    := $$(EXACT_FILES)
exact_$(1)_PLUSARGS := +test=$(1)
exact_$(1)_SEEDS    := 1 2
exact_$(1)_DUT      := mzp_exact
endef
$(foreach name,$(EXACT_TESTS),$(eval $(call exact_test,$(name))))
