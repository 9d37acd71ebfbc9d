QM_FILES := rtl/mzp_pkg.f rtl/mzp_lib.f rtl/mzp_sim_macros.f rtl/mzp_qm.f dv/qm/tb_qm.f

TESTS += qm_random
qm_random_TOP      := tb_qm
qm_random_FILES    := $(QM_FILES)
qm_random_PLUSARGS := +test=random
qm_random_SEEDS    := 1 2
qm_random_DUT      := mzp_qm

TESTS += qm_samequeue
qm_samequeue_TOP      := tb_qm
qm_samequeue_FILES    := $(QM_FILES)
qm_samequeue_PLUSARGS := +test=samequeue
qm_samequeue_SEEDS    := 1 2

TESTS += qm_limits
qm_limits_TOP      := tb_qm
qm_limits_FILES    := $(QM_FILES)
qm_limits_PLUSARGS := +test=limits
qm_limits_SEEDS    := 1 2

TESTS += qm_pushout
qm_pushout_TOP      := tb_qm
qm_pushout_FILES    := $(QM_FILES)
qm_pushout_PLUSARGS := +test=pushout
qm_pushout_SEEDS    := 1 2

TESTS += qm_errors
qm_errors_TOP      := tb_qm
qm_errors_FILES    := $(QM_FILES)
qm_errors_PLUSARGS := +test=errors
qm_errors_SEEDS    := 1 2

TESTS += qm_qstate
qm_qstate_TOP      := tb_qm
qm_qstate_FILES    := $(QM_FILES)
qm_qstate_PLUSARGS := +test=qstate
qm_qstate_SEEDS    := 1 2

TESTS += qm_sustained
qm_sustained_TOP      := tb_qm
qm_sustained_FILES    := $(QM_FILES)
qm_sustained_PLUSARGS := +test=sustained
qm_sustained_SEEDS    := 1

TESTS += qm_reset
qm_reset_TOP      := tb_qm
qm_reset_FILES    := $(QM_FILES)
qm_reset_PLUSARGS := +test=reset
qm_reset_SEEDS    := 1

TESTS += qm_default_random
qm_default_random_TOP      := tb_qm_default
qm_default_random_FILES    := $(QM_FILES)
qm_default_random_PLUSARGS := +test=random
qm_default_random_SEEDS    := 1

TESTS += qm_heldevents
qm_heldevents_TOP      := tb_qm
qm_heldevents_FILES    := $(QM_FILES)
qm_heldevents_PLUSARGS := +test=heldevents
qm_heldevents_SEEDS    := 1 2

TESTS += qm_barrier
qm_barrier_TOP      := tb_qm
qm_barrier_FILES    := $(QM_FILES)
qm_barrier_PLUSARGS := +test=barrier
qm_barrier_SEEDS    := 1 2

TESTS += qm_backlog
qm_backlog_TOP      := tb_qm
qm_backlog_FILES    := $(QM_FILES)
qm_backlog_PLUSARGS := +test=backlog
qm_backlog_SEEDS    := 1 2

TESTS += qm_samequeue_gap
qm_samequeue_gap_TOP      := tb_qm
qm_samequeue_gap_FILES    := $(QM_FILES)
qm_samequeue_gap_PLUSARGS := +test=samequeue_gap
qm_samequeue_gap_SEEDS    := 1 2

TESTS += qm_flows
qm_flows_TOP      := tb_qm
qm_flows_FILES    := $(QM_FILES)
qm_flows_PLUSARGS := +test=flows
qm_flows_SEEDS    := 1 2
