TB_TOP_FILES := rtl/mzp_pkg.f rtl/mzp_top.f rtl/mzp_sim_macros.f dv/top/tb_top.f

# Reset, registers and the model's own algorithms
TESTS += top_model
top_model_TOP      := tb_top
top_model_FILES    := $(TB_TOP_FILES)
top_model_PLUSARGS := +test=model
top_model_SEEDS    := 1

TESTS += top_agents
top_agents_TOP      := tb_agents
top_agents_FILES    := $(TB_TOP_FILES)
top_agents_PLUSARGS :=
top_agents_SEEDS    := 1 2

TESTS += top_pcap
top_pcap_TOP      := tb_top
top_pcap_FILES    := $(TB_TOP_FILES)
top_pcap_PLUSARGS := +test=pcap
top_pcap_SEEDS    := 1

TESTS += top_regs
top_regs_TOP      := tb_top
top_regs_FILES    := $(TB_TOP_FILES)
top_regs_PLUSARGS := +test=regs
top_regs_SEEDS    := 1 2

TESTS += top_regs_default
top_regs_default_TOP      := tb_top_default
top_regs_default_FILES    := $(TB_TOP_FILES)
top_regs_default_PLUSARGS := +test=regs
top_regs_default_SEEDS    := 1

TESTS += top_init
top_init_TOP      := tb_top
top_init_FILES    := $(TB_TOP_FILES)
top_init_PLUSARGS := +test=init
top_init_SEEDS    := 1 2

TESTS += top_first_access
top_first_access_TOP      := tb_top
top_first_access_FILES    := $(TB_TOP_FILES)
top_first_access_PLUSARGS := +test=first_access
top_first_access_SEEDS    := 1 2

TESTS += top_reset_activity
top_reset_activity_TOP      := tb_top
top_reset_activity_FILES    := $(TB_TOP_FILES)
top_reset_activity_PLUSARGS := +test=reset_activity
top_reset_activity_SEEDS    := 1 2 3

TESTS += top_random_start
top_random_start_TOP      := tb_top
top_random_start_FILES    := $(TB_TOP_FILES)
top_random_start_PLUSARGS := +test=random_start
top_random_start_SEEDS    := 1 2
top_random_start_DUT      := mzp_top

# Unicast path, registered once every unit on it is in the top's file list
TOP_BUILT_UNITS := $(shell sed -n 's|^-f rtl/mzp_\(.*\)\.f$$|\1|p' rtl/mzp_top.f 2>/dev/null)
TOP_UNICAST_UNITS := reasm bufmgr memport route resolve qm oseg
TOP_UNICAST_MODES := 64 65 129 1500 9216 v6 mixed errors backpressure reset slow_dram
TOP_PROC_UNITS := $(TOP_UNICAST_UNITS) linesched

define top_unicast_test
TESTS += top_unicast_$(1)
top_unicast_$(1)_TOP      := tb_top
top_unicast_$(1)_FILES    := $$(TB_TOP_FILES)
top_unicast_$(1)_PLUSARGS := +test=unicast_$(1)
top_unicast_$(1)_SEEDS    := 1
endef

ifeq ($(filter-out $(TOP_BUILT_UNITS),$(TOP_UNICAST_UNITS)),)
$(foreach mode,$(TOP_UNICAST_MODES),$(eval $(call top_unicast_test,$(mode))))
endif
ifeq ($(filter-out $(TOP_BUILT_UNITS),$(TOP_PROC_UNITS)),)
$(eval $(call top_unicast_test,proc))
endif

# Short unicast runs at the other interface and port counts, in the simulator only, because each
# build is a Verilator build of the whole design of its own
TOP_BUILD_TOPS := if16 ports4 ports32

define top_build_test
TESTS += top_unicast_$(1)
top_unicast_$(1)_TOP      := tb_top_$(1)
top_unicast_$(1)_FILES    := $$(TB_TOP_FILES)
top_unicast_$(1)_PLUSARGS := +test=unicast_$(1)
top_unicast_$(1)_SEEDS    := 1
top_unicast_$(1)_SIMULATORS := sim
endef

# Error cases and design-review cases, each predicted by the model
TOP_ERROR_TESTS := checks timeout fabric dram route_ecc runts
TOP_REVIEW_TESTS := header_rate channel_balance proc_ih

define top_named_test
TESTS += top_$(1)_$(2)
top_$(1)_$(2)_TOP      := tb_top
top_$(1)_$(2)_FILES    := $$(TB_TOP_FILES)
top_$(1)_$(2)_PLUSARGS := +test=$(1)_$(2)
top_$(1)_$(2)_SEEDS    := $(3)
top_$(1)_$(2)_TIMEOUT  := 900
endef

