# Iwate-SW layout settings

# Block, netlist and constraints
# The make call names the block, its module and its work folder (LAYOUT_NAME,
# DESIGN_NAME, WORK_HOME) and the synthesized netlist (SYNTH_NETLIST_FILES).
export PLATFORM = asap7
export DESIGN_NICKNAME = $(LAYOUT_NAME)
export SDC_FILE ?= $(LAYOUT_SDC)

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Memory macros
LAYOUT_MACROS = fakeram7_256x256 fakeregfile_128x64 fakeregfile_64x64
export ADDITIONAL_LEFS = $(LAYOUT_MACROS:%=$(PLATFORM_DIR)/lef/%.lef)
export ADDITIONAL_LIBS = $(LAYOUT_MACROS:%=$(PLATFORM_DIR)/lib/NLDM/%.lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Floorplan
export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY_LB_ADDON ?= 0.20

# Pins
# Let pins take every track of the edge, because the port and the crossbar have
# over 28,000 port bits, more than every second track holds at this utilization.
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Timing repair
export HOLD_SLACK_MARGIN ?= 10
export SETUP_SLACK_MARGIN = 0

# Checks written after the final report
export POST_FINAL_REPORT_TCL := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))/checks.tcl
