# Monzonite-PP build and test

SHELL := bash
NPROC := $(shell nproc)
export TMPDIR ?= /tmp

include tools/tools.mk
include $(sort $(wildcard dv/*/tests.mk))

.PHONY: ci regress lint test costs elab formal formal-long coverage model mutants regs synth synth-report synth-sim pnr pnr-report pnr-equiv clean FORCE
.DEFAULT_GOAL := ci

# Check the test runner's verdicts on fake tests, then run every check in one pool of jobs, so
# that no stage waits for the tail of the one before, summarize the tests, measure coverage and
# run the mutants, and fail if any check failed. CI runs each test once (make ci), and the
# regression runs every seed in both simulators (make regress).
ci: POOL_RESULTS = $(CI_TEST_RESULTS)
ci: POOL_BINS = $(CI_TEST_BINS)
regress: POOL_RESULTS = $(REGRESS_TEST_RESULTS)
regress: POOL_BINS = $(REGRESS_TEST_BINS)
ci: POOL_PROOFS = $(FORMAL_JOBS)
regress: POOL_PROOFS = $(FORMAL_JOBS) $(FORMAL_LONG_JOBS)

ci regress:
	@start=$$(date +%s); status=0; \
	echo "$@: lint, $(words $(POOL_RESULTS)) test runs, $(words $(POOL_BINS)) Verilator builds, $(words $(POOL_PROOFS)) proofs and elaboration on $(NPROC) cores"; \
	dv/run_tests_check.sh || status=1; \
	$(if $(filter $(WIDE_BINS),$(POOL_BINS)),$(MAKE) --no-print-directory $(filter $(WIDE_BINS),$(POOL_BINS)) || status=1;) \
	$(MAKE) --no-print-directory -k -j$(NPROC) $(call pool_jobs,$(POOL_RESULTS),$(POOL_BINS)) || status=1; \
	pool=$$(date +%s); \
	echo "$@: job pool took $$(( pool - start )) s; the costliest runs and builds:"; \
	dv/run_tests.sh costs 20 $(POOL_RESULTS) $(POOL_BINS); \
	dv/run_tests.sh summary $(POOL_RESULTS) || status=1; \
	$(MAKE) --no-print-directory coverage || status=1; \
	$(MAKE) --no-print-directory -j$(NPROC) mutants || status=1; \
	echo "$@: summary, coverage and mutants took $$(( $$(date +%s) - pool )) s"; \
	echo "$@: $$(( $$(date +%s) - start )) s wall on $(NPROC) cores, $$([ $$status -eq 0 ] && echo passed || echo failed)"; \
	exit $$status

# Sources by list, where a plain source stands in for a list not yet written
PKG_LIST := $(or $(wildcard rtl/mzp_pkg.f),rtl/mzp_pkg.sv)
MACRO_LIST := $(wildcard rtl/mzp_sim_macros.f)
source_args = $(foreach item,$(1),$(if $(filter %.f,$(item)),-f $(item),$(item)))

# Shipped builds, as indexes into the preset table of the package
BUILDS := 0 1 2 3 4 5 6 7

# Check the whole top on every build, or the library modules until the top exists
ifneq ($(wildcard rtl/mzp_top.f),)
DESIGN_LISTS := $(PKG_LIST) rtl/mzp_top.f
DESIGN_RUNS := $(addprefix mzp_top@,$(BUILDS))
else
DESIGN_LISTS := $(PKG_LIST) rtl/mzp_lib.f
DESIGN_RUNS := $(addsuffix @0,mzp_ram_sp mzp_ram_tp mzp_fifo mzp_fifo_ram mzp_skid mzp_rst_sync)
endif
run_top = $(firstword $(subst @, ,$(1)))
run_build = $(lastword $(subst @, ,$(1)))
run_params = $(if $(filter mzp_top,$(call run_top,$(1))),BUILD=$(call run_build,$(1)))

# Lint

VERILATOR_LINT := verilator --lint-only -Wall rtl/lint/verilator.vlt
SLANG_LINT := slang -Wextra -Werror -q -f rtl/lint/slang.f

lint:
	@$(MAKE) --no-print-directory -k -j$(NPROC) \
	  $(addprefix lint-verilator-,$(DESIGN_RUNS)) $(addprefix lint-slang-,$(DESIGN_RUNS))

lint-verilator-%: FORCE
	@mkdir -p build/lint
	@if $(VERILATOR_LINT) --top-module $(call run_top,$*) \
	    $(addprefix -G,$(call run_params,$*)) \
	    $(call source_args,$(DESIGN_LISTS) $(MACRO_LIST)) >build/lint/verilator-$*.log 2>&1; then \
	  echo "lint: Verilator $* clean"; \
	else \
	  grep -E '^%' build/lint/verilator-$*.log; \
	  echo "lint: Verilator $* failed, see build/lint/verilator-$*.log"; \
	  exit 1; \
	fi

lint-slang-%: FORCE
	@mkdir -p build/lint
	@if $(SLANG_LINT) --top $(call run_top,$*) \
	    $(addprefix -G ,$(call run_params,$*)) \
	    $(call source_args,$(DESIGN_LISTS) $(MACRO_LIST)) >build/lint/slang-$*.log 2>&1; then \
	  echo "lint: slang $* clean"; \
	else \
	  grep -E 'error|warning' build/lint/slang-$*.log; \
	  echo "lint: slang $* failed, see build/lint/slang-$*.log"; \
	  exit 1; \
	fi

# Tests, on every seed in the simulator and in Verilator

# Wall-clock limits against a hung run. They leave room for a loaded machine, because the tests'
# own cycle watchdogs are what judge a slow design.
TEST_TIMEOUT ?= 900
BUILD_TIMEOUT ?= 3600
SIMULATORS ?= sim verilator
TEST_NAMES := $(or $(T),$(TESTS))
VERILATOR_TEST := verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique
# Coverage points go into every Verilator top but the default-build top, whose modules the reduced
# top covers with other sizes, because they would lengthen its build, the longest of CI
COVERAGE_FLAGS := --coverage-line --coverage-user
NO_COVERAGE_TOPS ?= tb_top_default

test_limit = $(or $($(1)_TIMEOUT),$(TEST_TIMEOUT))
# A test may name the simulators it runs in (NAME_SIMULATORS); the default is both
test_simulators = $(filter $(SIMULATORS),$(or $($(1)_SIMULATORS),sim verilator))
test_results = $(foreach seed,$($(1)_SEEDS),\
  $(foreach simulator,$(call test_simulators,$(1)),build/test/$(1)/$(simulator)/$(seed)/result))
# Start the longest chains first, by the measured seconds in the cost table, where a Verilator
# build counts with its longest run
COST_TABLE := dv/costs.txt
longest_first = $(shell dv/run_tests.sh order $(COST_TABLE) \
  "$(foreach name,$(TESTS),$(name):$($(name)_TOP))" $(1))
TEST_RESULTS := $(call longest_first,$(foreach name,$(TEST_NAMES),$(call test_results,$(name))))

test:
	@if [ -z "$(TEST_NAMES)" ]; then echo "test: no tests registered"; exit 1; fi
	@for name in $(TEST_NAMES); do \
	  if [[ " $(TESTS) " != *" $$name "* ]]; then echo "test: $$name is not registered"; exit 1; fi; \
	done
	@echo "test: $(words $(TEST_RESULTS)) runs of $(words $(TEST_NAMES)) tests on $(NPROC) cores"
	@$(MAKE) --no-print-directory -k -j$(NPROC) $(call longest_first,$(TEST_BINS) $(TEST_RESULTS)) || true
	@dv/run_tests.sh costs 10 $(TEST_RESULTS) $(TEST_BINS)
	@dv/run_tests.sh summary $(TEST_RESULTS)

# Rewrite the cost table from the times of the runs and builds left in build/test
costs:
	@dv/run_tests.sh table $(COST_TABLE) $(wildcard build/test/*/*/*/result) \
	  $(foreach top,$(TEST_TOPS),build/test/verilator/$(top)/V$(top))
	@echo "costs: $(COST_TABLE) rewritten"

# Build each testbench top once in Verilator (with TOP_VERILATOR_FLAGS where a top sets them), then
# run every test and seed in folders of their own
test_bin = build/test/verilator/$($(1)_TOP)/V$($(1)_TOP)
TEST_TOPS := $(sort $(foreach name,$(TESTS),$($(name)_TOP)))
verilator_tops = $(sort $(foreach name,$(1),$(if $(filter verilator,$(call test_simulators,$(name))),$($(name)_TOP))))
TEST_BINS := $(call longest_first,$(foreach top,$(call verilator_tops,$(TEST_NAMES)),build/test/verilator/$(top)/V$(top)))
first_test_of = $(firstword $(foreach name,$(TESTS),$(if $(filter $(1),$($(name)_TOP)),$(name))))

# Tops whose Verilator runs take seconds next to minutes of build compile their C++ without
# optimization. That took tb_ram from 151 to 53 s of build CPU, and its runs from 1 to 2 s, and
# tb_reasm from 697 to 123 s. The general filter's main bench stays optimized, because its swap
# test runs for minutes without.
VERILATOR_UNOPTIMIZED_TOPS ?= tb_ram tb_fifo tb_exact tb_resolve tb_qm tb_gfilter_rules64 tb_reasm

# The whole-design tops group their C++ into twice as many files as the machine has cores and
# compile them in as many jobs as cores, because their builds lead the longest chain of CI. With
# two jobs the default-build top went into two files of 27 and 20 MB for the fast code, and the
# build waited on one compiler for most of its time. Other tops take two jobs.
VERILATOR_WIDE_TOPS ?= tb_top tb_top_default
# A check builds them one at a time on every core before its pool starts, because in the pool they
# would find no free job slot and compile in one job at the head of the longest chain
WIDE_BINS = $(foreach top,$(VERILATOR_WIDE_TOPS),build/test/verilator/$(top)/V$(top))
verilator_jobs = $(if $(filter $(1),$(VERILATOR_WIDE_TOPS)),--build-jobs $(NPROC) \
  --output-groups $(shell echo $$(( 2 * $(NPROC) ))),--build-jobs 2)

# The other tops compile their fast code at -O1 rather than the default -Os. On one core that
# took the default-build top's C++ from 1,150 to 500 s of CPU, and its runs took about as long
# (top_full_line_1500 26 s of CPU against 28, top_full_contexts 72 against 68). At -O0 the C++
# took 290 s, but top_full_line_1500 took 171 s.
verilator_opt = $(if $(filter $(1),$(VERILATOR_UNOPTIMIZED_TOPS)),-CFLAGS -O0,-MAKEFLAGS \
  OPT_FAST=-O1 -MAKEFLAGS OPT_GLOBAL=-O1)

define bin_rules
build/test/verilator/$(1)/V$(1): FORCE
	@dv/run_tests.sh build $(1) $$(@D) $(BUILD_TIMEOUT) $(VERILATOR_TEST) $(call verilator_jobs,$(1)) \
	  $(call verilator_opt,$(1)) \
	  $($(1)_VERILATOR_FLAGS) \
	  $(if $(filter $(1),$(NO_COVERAGE_TOPS)),,$(COVERAGE_FLAGS)) --top-module $(1) $$(call source_args,$($(call first_test_of,$(1))_FILES)) \
	  --Mdir $$(@D) -o V$(1)
endef
$(foreach top,$(TEST_TOPS),$(eval $(call bin_rules,$(top))))

# Every run is repeated on each call. A Verilator run also waits for its build, which can be up to
# date and older than the run's last result. Simulator runs of one top share its compiled design
# through the cache folder SIM_CACHE, where the simulator has one.
define test_rules
build/test/$(1)/verilator/%/result: $(call test_bin,$(1)) FORCE
	@dv/run_tests.sh run $(1) verilator $$* $$(@D) $$(call test_limit,$(1)) \
	  $(CURDIR)/$$< +verilator+seed+$$* +verilator+rand+reset+2 \
	  +verilator+coverage+file+$(CURDIR)/$$(@D)/coverage.dat +seed=$$* $($(1)_PLUSARGS)

build/test/$(1)/sim/%/result: FORCE
	@$(if $(SIM_CACHE),mkdir -p $(SIM_CACHE) && )dv/run_tests.sh run $(1) sim $$* $$(@D) $$(call test_limit,$(1)) \
	  $$(call sim_cmd,$($(1)_TOP),$($(1)_FILES),$$*,$($(1)_DUT)) +seed=$$* $($(1)_PLUSARGS)
endef
$(foreach name,$(TEST_NAMES),$(eval $(call test_rules,$(name))))

# Elaboration by synthesis, with the SRAM macros as black boxes

ELAB_BUILDS ?= $(BUILDS)
ELAB_RUNS := $(filter $(addprefix %@,$(ELAB_BUILDS)),$(DESIGN_RUNS))

elab:
	@$(MAKE) --no-print-directory -k -j$(NPROC) $(addprefix elab-,$(ELAB_RUNS))

# Proofs that CI runs, and the longer ones that only the regression runs
FORMAL_JOBS := $(shell awk '!/^\#/ && NF { print $$1 }' dv/formal/jobs.txt)
FORMAL_LONG_JOBS := $(shell awk '!/^\#/ && NF { print $$1 }' dv/formal/jobs_long.txt)

# CI runs each test once, on its first seed, in one simulator: the one a test names in
# NAME_CI_SIMULATOR, else the simulator for the tops in CI_SIM_TOPS, else Verilator where the test
# runs there, for line and branch coverage and the cover points. CI_SIM_TOPS holds the default-build
# top, whose Verilator build is the longest of all, the agents' top, which has one test, and the
# unit benches at other sizes, whose Verilator builds cost 60 to 630 s of CPU for runs of seconds
# and whose modules the benches at their own sizes cover (over one CI run's data, leaving them out
# lost one branch point of 7,383). The reduced-build top runs in Verilator, because its build and
# runs together cost less than its runs in the simulator.
CI_SIM_TOPS ?= tb_top_default tb_agents tb_reasm_default tb_qm_default tb_fabsched_xchg32 \
  tb_gfilter_rules64 tb_gfilter_rules512
ci_simulator = $(or $($(1)_CI_SIMULATOR),$(if $(filter $($(1)_TOP),$(CI_SIM_TOPS)),sim,$(if \
  $(filter verilator,$(call test_simulators,$(1))),verilator,sim)))
ci_result = build/test/$(1)/$(call ci_simulator,$(1))/$(firstword $($(1)_SEEDS))/result
CI_TEST_RESULTS := $(foreach name,$(TESTS),$(call ci_result,$(name)))
CI_TEST_BINS := $(foreach top,$(sort $(foreach name,$(TESTS),$(if $(filter verilator,$(call \
  ci_simulator,$(name))),$($(name)_TOP)))),build/test/verilator/$(top)/V$(top))

# The regression runs every seed of every test in each simulator it names
REGRESS_TEST_RESULTS := $(foreach name,$(TESTS),$(call test_results,$(name)))
REGRESS_TEST_BINS := $(foreach top,$(call verilator_tops,$(TESTS)),build/test/verilator/$(top)/V$(top))

# Everything of a check but the mutants, longest first. Test runs record their verdicts and never
# fail the pool, and the summary judges them.
pool_jobs = $(call longest_first,$(2) $(addprefix elab-,$(ELAB_RUNS)) $(addprefix formal-,$(POOL_PROOFS)) \
  $(addprefix lint-verilator-,$(DESIGN_RUNS)) $(addprefix lint-slang-,$(DESIGN_RUNS)) $(1))

elab-%: FORCE
	@$(call elab_cmd,$(call run_top,$*),$(DESIGN_LISTS),$(call run_params,$*),$(MACRO_LIST),build/elab/$*.log)

# Line and branch coverage of the RTL and the test plan's cover points over every Verilator run,
# from the data the runs left

coverage:
	@mkdir -p build/coverage
	@data="$$(find build/test -path '*/verilator/*' -name coverage.dat 2>/dev/null)"; \
	if [ -z "$$data" ]; then echo "coverage: no coverage data, run the tests in Verilator first"; exit 1; fi; \
	echo "coverage: merging $$(echo "$$data" | wc -l) runs"; \
	verilator_coverage --write-info build/coverage/merged.info $$data >build/coverage/merge.log 2>&1 || \
	  { echo "coverage: merge failed, see build/coverage/merge.log"; exit 1; }; \
	python3 dv/coverage.py build/coverage/merged.info dv/coverage_exclusions.txt \
	  dv/known_failures.txt --plan doc/verification.rst \
	  --point-exclusions dv/cover_exclusions.txt $$data >build/coverage/report.txt; status=$$?; \
	grep -E '^coverage: (lines|PASS|FAIL|below)' build/coverage/report.txt; \
	sed -n '/^cover point/,$$p' build/coverage/report.txt | grep -v '^    '; \
	echo "coverage: every bin's count is in build/coverage/report.txt"; exit $$status

# Formal proofs at small sizes, one job per line of the table

formal:
	@$(MAKE) --no-print-directory -k -j$(NPROC) $(addprefix formal-,$(FORMAL_JOBS))

formal-long:
	@$(MAKE) --no-print-directory -k -j$(NPROC) $(addprefix formal-,$(FORMAL_LONG_JOBS))

formal-%: FORCE
	@dv/formal/run.sh $*

# Murphi models, outside CI

MODELS := $(wildcard dv/model/*.m)
MODEL_TIMEOUT ?= 300
# Checker threads, 0 for one per core
MODEL_THREADS ?= 0

model:
	@if [ -z "$(MODELS)" ]; then echo "model: no Murphi models in dv/model/"; exit 1; fi
	@$(MAKE) --no-print-directory -k $(patsubst dv/model/%.m,model-%,$(MODELS))

model-%: FORCE
	@mkdir -p build/model/$*
	@echo "model: $* generating the checker"
	@rumur --threads $(MODEL_THREADS) --output build/model/$*/$*.c dv/model/$*.m
	@cc -O2 -mcx16 -o build/model/$*/$* build/model/$*/$*.c -lpthread
	@echo "model: $* checking"
	@timeout $(MODEL_TIMEOUT) build/model/$*/$* 2>&1 | tee build/model/$*/log | \
	  awk '!/states explored/ || ++progress % 50 == 0'; \
	  status=$${PIPESTATUS[0]}; \
	  if [ $$status -eq 124 ]; then \
	    echo "model: $* ran past $(MODEL_TIMEOUT) s"; exit 1; \
	  elif [ $$status -ne 0 ] || ! grep -q 'No error found' build/model/$*/log; then \
	    echo "model: $* failed (exit status $$status), see build/model/$*/log"; exit 1; \
	  fi; \
	  echo "model: $* passed"

# Mutants of the drawn units

mutants:
	@dv/mutants/run.sh dv/mutants/mutants.csv

# Register header and register document

regs:
	@if [ ! -f sw/gen_regs.py ]; then echo "regs: sw/gen_regs.py not found"; exit 1; fi
	python3 sw/gen_regs.py

# Synthesis and layout, outside CI

SYNTH_TOP ?= mzp_top
SYNTH_BUILD ?= 0

# Every synthesis run must be timed at the clock of the requirements, 80 MHz, and meet it. The
# check reads the reports back, because synthesis ends with success whatever the slack.
SYNTH_PERIOD := 12.5

synth:
	$(SYNTH_CMD) $(SYNTH_TOP) "$(PKG_LIST) rtl/mzp_top.f" "BUILD=$(SYNTH_BUILD)" syn/$(SYNTH_TOP).sdc build/synth
	$(call synth_check_cmd,build/synth,$(SYNTH_PERIOD))

# Check the reports that an earlier synthesis run left, without running it
synth-report:
	$(call synth_check_cmd,build/synth,$(SYNTH_PERIOD))

# The full-size netlist in the simulator, started from X, on one top-level test. The netlist
# takes the bench's BUILD parameter, which must name the build it was synthesized at.
SYNTH_SIM_TEST ?= regs
SYNTH_SIM_LIMIT ?= 36000
CELL_MODELS := $(addprefix $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog/,sg13g2_udp.v sg13g2_stdcell.v)
SYNTH_SIM_FILES := rtl/mzp_pkg.sv rtl/lib/mzp_sram_pkg.sv rtl/ctrl/mzp_stats_pkg.sv $(MACRO_LIST) \
  $(CURDIR)/build/synth/sim/mzp_top.v dv/top/tb_top.f

synth-sim: FORCE
	@if [ "$(SYNTH_BUILD)" != 0 ]; then echo "synth-sim: the bench of the netlist is tb_top_default, build 0"; exit 1; fi
	@mkdir -p build/synth/sim
	sed 's/^module mzp_top(/module mzp_top #(parameter int unsigned BUILD = $(SYNTH_BUILD)) (/' \
	  build/synth/mzp_top.v >build/synth/sim/mzp_top.v
	@dv/run_tests.sh run synth_top_$(SYNTH_SIM_TEST) sim 1 build/synth/sim/$(SYNTH_SIM_TEST) $(SYNTH_SIM_LIMIT) \
	  $(call netlist_sim_cmd,tb_top_default,$(SYNTH_SIM_FILES),1,$(CELL_MODELS)) +seed=1 +test=$(SYNTH_SIM_TEST)

# One unit alone at the default build, with the unit constraints
synth-unit-%: FORCE
	$(SYNTH_CMD) mzp_$* "$(PKG_LIST) rtl/mzp_lib.f rtl/mzp_$*.f" "" syn/mzp_unit.sdc build/synth/unit_$*
	$(call synth_check_cmd,build/synth/unit_$*,$(SYNTH_PERIOD))

# Layout runs unit by unit at the reduced build, from one configuration and the unit constraints,
# one unit at a time on PNR_THREADS cores
PNR_UNITS ?= exact route gfilter resolve reasm bufmgr memport qm linesched fabsched oseg ctrl stats
PNR_THREADS ?= 2
export PNR_THREADS

synth-small-%: FORCE
	SYNTH_STAGES=build/synth/$*_small/stages $(SYNTH_CMD) mzp_$*_small "$(PKG_LIST) rtl/mzp_lib.f rtl/mzp_$*.f syn/mzp_$*_small.sv" "" \
	  syn/mzp_unit.sdc build/synth/$*_small
	$(call synth_check_cmd,build/synth/$*_small,$(SYNTH_PERIOD))

pnr-%: synth-small-%
	PNR_UNIT=$* $(PNR_CMD) syn/config.mk build/synth/$*_small/mzp_$*_small.v build/pnr/$*
	python3 syn/check_layout.py $*

# Lay out every unit, then check the sign-off reports of all of them
pnr:
	@status=0; for unit in $(PNR_UNITS); do $(MAKE) --no-print-directory pnr-$$unit || status=1; done; \
	python3 syn/check_layout.py $(PNR_UNITS) || status=1; exit $$status

# Check the sign-off reports that layout left, without running it
pnr-report:
	python3 syn/check_layout.py $(PNR_UNITS)

# Prove each routed netlist equal to the RTL of its wrapper, through the synthesized netlist
pnr-equiv: $(addprefix pnr-equiv-,$(PNR_UNITS))

pnr-equiv-%: FORCE
	$(EQUIV_NETLIST_CMD) mzp_$*_small "$(PKG_LIST) rtl/mzp_lib.f rtl/mzp_$*.f syn/mzp_$*_small.sv" \
	  "$(MACRO_LIST)" build/synth/$*_small/mzp_$*_small.v build/synth/$*_small/stages \
	  build/pnr/$*/results/ihp-sg13g2/mzp_$*/base/6_final.v build/equiv/$*

clean:
	rm -rf build/lint build/test build/sim build/elab build/coverage build/formal build/model build/mutants build/synth build/pnr build/equiv

FORCE:
