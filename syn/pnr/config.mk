export PLATFORM = asap7

# DESIGN
# Each unit of the layout build is laid out alone. The make target names the
# unit's top (DESIGN_NAME) and its netlist (SYNTH_NETLIST_FILES).
export DESIGN_NAME ?= gr_syn_in_slice
LAYOUT_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
export SDC_FILE = $(LAYOUT_DIR)gr_layout.sdc

# MACROS
# The RAM wrapper puts arrays over 4,096 bits on these.
MACROS = fakeram7_256x256 fakeram7_64x256 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 6 6
export MACRO_PLACEMENT_TCL = $(LAYOUT_DIR)macro_place.tcl

# CORNERS
# The macro libraries have one corner only, so both corners read them.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION ?= 35
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# REPORTS
export POST_FINAL_REPORT_TCL = $(LAYOUT_DIR)signoff.tcl
export PRE_CTS_TCL = $(LAYOUT_DIR)cts.tcl
