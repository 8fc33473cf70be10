# bag merger at four slots, with the adders, multipliers and RAM contents cut away
MERGER_TASKS := slots order accept cover
PROVE_TASKS += $(addprefix merger.,$(MERGER_TASKS))
PROVE_MERGER_SOURCES := rtl/msm_merger.sv rtl/msm_merger_add.sv rtl/msm_merger_release.sv rtl/common/msm_lead_zeros.sv \
                        rtl/common/msm_csa_tree.sv rtl/common/msm_fp32_operand.sv \
                        rtl/common/msm_fifo.sv rtl/common/msm_skid.sv rtl/common/msm_ram_sp.sv \
                        rtl/common/msm_ram_1r1w.sv $(wildcard $(PROVE_DIR)/merger/*)

# one step per task, as for prove-landing
PROVE_MERGER_STEPS := $(addprefix prove-merger-,$(MERGER_TASKS))

.PHONY: prove-merger prove-merger-fault $(PROVE_MERGER_STEPS)

prove-merger: $(PROVE_MERGER_STEPS)

$(PROVE_MERGER_STEPS): prove-merger-%: $(PROVE_MERGER_SOURCES)
	$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) prove PROVE_TASKS=merger.$*

# planted faults: the release waits on the wrong path, and a slot keeps the first-partial
# flags of its last bag; the bounded run of the same properties gives the failing traces
prove-merger-fault:
	$(PROVE_DIR)/plant_fault.sh $(PROVE_ABS)/fault/merger-path merger bmc rtl/msm_merger.sv \
	  "&& (rec_r[slot].rows_on == '0 || path_done_r[PATH_ON][slot])" \
	  "&& (rec_r[slot].rows_on == '0 || path_done_r[PATH_OFF][slot])"
	$(PROVE_DIR)/plant_fault.sh $(PROVE_ABS)/fault/merger-clear merger bmc rtl/msm_merger.sv \
	  "written_r[rel_slot_r]    <= '0;" \
	  "written_r[rel_slot_r]    <= written_r[rel_slot_r];"
