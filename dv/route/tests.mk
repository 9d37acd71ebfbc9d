# Route lookup bench

ROUTE_FILES := rtl/mzp_pkg.f rtl/mzp_lib.f rtl/mzp_sim_macros.f rtl/mzp_route.f dv/route/tb_route.f

TESTS += route_random
route_random_TOP      := tb_route
route_random_FILES    := $(ROUTE_FILES)
route_random_PLUSARGS := +test=random
route_random_SEEDS    := 1 2
route_random_DUT      := mzp_route

TESTS += route_disjoint
route_disjoint_TOP      := tb_route
route_disjoint_FILES    := $(ROUTE_FILES)
route_disjoint_PLUSARGS := +test=disjoint
route_disjoint_SEEDS    := 1
route_disjoint_DUT      := mzp_route

TESTS += route_clustered
route_clustered_TOP      := tb_route
route_clustered_FILES    := $(ROUTE_FILES)
route_clustered_PLUSARGS := +test=clustered
route_clustered_SEEDS    := 1
route_clustered_DUT      := mzp_route

TESTS += route_rate
route_rate_TOP      := tb_route
route_rate_FILES    := $(ROUTE_FILES)
route_rate_PLUSARGS := +test=rate
route_rate_SEEDS    := 1
route_rate_DUT      := mzp_route

TESTS += route_deep
route_deep_TOP      := tb_route
route_deep_FILES    := $(ROUTE_FILES)
route_deep_PLUSARGS := +test=deep
route_deep_SEEDS    := 1 2
route_deep_DUT      := mzp_route

TESTS += route_ecc
route_ecc_TOP      := tb_route
route_ecc_FILES    := $(ROUTE_FILES)
route_ecc_PLUSARGS := +test=ecc
route_ecc_SEEDS    := 1 2
route_ecc_DUT      := mzp_route

TESTS += route_update
route_update_TOP      := tb_route
route_update_FILES    := $(ROUTE_FILES)
route_update_PLUSARGS := +test=update
route_update_SEEDS    := 1 2
route_update_DUT      := mzp_route

TESTS += route_reset
route_reset_TOP      := tb_route
route_reset_FILES    := $(ROUTE_FILES)
route_reset_PLUSARGS := +test=reset
route_reset_SEEDS    := 1 2
route_reset_DUT      := mzp_route

TESTS += route_window
route_window_TOP      := tb_route
route_window_FILES    := $(ROUTE_FILES)
route_window_PLUSARGS := +test=window
route_window_SEEDS    := 1 2
route_window_DUT      := mzp_route

TESTS += route_barrier
route_barrier_TOP      := tb_route
route_barrier_FILES    := $(ROUTE_FILES)
route_barrier_PLUSARGS := +test=barrier
route_barrier_SEEDS    := 1 2
route_barrier_DUT      := mzp_route
