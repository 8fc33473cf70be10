# layout of msm_top at the reduced size (2 tier banks, 16 KB landing buffer)
# for the stock ASAP7 flow; the netlist comes from synthesis with the same RTL

PNR_CONFIG_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
PROJECT_DIR    := $(abspath $(PNR_CONFIG_DIR)/../..)

export DESIGN_NAME     = msm_top
export DESIGN_NICKNAME = msm_top_reduced
export PLATFORM        = asap7

export SYNTH_NETLIST_FILES ?= $(PROJECT_DIR)/build/pnr/synth/msm_top.v
export SDC_FILE             = $(PROJECT_DIR)/syn/msm_top.sdc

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
export CORE_UTILIZATION       = 45
export CORE_ASPECT_RATIO      = 1
export CORE_MARGIN            = 4
export PLACE_DENSITY_LB_ADDON = 0.10
export MACRO_PLACE_HALO       = 2 2

# hold is repaired to 15 ps above zero, about two fast-corner buffers, because
# the routed parasitics differ from the estimate that repair works on
export HOLD_SLACK_MARGIN = 15

# runtime at over a million cells: placement without timing feedback, and
# repair that stops at the worst tenth of the failing endpoints
export GPL_TIMING_DRIVEN = 0
export TNS_END_PERCENT   = 10
export SKIP_LAST_GASP    = 1

# Setup repair after the clock tree is skipped: over 14,000 endpoints fail
# after placement, and in the first layout run the repair made the worst path
# worse and had not finished when it was stopped. Hold is repaired in the
# hook, and setup and hold again after global route.
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL           = $(PNR_CONFIG_DIR)/cts_hook.tcl

# setup is repaired once, on the parasitics of the global route
export SKIP_INCREMENTAL_REPAIR = 0

# A congested global route still writes its result, so that the stage's
# figures exist; the overflow stays in the route's log and congestion report.
export GLOBAL_ROUTE_ARGS = -congestion_iterations 30 -congestion_report_iter_step 5 -allow_congestion -verbose

# per-corner figures after global route and after the final extraction
export POST_GLOBAL_ROUTE_TCL = $(PNR_CONFIG_DIR)/grt_hook.tcl
export POST_FINAL_REPORT_TCL = $(PNR_CONFIG_DIR)/final_hook.tcl
