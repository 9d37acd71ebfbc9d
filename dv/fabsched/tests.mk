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

TESTS += fabsched_spread
fabsched_spread_TOP      := tb_fabsched
fabsched_spread_FILES    := $(FABSCHED_FILES)
fabsched_spread_PLUSARGS := +test=spread
fabsched_spread_SEEDS    := 1

TESTS += fabsched_spread6
fabsched_spread6_TOP      := tb_fabsched
fabsched_spread6_FILES    := $(FABSCHED_FILES)
fabsched_spread6_PLUSARGS := +test=spread +rsp_delay=6
fabsched_spread6_SEEDS    := 1

TESTS += fabsched_random6
fabsched_random6_TOP      := tb_fabsched
fabsched_random6_FILES    := $(FABSCHED_FILES)
fabsched_random6_PLUSARGS := +test=random +rsp_delay=6
fabsched_random6_SEEDS    := 1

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

# The flip-flop tables make a large model, which builds in time only without optimization
tb_fabsched_xchg_VERILATOR_FLAGS := -CFLAGS -O0
tb_fabsched_xchg32_VERILATOR_FLAGS := -CFLAGS -O0
tb_fabsched_xchg4_VERILATOR_FLAGS := -CFLAGS -O0

XCHG_FILES := rtl/mzp_pkg.f rtl/mzp_lib.f rtl/mzp_sim_macros.f rtl/mzp_fabsched.f dv/fabsched/tb_fabsched_xchg.f

TESTS += fabsched_alloc251
fabsched_alloc251_TOP      := tb_fabsched_xchg
fabsched_alloc251_FILES    := $(XCHG_FILES)
fabsched_alloc251_PLUSARGS := +test=alloc251
fabsched_alloc251_SEEDS    := 1

TESTS += fabsched_alloc
fabsched_alloc_TOP      := tb_fabsched_xchg
fabsched_alloc_FILES    := $(XCHG_FILES)
fabsched_alloc_PLUSARGS := +test=alloc
fabsched_alloc_SEEDS    := 1 2

TESTS += fabsched_alloc32
fabsched_alloc32_TOP      := tb_fabsched_xchg32
fabsched_alloc32_FILES    := $(XCHG_FILES)
fabsched_alloc32_PLUSARGS := +test=alloc
fabsched_alloc32_SEEDS    := 1

TESTS += fabsched_alloc251_32
fabsched_alloc251_32_TOP      := tb_fabsched_xchg32
fabsched_alloc251_32_FILES    := $(XCHG_FILES)
fabsched_alloc251_32_PLUSARGS := +test=alloc251
fabsched_alloc251_32_SEEDS    := 1

TESTS += fabsched_lost
fabsched_lost_TOP      := tb_fabsched_xchg
fabsched_lost_FILES    := $(XCHG_FILES)
fabsched_lost_PLUSARGS := +test=lost
fabsched_lost_SEEDS    := 1 2

TESTS += fabsched_silent
fabsched_silent_TOP      := tb_fabsched_xchg
fabsched_silent_FILES    := $(XCHG_FILES)
fabsched_silent_PLUSARGS := +test=silent
fabsched_silent_SEEDS    := 1

TESTS += fabsched_pace
fabsched_pace_TOP      := tb_fabsched_xchg
fabsched_pace_FILES    := $(XCHG_FILES)
fabsched_pace_PLUSARGS := +test=pace
fabsched_pace_SEEDS    := 1

TESTS += fabsched_pace_full
fabsched_pace_full_TOP      := tb_fabsched_xchg
fabsched_pace_full_FILES    := $(XCHG_FILES)
fabsched_pace_full_PLUSARGS := +test=pace_full
fabsched_pace_full_SEEDS    := 1

TESTS += fabsched_pace_charge
fabsched_pace_charge_TOP      := tb_fabsched_xchg
fabsched_pace_charge_FILES    := $(XCHG_FILES)
fabsched_pace_charge_PLUSARGS := +test=pace_charge
fabsched_pace_charge_SEEDS    := 1 2

TESTS += fabsched_outreset
fabsched_outreset_TOP      := tb_fabsched_xchg
fabsched_outreset_FILES    := $(XCHG_FILES)
fabsched_outreset_PLUSARGS := +test=outreset
fabsched_outreset_SEEDS    := 1 2

TESTS += fabsched_kept
fabsched_kept_TOP      := tb_fabsched_xchg
fabsched_kept_FILES    := $(XCHG_FILES)
fabsched_kept_PLUSARGS := +test=kept
fabsched_kept_SEEDS    := 1 2 3

