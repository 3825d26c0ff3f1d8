export PLATFORM = asap7
# The Makefile names the unit to lay out in DESIGN_NAME.
export DESIGN_NAME ?= lcr_lsu
export DESIGN_NICKNAME = $(DESIGN_NAME)

SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

# DESIGN
# The synthesized netlist comes in as SYNTH_NETLIST_FILES and the macro names as MACROS.
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(SYN_DIR)/lcr_lsu.sdc

# MACROS
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# RESETS
# The resets are timed from clock tree synthesis on, after placement has buffered them.
export PRE_CTS_TCL = $(SYN_DIR)/reset_timing.tcl

# HOLD
# Routing added about a picosecond to the placement estimate of the paths into the tag macros' write data at BC
# (-0.9 ps with a margin of 0 and again with 5), while every 5 ps of margin costs the input paths of the VRF port
# tens of picoseconds of setup at WC through their hold buffers, so hold is repaired with a margin of 8 ps.
export HOLD_SLACK_MARGIN ?= 8

# CORNERS
# The fakeram macros have one Liberty view, so it serves both corners.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN
# A unit with many ports for its size needs a lower utilization (PNR_UTILIZATION) to give its pins room.
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60
# The block has 4,460 port bits. At the router's default of two tracks between pins, the 1,019 bits of the CSR
# input landed in one stretch of an edge with their registers and hold buffers beside them, and the router left
# that spot with over a thousand violations. Four tracks spread each bus over twice the edge. Six also routed
# clean but lengthened the VRF port's input paths.
export PLACE_PINS_ARGS ?= -min_distance 4 -min_distance_in_tracks
