# layout of one unit of the reduced build (2 tier banks, 16 KB landing
# buffer) for the stock ASAP7 flow; unit.mk names the unit and its netlist

PNR_CONFIG_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
PROJECT_DIR    := $(abspath $(PNR_CONFIG_DIR)/../..)

export PLATFORM = asap7

# macros that the reduced build maps its arrays onto
PNR_MACROS = fakeram7_2048x39 fakeram7_256x256 fakeram7_64x256 \
             fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46

export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# setup at the slow corner, hold at the fast one; the macros have one Liberty
# view, which both corners read after the cells
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan
export CORE_UTILIZATION       ?= 45
export CORE_ASPECT_RATIO      = 1
export CORE_MARGIN            = 4
export PLACE_DENSITY_LB_ADDON = 0.10
export MACRO_PLACE_HALO       = 2 2

# hold is repaired to 15 ps above zero, about two fast-corner buffers, because
# the routed parasitics differ from the estimate that repair works on
export HOLD_SLACK_MARGIN = 15

# The flow's repair after the clock tree is replaced by the hook, which first
# refers the port delays to the clock at a register of the tree as built.
# Setup and hold are repaired there and again on the parasitics of the global
# route, and the final timing checks the ports against the routed clock.
export SKIP_CTS_REPAIR_TIMING  = 1
export POST_CTS_TCL            = $(PNR_CONFIG_DIR)/cts_hook.tcl
export SKIP_INCREMENTAL_REPAIR = 0

export GLOBAL_ROUTE_ARGS = -congestion_iterations 30 -congestion_report_iter_step 5 -verbose

# per-corner figures after global route and after the final extraction
export POST_GLOBAL_ROUTE_TCL = $(PNR_CONFIG_DIR)/grt_hook.tcl
export POST_FINAL_REPORT_TCL = $(PNR_CONFIG_DIR)/final_hook.tcl
