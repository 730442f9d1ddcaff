# Layout of one Thame-CTP unit on asap7

# Given by the caller for each unit: PNR_TOP, PNR_NETLIST, PNR_MACROS (macro cells, may be empty)
# and PNR_UTILIZATION (percent, may be empty)
PNR_SYN_DIR := $(dir $(lastword $(MAKEFILE_LIST)))

export PLATFORM = asap7
export DESIGN_NAME = $(PNR_TOP)
export DESIGN_NICKNAME = thame
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE = $(abspath $(PNR_SYN_DIR)constraints.sdc)

# Slow (WC) and fast (BC) corners, each timed for setup and hold
export CORNER = WC
export CORNERS = WC BC
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY = fakeram.*|fakeregfile.*

# Floorplan, with the utilization of the layout list where a unit's pins or macros need another
export CORE_UTILIZATION = $(if $(PNR_UTILIZATION),$(PNR_UTILIZATION),45)
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO = 2 2

# Repair to a margin, so that the figures after routing stay above zero
export SETUP_SLACK_MARGIN = 20
export HOLD_SLACK_MARGIN = 20

# Let hold repair use the kit's hold buffers HB1xp67 to HB4xp67, which the platform's *xp* pattern
# leaves out. HB4xp67 gives about twice the delay of BUFx4 in the same area, so a unit whose every
# input needs some 650 ps of hold delay at the port stays within the repair's buffer limit. The list
# keeps every other cell that the platform leaves out.
override export DONT_USE_CELLS = *x1p*_ASAP7* A*xp*_ASAP7* HAxp*_ASAP7* I*xp*_ASAP7* M*xp*_ASAP7* \
  N*xp*_ASAP7* O*xp*_ASAP7* X*xp*_ASAP7* SDF* ICG*

# Per-corner slacks and the routing census after the final report
export POST_FINAL_REPORT_TCL = $(abspath $(PNR_SYN_DIR)signoff_report.tcl)