ifeq ($(filter-out $(TOP_BUILT_UNITS),$(TOP_PROC_UNITS)),)
$(foreach top,$(TOP_BUILD_TOPS),$(eval $(call top_build_test,$(top))))
$(foreach name,$(TOP_ERROR_TESTS),$(eval $(call top_named_test,errors,$(name),1 2)))
$(foreach name,$(TOP_REVIEW_TESTS),$(eval $(call top_named_test,review,$(name),1)))
$(eval $(call top_named_test,congestion,pushout,1 2))
endif

# Default build with full route tables, each Verilator run sharing the one build of tb_top_default
TOP_FULL_TESTS := line_64 line_65 line_129 line_1500 line_9216 line_mixed line_v6 line_window \
  contexts qm_errors credits parked live_tags

define top_full_test
TESTS += top_full_$(1)
top_full_$(1)_TOP      := tb_top_default
top_full_$(1)_FILES    := $$(TB_TOP_FILES)
top_full_$(1)_PLUSARGS := +test=full_$(1)
top_full_$(1)_SEEDS    := 1
top_full_$(1)_TIMEOUT  := 1800
endef

ifeq ($(filter-out $(TOP_BUILT_UNITS),$(TOP_PROC_UNITS)),)
$(foreach name,$(TOP_FULL_TESTS),$(eval $(call top_full_test,$(name))))

# 64-byte line output over every interface, and over one, in the simulator only
$(foreach name,spread_64 one_if_64,$(eval $(call top_full_test,$(name))))
top_full_spread_64_SEEDS := 1 2
top_full_spread_64_SIMULATORS := sim
top_full_one_if_64_SEEDS := 1 2
top_full_one_if_64_SIMULATORS := sim
endif

# Classification and replication against the model, on the small build and on the builds with
# other flow and rule counts. The other builds run in the simulator only, because each is a
# Verilator build of the whole design of its own.
TOP_CLASS_TESTS := mixed mcast discard16 counters updates ecc header_rate
TOP_CLASS_BUILDS := flows1k flows16k rules64 rules512

define top_class_test
TESTS += top_class_$(1)
top_class_$(1)_TOP      := tb_top
top_class_$(1)_FILES    := $$(TB_TOP_FILES)
top_class_$(1)_PLUSARGS := +test=class_$(1)
top_class_$(1)_SEEDS    := 1
top_class_$(1)_TIMEOUT  := 1800
endef

define top_class_build_test
TESTS += top_class_$(1)
top_class_$(1)_TOP      := tb_top_$(1)
top_class_$(1)_FILES    := $$(TB_TOP_FILES)
top_class_$(1)_PLUSARGS := +test=class_build
top_class_$(1)_SEEDS    := 1
top_class_$(1)_TIMEOUT  := 1800
top_class_$(1)_SIMULATORS := sim
endef

ifeq ($(filter-out $(TOP_BUILT_UNITS),$(TOP_PROC_UNITS) exact gfilter),)
$(foreach name,$(TOP_CLASS_TESTS),$(eval $(call top_class_test,$(name))))
$(foreach build,$(TOP_CLASS_BUILDS),$(eval $(call top_class_build_test,$(build))))
endif

# Rate exchange with the other ports played by the fabric model, and pacing at applied rates
define top_xchg_test
TESTS += top_xchg_$(1)
top_xchg_$(1)_TOP      := $(2)
top_xchg_$(1)_FILES    := $$(TB_TOP_FILES)
top_xchg_$(1)_PLUSARGS := +test=xchg_$(3)
top_xchg_$(1)_SEEDS    := $(4)
top_xchg_$(1)_TIMEOUT  := 1800
top_xchg_$(1)_SIMULATORS := $(5)
endef

ifeq ($(filter-out $(TOP_BUILT_UNITS),$(TOP_PROC_UNITS)),)
$(eval $(call top_xchg_test,rates,tb_top,rates,1 2,sim verilator))
$(eval $(call top_xchg_test,pace,tb_top,pace,1,sim verilator))
$(eval $(call top_xchg_test,output_reset,tb_top,output_reset,1,sim verilator))
$(eval $(call top_xchg_test,drift,tb_top,drift,1 2,sim verilator))
$(eval $(call top_xchg_test,drawn,tb_top,drawn,1 2,sim verilator))
$(eval $(call top_xchg_test,drift_loss,tb_top,drift_loss,1 2,sim verilator))
$(eval $(call top_xchg_test,slow,tb_top,slow,1 2,sim verilator))
$(eval $(call top_xchg_test,swap,tb_top,swap,1 2,sim verilator))
$(eval $(call top_xchg_test,lost_raise,tb_top,lost_raise,1 2,sim verilator))
$(eval $(call top_xchg_test,swap_default,tb_top_default,swap,1,sim verilator))
$(eval $(call top_xchg_test,pace_default,tb_top_default,pace,1,sim verilator))
$(eval $(call top_xchg_test,pace_ports4,tb_top_ports4,pace,1,sim))
$(eval $(call top_xchg_test,pace_ports32,tb_top_ports32,pace,1,sim))
endif

