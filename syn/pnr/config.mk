# Layout of one unit of one build under the stock flow. The Makefile sets
# DESIGN_NAME, BZF_BUILD, SYNTH_NETLIST_FILES and WORK_HOME for each run.
export PLATFORM        = asap7
export DESIGN_NAME     ?= bzf_regs
export BZF_BUILD       ?= small
export DESIGN_NICKNAME = $(DESIGN_NAME)_$(BZF_BUILD)

export SDC_FILE        = $(BZF_ROOT)/syn/pnr/bzf_pnr.sdc

# CORNERS
export CORNER          = WC
export CORNERS         = WC BC
export WC_LIB_FILES    = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES    = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# SRAM MACROS
# The macros have one Liberty view, which serves both corners.
BZF_MACROS             = fakeram7_256x256 fakeram7_64x256 fakeram7_128x64 fakeram7_256x32 \
                         fakeram7_2048x39
export ADDITIONAL_LEFS = $(foreach macro,$(BZF_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(BZF_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fakeram.*

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION       ?= 45
export CORE_ASPECT_RATIO      = 1
export CORE_MARGIN            = 2
export PLACE_DENSITY_LB_ADDON = 0.10

# The scratchpad is mostly SRAM macros whose wide data pins need routing
# room beside them and over them, so it also routes on M8 and M9. The
# macros' address pins have a 50 ps hold time, and the hold repair after
# global route stops at its buffer limit there, so hold is repaired to a
# wider margin, and once more on the global routes without that limit. The
# repair after the clock tree can stop at its buffer limit too, with hold
# met but short of that margin, so it may run a second and third pass.
ifeq ($(DESIGN_NAME),bzf_scratch)
export CORE_UTILIZATION  = 20
export MAX_ROUTING_LAYER = M9
export HOLD_SLACK_MARGIN = 50
export HOLD_REPAIR_PASSES = 3
export PRE_DETAIL_ROUTE_TCL = $(BZF_ROOT)/syn/pnr/repair_hold_routed.tcl
endif

# Most inputs of chol's arbitration go straight into flops, and laid out
# alone each of them needs up to 280 ps of hold delay against the clock tree.
# At the common utilization there was no room in the rows for the buffers,
# and they outnumber the cells of the part.
ifeq ($(DESIGN_NAME),bzf_chol_arb)
export CORE_UTILIZATION  = 20
export HOLD_REPAIR_PASSES = 3
endif

# Neu loses more hold slack between global and detailed routing than the
# common margin covers, so its margin is wider.
ifeq ($(DESIGN_NAME),bzf_neu)
export HOLD_SLACK_MARGIN = 30
endif

# PINS
# The units have thousands of port bits, so pins take every track on two
# layer pairs, or the die would be set by its perimeter.
# The scratchpad's die is large enough for pins on M4 and M5 alone, which
# keeps its M8 wires off the pins at the die edge (min-step faults on M8).
ifeq ($(DESIGN_NAME),bzf_scratch)
export IO_PLACER_H     = M4
export IO_PLACER_V     = M5
else
export IO_PLACER_H     = M4 M6
export IO_PLACER_V     = M5 M7
endif
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# TIMING REPAIR
# Hold is repaired with a small margin at both corners, so that the routed
# design keeps a positive hold slack after extraction.
export HOLD_SLACK_MARGIN  ?= 10
export HOLD_REPAIR_PASSES ?= 1
export SETUP_SLACK_MARGIN = 0
export TNS_END_PERCENT    = 100
export POST_CTS_TCL       = $(BZF_ROOT)/syn/pnr/repair_hold.tcl

# The reset release is timed from the clock tree on.
export PRE_CTS_TCL = $(BZF_ROOT)/syn/pnr/time_reset.tcl

# Each corner's slack and the unrouted nets, for the layout report
export POST_FINAL_REPORT_TCL = $(BZF_ROOT)/syn/pnr/corner_report.tcl
