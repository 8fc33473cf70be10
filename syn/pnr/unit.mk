# layout of one unit on its own; the caller names the unit in PNR_UNIT and
# passes its synthesized netlist

include $(dir $(lastword $(MAKEFILE_LIST)))config.mk

export DESIGN_NAME     = $(PNR_UNIT)
export DESIGN_NICKNAME = $(PNR_UNIT)
export SDC_FILE        = $(PROJECT_DIR)/syn/msm_unit.sdc

# floorplan settings of one unit, where its macros need them
-include $(PNR_CONFIG_DIR)/$(PNR_UNIT).mk