# Live table updates through the update queue under line-rate traffic, each packet checked against
# the answers of the table versions live while it was in the block
define top_upd_test
TESTS += top_upd_$(1)
top_upd_$(1)_TOP      := $(2)
top_upd_$(1)_FILES    := $$(TB_TOP_FILES)
top_upd_$(1)_PLUSARGS := +test=upd_$(3)
top_upd_$(1)_SEEDS    := 1
top_upd_$(1)_TIMEOUT  := $(4)
endef

ifeq ($(filter-out $(TOP_BUILT_UNITS),$(TOP_PROC_UNITS) exact gfilter),)
$(eval $(call top_upd_test,route,tb_top,route,1800))
$(eval $(call top_upd_test,route_walks,tb_top,route_walks,1800))
$(eval $(call top_upd_test,class,tb_top,class,1800))
$(eval $(call top_upd_test,barrier,tb_top,barrier,1800))
$(eval $(call top_upd_test,route_default,tb_top_default,route_full,5400))
endif

# Line and fabric schedulers against the model. The reserved-flow and shaper tests run at the
# default build, whose figures the requirements state.
define top_sched_test
TESTS += top_sched_$(1)
top_sched_$(1)_TOP      := $(2)
top_sched_$(1)_FILES    := $$(TB_TOP_FILES)
top_sched_$(1)_PLUSARGS := +test=sched_$(1)
top_sched_$(1)_SEEDS    := 1
top_sched_$(1)_TIMEOUT  := 1800
endef

ifeq ($(filter-out $(TOP_BUILT_UNITS),$(TOP_PROC_UNITS) fabsched),)
$(eval $(call top_sched_test,reserved,tb_top_default))
$(eval $(call top_sched_test,shaper,tb_top_default))
$(eval $(call top_sched_test,window,tb_top))
$(eval $(call top_sched_test,alternating,tb_top))
$(eval $(call top_sched_test,fabric_cells,tb_top))
$(eval $(call top_sched_test,reserved32,tb_top))
top_sched_reserved32_SEEDS := 1 2
endif

# SECDED errors in every kind of on-chip RAM under traffic, each outcome predicted by the model
TOP_RAM_ERROR_TESTS := corr uncorr queue

define top_ram_error_test
TESTS += top_ram_errors_$(1)
top_ram_errors_$(1)_TOP      := tb_top
top_ram_errors_$(1)_FILES    := $$(TB_TOP_FILES)
top_ram_errors_$(1)_PLUSARGS := +test=ram_errors_$(1)
top_ram_errors_$(1)_SEEDS    := 1 2
top_ram_errors_$(1)_TIMEOUT  := 1800
endef

ifeq ($(filter-out $(TOP_BUILT_UNITS),$(TOP_PROC_UNITS) exact gfilter stats),)
$(foreach name,$(TOP_RAM_ERROR_TESTS),$(eval $(call top_ram_error_test,$(name))))

# Seed 4 of the correctable errors lost two queued packets on an earlier build
top_ram_errors_corr_SEEDS := 1 2 4

# Two-bit flips in the chunk links alone, where a copy that reads past a bad link must leave
# marked bad
TESTS += top_ram_errors_qstate
top_ram_errors_qstate_TOP      := tb_top
top_ram_errors_qstate_FILES    := $(TB_TOP_FILES)
top_ram_errors_qstate_PLUSARGS := +test=qstate_errors
top_ram_errors_qstate_SEEDS    := 1 2
top_ram_errors_qstate_TIMEOUT  := 1800

TESTS += top_ram_errors_links
top_ram_errors_links_TOP      := tb_top
top_ram_errors_links_FILES    := $(TB_TOP_FILES)
top_ram_errors_links_PLUSARGS := +test=ram_errors_uncorr +ram_first=10 +ram_last=11
top_ram_errors_links_SEEDS    := 1 2
top_ram_errors_links_TIMEOUT  := 1800
endif

# Reassembly length claims past 16 bits, and first chunks refused while the buffer was full
define top_reasm_test
TESTS += top_reasm_$(1)
top_reasm_$(1)_TOP      := tb_top
top_reasm_$(1)_FILES    := $$(TB_TOP_FILES)
top_reasm_$(1)_PLUSARGS := +test=reasm_$(1)
top_reasm_$(1)_SEEDS    := 1 2
top_reasm_$(1)_TIMEOUT  := $(2)
top_reasm_$(1)_SIMULATORS := sim verilator
endef

ifeq ($(filter-out $(TOP_BUILT_UNITS),$(TOP_PROC_UNITS) stats),)
$(eval $(call top_reasm_test,claim6,900))
$(eval $(call top_reasm_test,claim4,900))
$(eval $(call top_reasm_test,refused_pool,1800))
endif