TESTS += fabsched_kept_ecc
fabsched_kept_ecc_TOP      := tb_fabsched_xchg
fabsched_kept_ecc_FILES    := $(XCHG_FILES)
fabsched_kept_ecc_PLUSARGS := +test=kept_ecc
fabsched_kept_ecc_SEEDS    := 1

TESTS += fabsched_restart_silent
fabsched_restart_silent_TOP      := tb_fabsched_xchg
fabsched_restart_silent_FILES    := $(XCHG_FILES)
fabsched_restart_silent_PLUSARGS := +test=restart_silent
fabsched_restart_silent_SEEDS    := 1 2

TESTS += fabsched_restart_echo
fabsched_restart_echo_TOP      := tb_fabsched_xchg
fabsched_restart_echo_FILES    := $(XCHG_FILES)
fabsched_restart_echo_PLUSARGS := +test=restart_echo
fabsched_restart_echo_SEEDS    := 1 2

TESTS += fabsched_zero16
fabsched_zero16_TOP      := tb_fabsched_xchg
fabsched_zero16_FILES    := $(XCHG_FILES)
fabsched_zero16_PLUSARGS := +test=zero16
fabsched_zero16_SEEDS    := 1

TESTS += fabsched_table
fabsched_table_TOP      := tb_fabsched
fabsched_table_FILES    := $(FABSCHED_FILES)
fabsched_table_PLUSARGS := +test=table
fabsched_table_SEEDS    := 1

TESTS += fabsched_backlog
fabsched_backlog_TOP      := tb_fabsched
fabsched_backlog_FILES    := $(FABSCHED_FILES)
fabsched_backlog_PLUSARGS := +test=backlog
fabsched_backlog_SEEDS    := 1

TESTS += fabsched_late
fabsched_late_TOP      := tb_fabsched_xchg
fabsched_late_FILES    := $(XCHG_FILES)
fabsched_late_PLUSARGS := +test=late
fabsched_late_SEEDS    := 1 2 3

TESTS += fabsched_late32
fabsched_late32_TOP      := tb_fabsched_xchg32
fabsched_late32_FILES    := $(XCHG_FILES)
fabsched_late32_PLUSARGS := +test=late
fabsched_late32_SEEDS    := 1

TESTS += fabsched_backlog_ecc
fabsched_backlog_ecc_TOP      := tb_fabsched_xchg
fabsched_backlog_ecc_FILES    := $(XCHG_FILES)
fabsched_backlog_ecc_PLUSARGS := +test=backlog_ecc
fabsched_backlog_ecc_SEEDS    := 1 2

TESTS += fabsched_backlog_ecc32
fabsched_backlog_ecc32_TOP      := tb_fabsched_xchg32
fabsched_backlog_ecc32_FILES    := $(XCHG_FILES)
fabsched_backlog_ecc32_PLUSARGS := +test=backlog_ecc
fabsched_backlog_ecc32_SEEDS    := 1

TESTS += fabsched_drift
fabsched_drift_TOP      := tb_fabsched_xchg
fabsched_drift_FILES    := $(XCHG_FILES)
fabsched_drift_PLUSARGS := +test=drift
fabsched_drift_SEEDS    := 1 2

TESTS += fabsched_drawn
fabsched_drawn_TOP      := tb_fabsched_xchg
fabsched_drawn_FILES    := $(XCHG_FILES)
fabsched_drawn_PLUSARGS := +test=drawn
fabsched_drawn_SEEDS    := 1 2

TESTS += fabsched_drift_loss
fabsched_drift_loss_TOP      := tb_fabsched_xchg
fabsched_drift_loss_FILES    := $(XCHG_FILES)
fabsched_drift_loss_PLUSARGS := +test=drift_loss
fabsched_drift_loss_SEEDS    := 1 2

TESTS += fabsched_fallback_oversub
fabsched_fallback_oversub_TOP      := tb_fabsched_xchg
fabsched_fallback_oversub_FILES    := $(XCHG_FILES)
fabsched_fallback_oversub_PLUSARGS := +test=fallback_oversub
fabsched_fallback_oversub_SEEDS    := 1

# Drifting backlogs with control cells that take 800 to 1,200 cycles to reach the peers
TESTS += fabsched_drift_slow
fabsched_drift_slow_TOP      := tb_fabsched_xchg
fabsched_drift_slow_FILES    := $(XCHG_FILES)
fabsched_drift_slow_PLUSARGS := +test=drift +to_peer_min=800 +to_peer_max=1200 +from_peer_max=8
fabsched_drift_slow_SEEDS    := 1 2

