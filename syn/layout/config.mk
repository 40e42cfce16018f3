# Layout of one Greta-SC unit on ASAP7, for the stock OpenROAD flow

export PLATFORM = asap7
export DESIGN_NAME ?= gsc_gang
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

LAYOUT_DIR := $(dir $(lastword $(MAKEFILE_LIST)))
export SDC_FILE = $(LAYOUT_DIR)gsc_unit.sdc

# Memory macros
LAYOUT_MACROS = fakeram7_256x256 fakeram7_256x32 fakeram7_256x34 fakeram7_64x256 \
  fakeram7_128x64 fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_2048x39 \
  fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Corners. The flow reads the slow corner alone, which sets every setup and
# slew limit before the clock tree. corner_modes.tcl adds the fast corner
# from the tree on, in a timing mode of its own.
export CORNER = WC
export TIMING_CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# A lone macro trial is about as tall as a core of its cells and macro at
# 50%, so its core is made wider and taller to leave the halo free
ifneq ($(filter macro_%,$(DESIGN_NICKNAME)),)
export CORE_UTILIZATION = 20
endif

# At 50% the router left a short between two of decode's M7 pins at the die
# edge, so its 20,700 ports get the longer edges of a core at 45%
ifeq ($(DESIGN_NICKNAME),gsc_decode)
export CORE_UTILIZATION = 45
endif

# Floorplan and placement
export CORE_UTILIZATION ?= 50
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY_LB_ADDON ?= 0.10
export TNS_END_PERCENT = 100

# The reset port is timed from the clock tree on, and from then each corner
# has a timing mode of its own in every step that times the clock tree
export PRE_CTS_TCL = $(LAYOUT_DIR)time_reset.tcl
export PRE_GLOBAL_ROUTE_TCL = $(LAYOUT_DIR)corner_modes.tcl
export PRE_FINAL_REPORT_TCL = $(LAYOUT_DIR)corner_modes.tcl
export POST_FINAL_REPORT_TCL = $(LAYOUT_DIR)signoff_report.tcl

# Pins take every track on two layers each way, because the units have
# thousands of ports for a few thousand cells
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
