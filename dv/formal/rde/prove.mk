# read engine id pool, one table port at eight ids
PROVE_TASKS += rde.pool rde.cover
PROVE_RDE_SOURCES := rtl/msm_rde_port.sv rtl/common/msm_fifo.sv rtl/common/msm_skid.sv \
                     rtl/common/msm_ram_1r1w.sv $(wildcard $(PROVE_DIR)/rde/*)

.PHONY: prove-rde prove-rde-fault

prove-rde: $(PROVE_RDE_SOURCES)
	$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) prove PROVE_TASKS="rde.pool rde.cover"

# planted fault: an id goes back to the free list on every beat, not only on the last;
# the bounded run of the same properties gives the failing trace
prove-rde-fault:
	$(PROVE_DIR)/plant_fault.sh $(PROVE_ABS)/fault/rde rde bmc rtl/msm_rde_port.sv \
	  'assign free_push    = !init_done_r || (q_pop && q_head.last);' \
	  'assign free_push    = !init_done_r || q_pop;'