TESTS += fabsched_drift_slow_peer
fabsched_drift_slow_peer_TOP      := tb_fabsched_xchg
fabsched_drift_slow_peer_FILES    := $(XCHG_FILES)
fabsched_drift_slow_peer_PLUSARGS := +test=drift +to_peer_min=800 +to_peer_max=1200 +from_peer_min=800 +from_peer_max=1200 +delay_per_peer
fabsched_drift_slow_peer_SEEDS    := 1

TESTS += fabsched_drift_slow4
fabsched_drift_slow4_TOP      := tb_fabsched_xchg4
fabsched_drift_slow4_FILES    := $(XCHG_FILES)
fabsched_drift_slow4_PLUSARGS := +test=drift +to_peer_min=800 +to_peer_max=1200 +from_peer_max=8
fabsched_drift_slow4_SEEDS    := 1
fabsched_drift_slow4_CI_SIMULATOR := sim

# The same with crossings near the 16 periods that the exchange allows a control cell
TESTS += fabsched_drift_slow16
fabsched_drift_slow16_TOP      := tb_fabsched_xchg
fabsched_drift_slow16_FILES    := $(XCHG_FILES)
fabsched_drift_slow16_PLUSARGS := +test=drift +to_peer_min=3840 +to_peer_max=4096 +from_peer_max=8
fabsched_drift_slow16_SEEDS    := 1

TESTS += fabsched_swap_silent
fabsched_swap_silent_TOP      := tb_fabsched_xchg
fabsched_swap_silent_FILES    := $(XCHG_FILES)
fabsched_swap_silent_PLUSARGS := +test=swap_silent
fabsched_swap_silent_SEEDS    := 1 2

TESTS += fabsched_swap_silent4
fabsched_swap_silent4_TOP      := tb_fabsched_xchg4
fabsched_swap_silent4_FILES    := $(XCHG_FILES)
fabsched_swap_silent4_PLUSARGS := +test=swap_silent
fabsched_swap_silent4_SEEDS    := 1
fabsched_swap_silent4_CI_SIMULATOR := sim

TESTS += fabsched_lost_raise
fabsched_lost_raise_TOP      := tb_fabsched_xchg
fabsched_lost_raise_FILES    := $(XCHG_FILES)
fabsched_lost_raise_PLUSARGS := +test=lost_raise
fabsched_lost_raise_SEEDS    := 1 2

TESTS += fabsched_lost_raise4
fabsched_lost_raise4_TOP      := tb_fabsched_xchg4
fabsched_lost_raise4_FILES    := $(XCHG_FILES)
fabsched_lost_raise4_PLUSARGS := +test=lost_raise
fabsched_lost_raise4_SEEDS    := 1
fabsched_lost_raise4_CI_SIMULATOR := sim

TESTS += fabsched_ack
fabsched_ack_TOP      := tb_fabsched_xchg
fabsched_ack_FILES    := $(XCHG_FILES)
fabsched_ack_PLUSARGS := +test=ack
fabsched_ack_SEEDS    := 1 2

TESTS += fabsched_ack4
fabsched_ack4_TOP      := tb_fabsched_xchg4
fabsched_ack4_FILES    := $(XCHG_FILES)
fabsched_ack4_PLUSARGS := +test=ack
fabsched_ack4_SEEDS    := 1
fabsched_ack4_CI_SIMULATOR := sim


TESTS += fabsched_deaf
fabsched_deaf_TOP      := tb_fabsched_xchg
fabsched_deaf_FILES    := $(XCHG_FILES)
fabsched_deaf_PLUSARGS := +test=deaf
fabsched_deaf_SEEDS    := 1

TESTS += fabsched_deaf4
fabsched_deaf4_TOP      := tb_fabsched_xchg4
fabsched_deaf4_FILES    := $(XCHG_FILES)
fabsched_deaf4_PLUSARGS := +test=deaf
fabsched_deaf4_SEEDS    := 1
fabsched_deaf4_CI_SIMULATOR := sim

TESTS += fabsched_deaf_back
fabsched_deaf_back_TOP      := tb_fabsched_xchg
fabsched_deaf_back_FILES    := $(XCHG_FILES)
fabsched_deaf_back_PLUSARGS := +test=deaf_back
fabsched_deaf_back_SEEDS    := 1

TESTS += fabsched_deaf_back4
fabsched_deaf_back4_TOP      := tb_fabsched_xchg4
fabsched_deaf_back4_FILES    := $(XCHG_FILES)
fabsched_deaf_back4_PLUSARGS := +test=deaf_back
fabsched_deaf_back4_SEEDS    := 1
fabsched_deaf_back4_CI_SIMULATOR := sim

