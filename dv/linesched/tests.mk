LINESCHED_FILES := rtl/mzp_pkg.f rtl/mzp_lib.f rtl/mzp_sim_macros.f rtl/mzp_linesched.f dv/linesched/tb_linesched.f

TESTS += linesched_random
linesched_random_TOP      := tb_linesched
linesched_random_FILES    := $(LINESCHED_FILES)
linesched_random_PLUSARGS := +test=random
linesched_random_SEEDS    := 1 2 6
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

TESTS += linesched_reserved
linesched_reserved_TOP      := tb_linesched
linesched_reserved_FILES    := $(LINESCHED_FILES)
linesched_reserved_PLUSARGS := +test=reserved
linesched_reserved_SEEDS    := 1
linesched_reserved_TIMEOUT  := 1200

TESTS += linesched_reserved_busy
linesched_reserved_busy_TOP      := tb_linesched
linesched_reserved_busy_FILES    := $(LINESCHED_FILES)
linesched_reserved_busy_PLUSARGS := +test=reserved_busy
linesched_reserved_busy_SEEDS    := 1
linesched_reserved_busy_TIMEOUT  := 1200

TESTS += linesched_shaper
linesched_shaper_TOP      := tb_linesched
linesched_shaper_FILES    := $(LINESCHED_FILES)
linesched_shaper_PLUSARGS := +test=shaper
linesched_shaper_SEEDS    := 1
linesched_shaper_TIMEOUT  := 1800

TESTS += linesched_alternating
linesched_alternating_TOP      := tb_linesched
linesched_alternating_FILES    := $(LINESCHED_FILES)
linesched_alternating_PLUSARGS := +test=alternating
linesched_alternating_SEEDS    := 1

TESTS += linesched_window
linesched_window_TOP      := tb_linesched
linesched_window_FILES    := $(LINESCHED_FILES)
linesched_window_PLUSARGS := +test=window
linesched_window_SEEDS    := 1

TESTS += linesched_decision
linesched_decision_TOP      := tb_linesched
linesched_decision_FILES    := $(LINESCHED_FILES)
linesched_decision_PLUSARGS := +test=decision
linesched_decision_SEEDS    := 1
linesched_decision_TIMEOUT  := 900

TESTS += linesched_catchup
linesched_catchup_TOP      := tb_linesched
linesched_catchup_FILES    := $(LINESCHED_FILES)
linesched_catchup_PLUSARGS := +test=catchup
linesched_catchup_SEEDS    := 1

TESTS += linesched_drr
linesched_drr_TOP      := tb_linesched
linesched_drr_FILES    := $(LINESCHED_FILES)
linesched_drr_PLUSARGS := +test=drr
linesched_drr_SEEDS    := 1

TESTS += linesched_decision_weighted
linesched_decision_weighted_TOP      := tb_linesched
linesched_decision_weighted_FILES    := $(LINESCHED_FILES)
linesched_decision_weighted_PLUSARGS := +test=decision_weighted
linesched_decision_weighted_SEEDS    := 1
linesched_decision_weighted_TIMEOUT  := 900

TESTS += linesched_round
linesched_round_TOP      := tb_linesched
linesched_round_FILES    := $(LINESCHED_FILES)
linesched_round_PLUSARGS := +test=round
linesched_round_SEEDS    := 1

TESTS += linesched_alternating_drain
linesched_alternating_drain_TOP      := tb_linesched
linesched_alternating_drain_FILES    := $(LINESCHED_FILES)
linesched_alternating_drain_PLUSARGS := +test=alternating_drain
linesched_alternating_drain_SEEDS    := 1 2 3 4

TESTS += linesched_shaper_mixed
linesched_shaper_mixed_TOP      := tb_linesched
linesched_shaper_mixed_FILES    := $(LINESCHED_FILES)
linesched_shaper_mixed_PLUSARGS := +test=shaper_mixed
linesched_shaper_mixed_SEEDS    := 1 2
linesched_shaper_mixed_TIMEOUT  := 1200

TESTS += linesched_broken
linesched_broken_TOP      := tb_linesched
linesched_broken_FILES    := $(LINESCHED_FILES)
linesched_broken_PLUSARGS := +test=broken
linesched_broken_SEEDS    := 1 2

TESTS += linesched_flush
linesched_flush_TOP      := tb_linesched
linesched_flush_FILES    := $(LINESCHED_FILES)
linesched_flush_PLUSARGS := +test=flush
linesched_flush_SEEDS    := 1 2

TESTS += linesched_shaper_exact
linesched_shaper_exact_TOP      := tb_linesched
linesched_shaper_exact_FILES    := $(LINESCHED_FILES)
linesched_shaper_exact_PLUSARGS := +test=shaper_exact
linesched_shaper_exact_SEEDS    := 1 2
linesched_shaper_exact_TIMEOUT  := 1800

TESTS += linesched_decision_one_if
linesched_decision_one_if_TOP      := tb_linesched
linesched_decision_one_if_FILES    := $(LINESCHED_FILES)
linesched_decision_one_if_PLUSARGS := +test=decision_one_if
linesched_decision_one_if_SEEDS    := 1

TESTS += linesched_light63
linesched_light63_TOP      := tb_linesched
linesched_light63_FILES    := $(LINESCHED_FILES)
linesched_light63_PLUSARGS := +test=light63
linesched_light63_SEEDS    := 1

TESTS += linesched_be_one_queue
linesched_be_one_queue_TOP      := tb_linesched
linesched_be_one_queue_FILES    := $(LINESCHED_FILES)
linesched_be_one_queue_PLUSARGS := +test=be_one_queue
linesched_be_one_queue_SEEDS    := 1

TESTS += linesched_popped_again
linesched_popped_again_TOP      := tb_linesched
linesched_popped_again_FILES    := $(LINESCHED_FILES)
linesched_popped_again_PLUSARGS := +test=popped_again
linesched_popped_again_SEEDS    := 1

TESTS += linesched_drain_in_flight
linesched_drain_in_flight_TOP      := tb_linesched
linesched_drain_in_flight_FILES    := $(LINESCHED_FILES)
linesched_drain_in_flight_PLUSARGS := +test=drain_in_flight
linesched_drain_in_flight_SEEDS    := 1

TESTS += linesched_tag_wrap
linesched_tag_wrap_TOP      := tb_linesched
linesched_tag_wrap_FILES    := $(LINESCHED_FILES)
linesched_tag_wrap_PLUSARGS := +test=tag_wrap
linesched_tag_wrap_SEEDS    := 1

TESTS += linesched_same_bucket
linesched_same_bucket_TOP      := tb_linesched
linesched_same_bucket_FILES    := $(LINESCHED_FILES)
linesched_same_bucket_PLUSARGS := +test=same_bucket
linesched_same_bucket_SEEDS    := 1

TESTS += linesched_span_moves
linesched_span_moves_TOP      := tb_linesched
linesched_span_moves_FILES    := $(LINESCHED_FILES)
linesched_span_moves_PLUSARGS := +test=span_moves
linesched_span_moves_SEEDS    := 1

TESTS += linesched_broken_lengths
linesched_broken_lengths_TOP      := tb_linesched
linesched_broken_lengths_FILES    := $(LINESCHED_FILES)
linesched_broken_lengths_PLUSARGS := +test=broken_lengths
linesched_broken_lengths_SEEDS    := 1 2

TESTS += linesched_spread
linesched_spread_TOP      := tb_linesched
linesched_spread_FILES    := $(LINESCHED_FILES)
linesched_spread_PLUSARGS := +test=spread
linesched_spread_SEEDS    := 1 2
