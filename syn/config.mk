# Monzonite-PP layout of one unit at the reduced size (OpenROAD-flow-scripts variables)

export PLATFORM = ihp-sg13g2

# Unit to lay out, through its reduced-size wrapper in this folder
export PNR_UNIT ?= route
export DESIGN_NAME = mzp_$(PNR_UNIT)_small
export DESIGN_NICKNAME = mzp_$(PNR_UNIT)

SYN_DIR := $(abspath $(dir $(DESIGN_CONFIG)))

# The netlist comes from synthesis, so the sources only name the wrapper
export VERILOG_FILES = $(SYN_DIR)/$(DESIGN_NAME).sv
export SDC_FILE = $(SYN_DIR)/mzp_unit.sdc

# Both corners, with the SRAM macros that the netlist instantiates
SRAM_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAM_CELLS := $(sort $(if $(SYNTH_NETLIST_FILES), \
  $(shell grep -ohE '^\s*RM_IHPSG13_[0-9A-Za-z_]+' $(SYNTH_NETLIST_FILES))))

export CORNERS = slow fast
export ADDITIONAL_LEFS = $(foreach cell,$(SRAM_CELLS),$(SRAM_DIR)/lef/$(cell).lef)
export ADDITIONAL_SLOW_LIBS = $(foreach cell,$(SRAM_CELLS),$(SRAM_DIR)/lib/$(cell)_slow_1p08V_125C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach cell,$(SRAM_CELLS),$(SRAM_DIR)/lib/$(cell)_fast_1p32V_m55C.lib)
export ADDITIONAL_TYP_LIBS = $(foreach cell,$(SRAM_CELLS),$(SRAM_DIR)/lib/$(cell)_typ_1p20V_25C.lib)
export ADDITIONAL_GDS = $(foreach cell,$(SRAM_CELLS),$(SRAM_DIR)/gds/$(cell).gds)

# Floorplan. A unit with many macros gets a fixed die and a fence that keeps the
# macros 150 um inside it, so that the pins on every edge have room to get out.
# The route lookup fence holds its 39 macros of 4096 x 16 as 8 columns by 5 rows.
# The queue manager's 112 two-port macros take 18.7 mm2, with up to 376 pins on one edge.
# In a 4.7 mm fence global routing overflowed in the channels between them, so their fence is
# 6.7 mm wide and they fill 42% of it. Its power grid has not been built in this floorplan yet.
DIE_AREA_route = 0 0 4200 3800
CORE_AREA_route = 20 20 4180 3780
FENCE_route = 150 150 4050 3650
DIE_AREA_qm = 0 0 7000 7000
CORE_AREA_qm = 20 20 6980 6980
FENCE_qm = 150 150 6850 6850

# The memory port's 34 macros of 256 x 32 were placed against the die edge with their pins
# facing it, and 1,564 nets had to pass 1,014 tracks there, so they are fenced like the above
DIE_AREA_memport = 0 0 4400 4400
CORE_AREA_memport = 20 20 4380 4380
FENCE_memport = 150 150 4250 4250

# The fabric scheduler's 2,923 pins crowd every edge, and one run placed a macro against the
# top edge, where 546 nets had to pass 197 tracks, so its four macros are fenced as well
DIE_AREA_fabsched = 0 0 2600 2600
CORE_AREA_fabsched = 20 20 2580 2580
FENCE_fabsched = 150 150 2450 2450

# Repair hold to 0.4 ns in the fabric scheduler. The estimate of global routing times its long
# input wires up to 0.35 ns slower than the routed wires, and an input path repaired to 0.2 ns
# there ended 0.05 ns short of hold at the slow corner after routing.
HOLD_SLACK_MARGIN_fabsched = 0.4

UTILIZATION_resolve = 45
UTILIZATION_ctrl = 30

# The memory port's cells are spread wider to ease its 512-bit paths. Without the fence
# above, global routing overflowed by about 60,000 tracks at this density and at 0.60.
PLACE_DENSITY_memport = 0.35

ifneq ($(DIE_AREA_$(PNR_UNIT)),)
export DIE_AREA = $(DIE_AREA_$(PNR_UNIT))
export CORE_AREA = $(CORE_AREA_$(PNR_UNIT))
export RTLMP_FENCE_LX = $(word 1,$(FENCE_$(PNR_UNIT)))
export RTLMP_FENCE_LY = $(word 2,$(FENCE_$(PNR_UNIT)))
export RTLMP_FENCE_UX = $(word 3,$(FENCE_$(PNR_UNIT)))
export RTLMP_FENCE_UY = $(word 4,$(FENCE_$(PNR_UNIT)))
else
export CORE_UTILIZATION = $(or $(UTILIZATION_$(PNR_UNIT)),40)
export CORE_ASPECT_RATIO = 1
endif

# Macros are placed by the macro placer, with a halo wide enough for tap rows
export MACRO_PLACE_HALO = 20 20
export PDN_TCL = $(SYN_DIR)/pdn.tcl

# Reset pins stay untimed in floorplan repair, before placement buffers the reset tree
export PRE_FLOORPLAN_TCL = $(SYN_DIR)/floorplan_reset.tcl
export POST_FLOORPLAN_TCL = $(SYN_DIR)/floorplan_reset.tcl

# Sign-off figures per corner, read by check_layout.py
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/signoff.tcl

# Pins of one interface stay together
export IO_CONSTRAINTS = $(SYN_DIR)/io.tcl
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

export PLACE_DENSITY = $(or $(PLACE_DENSITY_$(PNR_UNIT)),0.60)
export TNS_END_PERCENT = 100
export HOLD_SLACK_MARGIN = $(or $(HOLD_SLACK_MARGIN_$(PNR_UNIT)),0.2)
export USE_FILL = 1

# Decap cells break the metal rule M1.b of the kit, so fill with fill cells alone
export FILL_CELLS = sg13g2_fill_1 sg13g2_fill_2
