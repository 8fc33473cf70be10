# The whole reduced block in one layout, to global route only. At 1.7 million
# cells the runs that route it in full take longer than the unit layout, which
# gives the block's figures.

include $(dir $(lastword $(MAKEFILE_LIST)))config.mk

export DESIGN_NAME     = msm_top
export DESIGN_NICKNAME = msm_top_reduced
export SDC_FILE        = $(PROJECT_DIR)/syn/msm_top.sdc
export SYNTH_NETLIST_FILES ?= $(PROJECT_DIR)/build/pnr/block/synth/msm_top.v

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
export POST_CTS_TCL           = $(PNR_CONFIG_DIR)/block_cts_hook.tcl

# A congested global route still writes its result, so that the stage's
# figures exist; the overflow stays in the route's log and congestion report.
export GLOBAL_ROUTE_ARGS = -congestion_iterations 30 -congestion_report_iter_step 5 -allow_congestion -verbose
