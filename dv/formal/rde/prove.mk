# read engine id pools, one table port at eight read ids and one at four write ids
PROVE_TASKS += rde.pool rde.cover rde.wpool rde.wcover
PROVE_RDE_SOURCES := rtl/msm_rde_port.sv rtl/msm_rde_wr.sv rtl/common/msm_fifo.sv rtl/common/msm_skid.sv \
                     rtl/common/msm_ram_1r1w.sv $(wildcard $(PROVE_DIR)/rde/*)

.PHONY: prove-rde prove-rde-fault prove-rde-wr-fault

prove-rde: $(PROVE_RDE_SOURCES)
	$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) prove \
	  PROVE_TASKS="rde.pool rde.cover rde.wpool rde.wcover"

# planted fault: an id goes back to the free list on every beat, not only on the last;
# the bounded run of the same properties gives the failing trace
prove-rde-fault:
	$(PROVE_DIR)/plant_fault.sh $(PROVE_ABS)/fault/rde rde bmc rtl/msm_rde_port.sv \
	  'assign free_push    = !init_done_r || (q_pop && q_head.last);' \
	  'assign free_push    = !init_done_r || q_pop;'

# planted fault: a write response puts back the id at the head of the free list,
# not its own, so that id is handed out twice while the other is lost
prove-rde-wr-fault:
	$(PROVE_DIR)/plant_fault.sh $(PROVE_ABS)/fault/rde-wr rde wbmc rtl/msm_rde_wr.sv \
	  'assign free_push_id = init_done_r ? b_id : init_id_r;' \
	  'assign free_push_id = init_done_r ? free_id : init_id_r;'
