# Scrubwren FTM layout settings for OpenROAD-flow-scripts on ASAP7

export PLATFORM = asap7
export DESIGN_NAME ?= swr_ftm_lite
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

# Sources and constraints, from the folder of this file
SWR_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
export VERILOG_FILES ?= $(shell python3 $(SWR_ROOT)/scripts/flist.py $(SWR_ROOT)/rtl/$(DESIGN_NAME).f)
export SDC_FILE = $(SWR_ROOT)/syn/constraints.sdc

# RAM macros of the RAM wrappers
SWR_MACROS = fakeram_512x8 fakeram_256x64 fakeram_256x128 fakeram7_256x32 \
	fakeram7_128x64 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46 fakeram_64x20 \
	fakeram7_256x256
export ADDITIONAL_LEFS = $(foreach macro,$(SWR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(SWR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Slow and fast corners; the macros have one timing view for both
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
#
# Two units laid out alone get a core at 25% utilization instead of 40%. At
# 40% the averaging unit's core is 42 um wide, too narrow for its 42 um
# macro with the halo, and the host's edge has room for 2,216 pins against
# its 2,237 unit ports. A unit is laid out through a wrapper named after the
# unit and its build, so the list names the wrappers.
SWR_SPARSE_UNITS = swr_rtt_avg_full swr_host_full swr_host_lite
ifneq ($(filter $(DESIGN_NAME),$(SWR_SPARSE_UNITS)),)
export CORE_UTILIZATION ?= 25
endif
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.55
export MACRO_PLACE_HALO = 2 2
export PDN_TCL = $(SWR_ROOT)/syn/pdn.tcl
export TNS_END_PERCENT = 100

# Repair hold with 10 ps and setup with 50 ps to spare, so that the parasitics of
# detailed routing do not undo either. The hold buffers on the PHY ports leave
# little setup slack on their paths into the frame table.
export HOLD_SLACK_MARGIN ?= 10
export SETUP_SLACK_MARGIN ?= 50

# Repair setup and hold after the clock tree and again on global-route parasitics
export SKIP_CTS_REPAIR_TIMING = 0
export SKIP_INCREMENTAL_REPAIR = 0

# Repair slew and capacitance again after the hold repair of global routing
export POST_GLOBAL_ROUTE_TCL = $(SWR_ROOT)/syn/grt_repair.tcl
