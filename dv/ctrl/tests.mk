CTRL_TOP_FILES := rtl/mzp_pkg.f rtl/mzp_top.f rtl/mzp_sim_macros.f dv/ctrl/tb_ctrl_top.f
CTRL_UNIT_FILES := rtl/mzp_pkg.f rtl/mzp_lib.f rtl/mzp_sim_macros.f rtl/mzp_ctrl.f dv/ctrl/tb_ctrl.f

TESTS += ctrl_top_regs
ctrl_top_regs_TOP      := tb_ctrl_top
ctrl_top_regs_FILES    := $(CTRL_TOP_FILES)
ctrl_top_regs_PLUSARGS := +test=regs
ctrl_top_regs_SEEDS    := 1 2
ctrl_top_regs_SIMULATORS := sim

TESTS += ctrl_top_irq
ctrl_top_irq_TOP      := tb_ctrl_top
ctrl_top_irq_FILES    := $(CTRL_TOP_FILES)
ctrl_top_irq_PLUSARGS := +test=irq
ctrl_top_irq_SEEDS    := 1
ctrl_top_irq_SIMULATORS := sim

TESTS += ctrl_top_reset
ctrl_top_reset_TOP      := tb_ctrl_top
ctrl_top_reset_FILES    := $(CTRL_TOP_FILES)
ctrl_top_reset_PLUSARGS := +test=reset
ctrl_top_reset_SEEDS    := 1 2
ctrl_top_reset_SIMULATORS := sim

TESTS += ctrl_init
ctrl_init_TOP      := tb_ctrl
ctrl_init_FILES    := $(CTRL_UNIT_FILES)
ctrl_init_PLUSARGS := +test=init
ctrl_init_SEEDS    := 1

TESTS += ctrl_tbl
ctrl_tbl_TOP      := tb_ctrl
ctrl_tbl_FILES    := $(CTRL_UNIT_FILES)
ctrl_tbl_PLUSARGS := +test=tbl
ctrl_tbl_SEEDS    := 1 2

TESTS += ctrl_ecc
ctrl_ecc_TOP      := tb_ctrl
ctrl_ecc_FILES    := $(CTRL_UNIT_FILES)
ctrl_ecc_PLUSARGS := +test=ecc
ctrl_ecc_SEEDS    := 1 2

TESTS += ctrl_bus
ctrl_bus_TOP      := tb_ctrl
ctrl_bus_FILES    := $(CTRL_UNIT_FILES)
ctrl_bus_PLUSARGS := +test=bus
ctrl_bus_SEEDS    := 1 2

TESTS += ctrl_scrub
ctrl_scrub_TOP      := tb_ctrl
ctrl_scrub_FILES    := $(CTRL_UNIT_FILES)
ctrl_scrub_PLUSARGS := +test=scrub
ctrl_scrub_SEEDS    := 1

TESTS += ctrl_seq
ctrl_seq_TOP      := tb_ctrl
ctrl_seq_FILES    := $(CTRL_UNIT_FILES)
ctrl_seq_PLUSARGS := +test=seq
ctrl_seq_SEEDS    := 1 2 3

TESTS += ctrl_seq_err
ctrl_seq_err_TOP      := tb_ctrl
ctrl_seq_err_FILES    := $(CTRL_UNIT_FILES)
ctrl_seq_err_PLUSARGS := +test=seq_err
ctrl_seq_err_SEEDS    := 1 2 3

TESTS += ctrl_seq_full
ctrl_seq_full_TOP      := tb_ctrl
ctrl_seq_full_FILES    := $(CTRL_UNIT_FILES)
ctrl_seq_full_PLUSARGS := +test=seq_full
ctrl_seq_full_SEEDS    := 1

TESTS += ctrl_seq_reset
ctrl_seq_reset_TOP      := tb_ctrl
ctrl_seq_reset_FILES    := $(CTRL_UNIT_FILES)
ctrl_seq_reset_PLUSARGS := +test=seq_reset
ctrl_seq_reset_SEEDS    := 1 2

STATS_UNIT_FILES := rtl/mzp_pkg.f rtl/mzp_lib.f rtl/mzp_sim_macros.f rtl/mzp_stats.f dv/ctrl/tb_stats.f

TESTS += ctrl_stats_burst
ctrl_stats_burst_TOP      := tb_stats
ctrl_stats_burst_FILES    := $(STATS_UNIT_FILES)
ctrl_stats_burst_PLUSARGS := +test=burst
ctrl_stats_burst_SEEDS    := 1 2

TESTS += ctrl_stats_atomic
ctrl_stats_atomic_TOP      := tb_stats
ctrl_stats_atomic_FILES    := $(STATS_UNIT_FILES)
ctrl_stats_atomic_PLUSARGS := +test=atomic
ctrl_stats_atomic_SEEDS    := 1

TESTS += ctrl_stats_overload
ctrl_stats_overload_TOP      := tb_stats
ctrl_stats_overload_FILES    := $(STATS_UNIT_FILES)
ctrl_stats_overload_PLUSARGS := +test=overload
ctrl_stats_overload_SEEDS    := 1 2

TESTS += ctrl_stats_reset
ctrl_stats_reset_TOP      := tb_stats
ctrl_stats_reset_FILES    := $(STATS_UNIT_FILES)
ctrl_stats_reset_PLUSARGS := +test=reset
ctrl_stats_reset_SEEDS    := 1 2
ctrl_stats_reset_DUT      := mzp_stats

TESTS += ctrl_scrub_cover
ctrl_scrub_cover_TOP      := tb_scrub
ctrl_scrub_cover_FILES    := rtl/mzp_pkg.f rtl/mzp_lib.f rtl/mzp_sim_macros.f rtl/mzp_ctrl.f dv/ctrl/tb_scrub.f
ctrl_scrub_cover_PLUSARGS := +test=scrub_cover
ctrl_scrub_cover_SEEDS    := 1
ctrl_scrub_cover_TIMEOUT  := 900

TESTS += ctrl_top_seq
ctrl_top_seq_TOP      := tb_ctrl_top
ctrl_top_seq_FILES    := $(CTRL_TOP_FILES)
ctrl_top_seq_PLUSARGS := +test=seq
ctrl_top_seq_SEEDS    := 1 2
ctrl_top_seq_SIMULATORS := sim

TESTS += ctrl_stats_top
ctrl_stats_top_TOP      := tb_stats_top
ctrl_stats_top_FILES    := rtl/mzp_pkg.f rtl/mzp_top.f rtl/mzp_sim_macros.f dv/ctrl/tb_stats_top.f
ctrl_stats_top_PLUSARGS := +test=ctrl_stats
ctrl_stats_top_SEEDS    := 1 2
ctrl_stats_top_SIMULATORS := sim

TESTS += ctrl_stats_ecc
ctrl_stats_ecc_TOP      := tb_stats
ctrl_stats_ecc_FILES    := $(STATS_UNIT_FILES)
ctrl_stats_ecc_PLUSARGS := +test=ecc
ctrl_stats_ecc_SEEDS    := 1 2

TESTS += ctrl_stats_events
ctrl_stats_events_TOP      := tb_stats
ctrl_stats_events_FILES    := $(STATS_UNIT_FILES)
ctrl_stats_events_PLUSARGS := +test=events
ctrl_stats_events_SEEDS    := 1 2