TESTS += fabsched_valid_credit
fabsched_valid_credit_TOP      := tb_fabsched_xchg
fabsched_valid_credit_FILES    := $(XCHG_FILES)
fabsched_valid_credit_PLUSARGS := +test=valid_credit
fabsched_valid_credit_SEEDS    := 1

TESTS += fabsched_valid_credit4
fabsched_valid_credit4_TOP      := tb_fabsched_xchg4
fabsched_valid_credit4_FILES    := $(XCHG_FILES)
fabsched_valid_credit4_PLUSARGS := +test=valid_credit
fabsched_valid_credit4_SEEDS    := 1
fabsched_valid_credit4_CI_SIMULATOR := sim

TESTS += fabsched_ack_reset
fabsched_ack_reset_TOP      := tb_fabsched_xchg
fabsched_ack_reset_FILES    := $(XCHG_FILES)
fabsched_ack_reset_PLUSARGS := +test=ack_reset
fabsched_ack_reset_SEEDS    := 1

TESTS += fabsched_ack_reset4
fabsched_ack_reset4_TOP      := tb_fabsched_xchg4
fabsched_ack_reset4_FILES    := $(XCHG_FILES)
fabsched_ack_reset4_PLUSARGS := +test=ack_reset
fabsched_ack_reset4_SEEDS    := 1
fabsched_ack_reset4_CI_SIMULATOR := sim

TESTS += fabsched_deaf_flicker
fabsched_deaf_flicker_TOP      := tb_fabsched_xchg
fabsched_deaf_flicker_FILES    := $(XCHG_FILES)
fabsched_deaf_flicker_PLUSARGS := +test=deaf_flicker
fabsched_deaf_flicker_SEEDS    := 1

TESTS += fabsched_deaf_flicker4
fabsched_deaf_flicker4_TOP      := tb_fabsched_xchg4
fabsched_deaf_flicker4_FILES    := $(XCHG_FILES)
fabsched_deaf_flicker4_PLUSARGS := +test=deaf_flicker
fabsched_deaf_flicker4_SEEDS    := 1
fabsched_deaf_flicker4_CI_SIMULATOR := sim

# Alternating reservations with control cells that take one to three periods to reach the peers,
# so that echoes name older sets while newer ones are released
TESTS += fabsched_kept_lag
fabsched_kept_lag_TOP      := tb_fabsched_xchg
fabsched_kept_lag_FILES    := $(XCHG_FILES)
fabsched_kept_lag_PLUSARGS := +test=kept +to_peer_min=300 +to_peer_max=700
fabsched_kept_lag_SEEDS    := 1 2

TESTS += fabsched_long_hold
fabsched_long_hold_TOP      := tb_fabsched_xchg
fabsched_long_hold_FILES    := $(XCHG_FILES)
fabsched_long_hold_PLUSARGS := +test=long_hold
fabsched_long_hold_SEEDS    := 1

TESTS += fabsched_long_hold4
fabsched_long_hold4_TOP      := tb_fabsched_xchg4
fabsched_long_hold4_FILES    := $(XCHG_FILES)
fabsched_long_hold4_PLUSARGS := +test=long_hold
fabsched_long_hold4_SEEDS    := 1
fabsched_long_hold4_CI_SIMULATOR := sim

TESTS += fabsched_kept_released
fabsched_kept_released_TOP      := tb_fabsched_xchg
fabsched_kept_released_FILES    := $(XCHG_FILES)
fabsched_kept_released_PLUSARGS := +test=kept_released
fabsched_kept_released_SEEDS    := 1 2

TESTS += fabsched_kept_unreleased
fabsched_kept_unreleased_TOP      := tb_fabsched_xchg
fabsched_kept_unreleased_FILES    := $(XCHG_FILES)
fabsched_kept_unreleased_PLUSARGS := +test=kept_unreleased
fabsched_kept_unreleased_SEEDS    := 1 2

TESTS += fabsched_kept_released4
fabsched_kept_released4_TOP      := tb_fabsched_xchg4
fabsched_kept_released4_FILES    := $(XCHG_FILES)
fabsched_kept_released4_PLUSARGS := +test=kept_released
fabsched_kept_released4_SEEDS    := 1
fabsched_kept_released4_CI_SIMULATOR := sim

TESTS += fabsched_kept_unreleased4
fabsched_kept_unreleased4_TOP      := tb_fabsched_xchg4
fabsched_kept_unreleased4_FILES    := $(XCHG_FILES)
fabsched_kept_unreleased4_PLUSARGS := +test=kept_unreleased
fabsched_kept_unreleased4_SEEDS    := 1
fabsched_kept_unreleased4_CI_SIMULATOR := sim
