# Unit layout settings

export PLATFORM         = asap7
export DESIGN_NAME      = $(UNIT)
export DESIGN_NICKNAME  = $(UNIT)

# Take the unit netlist from synthesis and the shared unit constraints
export SYNTH_NETLIST_FILES = $(PNR_BUILD)/$(UNIT)/synth/$(UNIT).v
export SDC_FILE            = $(PNR_HOME)/unit.sdc

# Time setup and hold at the slow and fast corners
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Add every macro the RAM wrappers map to
PNR_MACROS = fakeram7_256x256 fakeram7_2048x39 fakeram7_256x32 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 8 8
export GDS_ALLOW_EMPTY  = fake.*

# Size the core from the cell area, low enough that every port finds a pin track
export CORE_UTILIZATION  = 35
# bw_mpu passes the 1,024-bit write data of both ports through, with the offsets of every lane,
# so its pins fill the perimeter of a core at 35%. Stacked vias at neighbouring pins then break
# the cut spacing rule, so its core is made larger.
ifeq ($(UNIT),bw_mpu)
export CORE_UTILIZATION  = 25
endif
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60

# Place pins on every track because the units have thousands of ports
export PLACE_PINS_ARGS   = -min_distance 1 -min_distance_in_tracks

# Repair hold with margin at both corners
export HOLD_SLACK_MARGIN  = 10
export SETUP_SLACK_MARGIN = 0

# Keep an M5 track off the pin column of every macro
export POST_MACRO_PLACE_TCL = $(PNR_HOME)/macro_snap.tcl
