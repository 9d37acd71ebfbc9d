# Resolution bench

RESOLVE_FILES := rtl/mzp_pkg.f rtl/mzp_lib.f rtl/mzp_sim_macros.f rtl/mzp_resolve.f dv/resolve/tb_resolve.f

TESTS += resolve_random
resolve_random_TOP      := tb_resolve
resolve_random_FILES    := $(RESOLVE_FILES)
resolve_random_PLUSARGS := +test=random
resolve_random_SEEDS    := 1 2
resolve_random_DUT      := mzp_resolve

TESTS += resolve_ipv4
resolve_ipv4_TOP      := tb_resolve
resolve_ipv4_FILES    := $(RESOLVE_FILES)
resolve_ipv4_PLUSARGS := +test=ipv4
resolve_ipv4_SEEDS    := 1 2

TESTS += resolve_ipv6
resolve_ipv6_TOP      := tb_resolve
resolve_ipv6_FILES    := $(RESOLVE_FILES)
resolve_ipv6_PLUSARGS := +test=ipv6
resolve_ipv6_SEEDS    := 1 2

TESTS += resolve_egress
resolve_egress_TOP      := tb_resolve
resolve_egress_FILES    := $(RESOLVE_FILES)
resolve_egress_PLUSARGS := +test=egress
resolve_egress_SEEDS    := 1 2

TESTS += resolve_proc
resolve_proc_TOP      := tb_resolve
resolve_proc_FILES    := $(RESOLVE_FILES)
resolve_proc_PLUSARGS := +test=proc
resolve_proc_SEEDS    := 1 2

TESTS += resolve_actions
resolve_actions_TOP      := tb_resolve
resolve_actions_FILES    := $(RESOLVE_FILES)
resolve_actions_PLUSARGS := +test=actions
resolve_actions_SEEDS    := 1 2

TESTS += resolve_sustained
resolve_sustained_TOP      := tb_resolve
resolve_sustained_FILES    := $(RESOLVE_FILES)
resolve_sustained_PLUSARGS := +test=sustained
resolve_sustained_SEEDS    := 1

TESTS += resolve_reset
resolve_reset_TOP      := tb_resolve
resolve_reset_FILES    := $(RESOLVE_FILES)
resolve_reset_PLUSARGS := +test=reset
resolve_reset_SEEDS    := 1 2
resolve_reset_DUT      := mzp_resolve

TESTS += resolve_ecc
resolve_ecc_TOP      := tb_resolve
resolve_ecc_FILES    := $(RESOLVE_FILES)
resolve_ecc_PLUSARGS := +test=ecc
resolve_ecc_SEEDS    := 1 2

TESTS += resolve_classify
resolve_classify_TOP      := tb_resolve
resolve_classify_FILES    := $(RESOLVE_FILES)
resolve_classify_PLUSARGS := +test=classify
resolve_classify_SEEDS    := 1 2
resolve_classify_DUT      := mzp_resolve

TESTS += resolve_monitor
resolve_monitor_TOP      := tb_resolve
resolve_monitor_FILES    := $(RESOLVE_FILES)
resolve_monitor_PLUSARGS := +test=monitor
resolve_monitor_SEEDS    := 1 2

TESTS += resolve_mcast
resolve_mcast_TOP      := tb_resolve
resolve_mcast_FILES    := $(RESOLVE_FILES)
resolve_mcast_PLUSARGS := +test=mcast
resolve_mcast_SEEDS    := 1 2

TESTS += resolve_swap
resolve_swap_TOP      := tb_resolve
resolve_swap_FILES    := $(RESOLVE_FILES)
resolve_swap_PLUSARGS := +test=swap
resolve_swap_SEEDS    := 1 2

TESTS += resolve_copyrate
resolve_copyrate_TOP      := tb_resolve
resolve_copyrate_FILES    := $(RESOLVE_FILES)
resolve_copyrate_PLUSARGS := +test=copyrate
resolve_copyrate_SEEDS    := 1

TESTS += resolve_mcecc
resolve_mcecc_TOP      := tb_resolve
resolve_mcecc_FILES    := $(RESOLVE_FILES)
resolve_mcecc_PLUSARGS := +test=mcecc
resolve_mcecc_SEEDS    := 1 2

TESTS += resolve_window
resolve_window_TOP      := tb_resolve
resolve_window_FILES    := $(RESOLVE_FILES)
resolve_window_PLUSARGS := +test=window
resolve_window_SEEDS    := 1 2

TESTS += resolve_reset_mcast
resolve_reset_mcast_TOP      := tb_resolve
resolve_reset_mcast_FILES    := $(RESOLVE_FILES)
resolve_reset_mcast_PLUSARGS := +test=reset_mcast
resolve_reset_mcast_SEEDS    := 1 2
resolve_reset_mcast_DUT      := mzp_resolve
