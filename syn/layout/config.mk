# Iwate-SW layout settings

# Block, netlist and constraints
LAYOUT_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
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
# Size the register file's die by its pins rather than its cells. Its 27,639
# port bits need a die perimeter of 1,327 um at one pin a track, and 18% gives
# about 1,600 um, which leaves a fifth of the edge tracks free for routing.
ifeq ($(LAYOUT_NAME),iw_regs)
export CORE_UTILIZATION = 18
endif

# Give the lookup a die of 310 um. Its 20,644 port bits need a perimeter of
# 991 um, and its cells alone would make a die of 36 um.
ifeq ($(LAYOUT_NAME),iw_lookup)
export DIE_AREA = 0 0 310 310
export CORE_AREA = 2 2 308 308
export CORE_UTILIZATION =
endif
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

# Repair the worst 5% of the failing endpoints in the 8-port crossbar and
# allocator, besides the worst path. The crossbar's repair of all 9,203 was
# still running after 40 minutes, and the allocator misses by far more.
ifneq ($(filter iw_xbar_8port iw_sw_alloc_8port,$(LAYOUT_NAME)),)
export TNS_END_PERCENT = 5
endif

# Checks written after the final report
export POST_FINAL_REPORT_TCL := $(LAYOUT_DIR)/checks.tcl
