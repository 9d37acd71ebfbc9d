# Tool commands of the flow

# Simulator: compile and run one test in the current folder
#   $(call sim_cmd,TOP,FILE_LISTS,SEED,DUT)
# DUT, when given, starts that module from random two-state values drawn from SEED.
# Runs of one top share the compiled design through the cache in SIM_CACHE. Poppy keys it by top
# and options, and compiles again when a source has changed, so seeds and plusargs reuse it. A run
# builds and simulates on one thread, so that the job pool counts it as one core.
SIM_CACHE ?= $(CURDIR)/build/sim/cache
sim_cmd = poppy sim --threads 1 --build-threads 1 --cache $(SIM_CACHE) $(addprefix -f ,$(2)) --top $(1) --seed $(3) \
  $(if $(4),--two-state=random:$(3) --two-state-module $(4))

# Lines by which the simulator reports an $error or a failed assertion. It carries on after them
# and exits with status 1, so the test runner looks for them in the log of a known failure.
export SIM_ERROR_LINES := ^ERROR:

# Simulator on a netlist with the kit's cell models, timing checks and specify paths off
#   $(call netlist_sim_cmd,TOP,FILES,SEED,CELL_MODELS)
netlist_sim_cmd = poppy sim --threads 1 $(foreach item,$(2),$(if $(filter %.f,$(item)),-f $(item),$(item))) \
  $(addprefix -v ,$(4)) -nospecify --top $(1) --seed $(3)

# Synthesis reads the design and refuses latches, loops and bad drivers
#   $(call elab_cmd,TOP,FILE_LISTS,PARAMETERS,MACRO_LISTS,LOG)
elab_cmd = tools/elab.sh $(1) "$(2)" "$(3)" "$(4)" $(5)

# Synthesis of the full-size design at the slow corner
SYNTH_CMD = tools/synth.sh
PNR_CMD = tools/pnr.sh
EQUIV_CMD = eqcheck --config
EQUIV_NETLIST_CMD = tools/equiv_netlist.sh

# Reports of a synthesis run read back, failing on negative setup slack or a period other than PERIOD
#   $(call synth_check_cmd,OUT_DIR,PERIOD)
synth_check_cmd = python3 tools/check_synth.py --period $(2) $(1)
