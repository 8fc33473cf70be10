# Proofs with SymbiYosys. Each unit folder under dv/formal holds its .sby file
# and a make fragment that adds its tasks to PROVE_TASKS as unit.task. Every
# task runs in its own folder; a task that fails, ends undecided or runs past
# PROVE_TIMEOUT fails the target.

PROVE_DIR     := dv/formal
PROVE_BUILD   ?= $(BUILD)/prove
PROVE_ABS      = $(abspath $(PROVE_BUILD))
PROVE_TIMEOUT ?= 900
PROVE_TASKS   :=

include $(wildcard $(PROVE_DIR)/*/prove.mk)

.PHONY: prove prove-run

prove:
	@start=$$(date +%s); \
	 $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -k -j$(JOBS) prove-run; \
	 status=$$?; echo "prove: $$(( $$(date +%s) - start )) s"; exit $$status

prove-run: $(foreach task,$(PROVE_TASKS),$(PROVE_BUILD)/$(task)/PASS)
	@test -n "$(PROVE_TASKS)" || { echo "FAIL prove: no tasks"; exit 1; }
	@for task in $(PROVE_TASKS); do \
	  printf '%-28s %s\n' $$task "$$(grep -h 'summary: Elapsed clock' \
	    $(PROVE_BUILD)/$$task/logfile.txt | sed 's/.*time //')"; \
	done

# unit.task runs task in dv/formal/unit/unit.sby; sby writes PASS only on a proof
$(PROVE_BUILD)/%/PASS: $(shell cat $(RTL_F)) $(wildcard rtl/macros/*.sv) \
	$(wildcard $(PROVE_DIR)/*/*.sby $(PROVE_DIR)/*/*.sv $(PROVE_DIR)/*/*.f)
	@mkdir -p $(PROVE_BUILD)
	@unit=$(basename $*); task=$(subst .,,$(suffix $*)); \
	 cd $(PROVE_DIR)/$$unit && timeout $(PROVE_TIMEOUT) sby -f -d $(PROVE_ABS)/$* $$unit.sby $$task \
	   > /dev/null || { echo "FAIL prove $*"; tail -5 $(PROVE_ABS)/$*/logfile.txt; exit 1; }
	@test -f $@ && echo "PASS prove $*"
