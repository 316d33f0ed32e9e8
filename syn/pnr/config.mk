# one configuration for every build of the whole block; the caller gives
# HBL_BUILD (xgpon_w32, xgspon_w32, xgpon_w64 or xgspon_w64 for the PHY, or
# the same with onu_ before it for the subsystem) and SYNTH_NETLIST_FILES,
# the build's synthesized netlist

HBL_BUILD ?= xgpon_w32
onu_build := $(filter onu_%,$(HBL_BUILD))
wide_build := $(filter %_w64,$(HBL_BUILD))

export PLATFORM = asap7
export DESIGN_NAME = $(if $(onu_build),hbl_onu_build,hbl_onu_phy_build)
export DESIGN_NICKNAME = $(HBL_BUILD)

syn_dir := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
export SDC_FILE = $(syn_dir)/constraints.sdc

# corners

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# register-file macros

export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export MACRO_PLACE_HALO = 2 2
export MACRO_PLACEMENT_TCL = $(syn_dir)/pnr/macro_place.tcl
export GDS_ALLOW_EMPTY = fake.*

# floorplan

# The core is sized for the macros to stack in one column at its left edge,
# not by the cells' area. The PHY has six of them at W = 32 and seven at
# W = 64, and the subsystem seven more. Each takes 37.6 um of the column with
# its halo, so the subsystem's core must be at least 489 um (W = 32) and
# 527 um (W = 64) high. It is made taller than wide so that it can keep
# most of the PHY's utilization.
ifneq ($(onu_build),)
export CORE_UTILIZATION = 18
export CORE_ASPECT_RATIO = 1.6
else
export CORE_UTILIZATION = $(if $(wide_build),25,27)
export CORE_ASPECT_RATIO = 1
endif
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.62

# pins one track apart, to keep the die from growing for the ports
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# timing repair

# Hold is padded to 20 ps, so the fast corner keeps a margin against the
# difference between the router's parasitics and extraction. In the
# subsystem's taller core that difference reached 24 ps into the macros'
# write pins, so it is padded to 40 ps.
export HOLD_SLACK_MARGIN = $(if $(onu_build),40,20)
