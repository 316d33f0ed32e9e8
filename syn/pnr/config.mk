# one configuration for every unit; the caller gives DESIGN_NAME, the unit's
# module, and SYNTH_NETLIST_FILES, its synthesized netlist

export PLATFORM = asap7

export SDC_FILE := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))unit.sdc

# corners

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# register-file macros

export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export MACRO_PLACE_HALO = 2 2
export MACRO_PLACEMENT_TCL := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))macro_place.tcl
export GDS_ALLOW_EMPTY = fake.*

# floorplan

# the units with macros hold at most four, which fit at this utilization
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60

# pins one track apart, as the register block's 3,788 ports would otherwise
# need a die of twice its area
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
