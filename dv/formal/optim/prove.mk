# The optimizer's target staging at its own eight entries with one tracked
# bag, and the whole optimizer with its record queue, staging RAM and
# datapath after pairing cut, by induction and bounded with the RTL's own
# assertions.
OPTIM_TASKS := admit admit_cover pair_stage pair_stage_cover pair pair_bmc pair_cover
PROVE_TASKS += $(addprefix optim.,$(OPTIM_TASKS))
PROVE_OPTIM_SOURCES := $(wildcard rtl/msm_optim*.sv) rtl/common/msm_ram_1r1w.sv rtl/common/msm_fifo.sv \
                       rtl/common/msm_skid.sv $(wildcard rtl/macros/fakeregfile_*.sv) $(wildcard $(PROVE_DIR)/optim/*)

# one step per task, as for prove-landing
PROVE_OPTIM_STEPS := $(addprefix prove-optim-,$(OPTIM_TASKS))

.PHONY: prove-optim prove-optim-fault $(PROVE_OPTIM_STEPS)

prove-optim: $(PROVE_OPTIM_STEPS)

$(PROVE_OPTIM_STEPS): prove-optim-%: $(PROVE_OPTIM_SOURCES)
	$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) prove PROVE_TASKS=optim.$*

# Planted faults: the head stops waiting for its state word, and a target
# beat enters any staged entry at its bag's index whatever bag the entry
# holds. The bounded runs of the same properties give the failing traces.
prove-optim-fault:
	$(PROVE_DIR)/plant_fault.sh $(PROVE_ABS)/fault/optim-pair optim pair_stage_bmc rtl/msm_optim_stage.sv \
	  '&& (i_optim == OPT_SGD || ent_st_done_r[head]);' \
	  '&& (i_optim == OPT_SGD || ent_tgt_done_r[head]);'
	$(PROVE_DIR)/plant_fault.sh $(PROVE_ABS)/fault/optim-admit optim admit_bmc rtl/msm_optim_stage.sv \
	  'assign on_admit = ent_valid_r[on_entry] && ent_bag_r[on_entry] == i_on_tb.bag' \
	  'assign on_admit = ent_valid_r[on_entry]'
