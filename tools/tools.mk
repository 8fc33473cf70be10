# Recipes for the commercial tools: gatesyn (synthesis and design-rule
# elaboration), laypnr (place and route under OpenROAD-flow-scripts),
# poppy (event-driven simulation) and eqcheck (equivalence).

GATESYN  ?= gatesyn
POPPY    ?= poppy
EQCHECK  ?= eqcheck
LAYPNR   ?= /usr/local/bin/laypnr

ELAB_DIR := $(BUILD)/elab

.PHONY: elab

# the macro models are read as trusted black-box contents, the rest under the chip rules
elab:
	mkdir -p $(ELAB_DIR)
	set -o pipefail; $(GATESYN) lint --top $(TOP) --rules chip --no-latches --check-all \
	  $(addprefix --ours ,$(shell cat $(MACROS_F))) -f $(RTL_F) $(BUILD_FULL) \
	  --lists $(ELAB_DIR)/full_ 2>&1 | tee $(ELAB_DIR)/full.log
	set -o pipefail; $(GATESYN) lint --top $(TOP) --rules chip --no-latches --check-all \
	  $(addprefix --ours ,$(shell cat $(MACROS_F))) -f $(RTL_F) $(BUILD_REDUCED) \
	  --lists $(ELAB_DIR)/reduced_ 2>&1 | tee $(ELAB_DIR)/reduced.log
