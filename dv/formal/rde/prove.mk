# read engine id pools: one table port at eight read ids, one at four write ids, and the
# engine's two write sides together at four ids each, with their bounded return
RDE_TASKS := pool cover wpool wcover wpair wpcover wlive wlcover
PROVE_TASKS += $(addprefix rde.,$(RDE_TASKS))
PROVE_RDE_SOURCES := rtl/msm_rde.sv rtl/msm_rde_ids.sv rtl/msm_rde_port.sv rtl/msm_rde_wr.sv rtl/common/msm_fifo.sv \
                     rtl/common/msm_skid.sv rtl/common/msm_ram_1r1w.sv $(wildcard $(PROVE_DIR)/rde/*)

# one step per task, as for prove-landing
PROVE_RDE_STEPS := $(addprefix prove-rde-,$(RDE_TASKS))

.PHONY: prove-rde prove-rde-fault prove-rde-wr-fault $(PROVE_RDE_STEPS)

prove-rde: $(PROVE_RDE_STEPS)

$(PROVE_RDE_STEPS): prove-rde-%: $(PROVE_RDE_SOURCES)
	$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) prove PROVE_TASKS=rde.$*

# planted fault: an id goes back to the free list on every beat, not only on the last;
# the bounded run of the same properties gives the failing trace
prove-rde-fault:
	$(PROVE_DIR)/plant_fault.sh $(PROVE_ABS)/fault/rde rde bmc rtl/msm_rde_port.sv \
	  'assign id_return = q_pop && q_head.last;' \
	  'assign id_return = q_pop;'

# Planted write-id faults, each in its own copy:
#   one write side: a response puts back the id at the head of the free list, not its
#   own, so that id is handed out twice while the other is lost (bounded run)
#   both write sides: port 1 takes the response ids of port 0, so it frees ids that are
#   still out (the two-port proof; the single-port tasks cannot see the engine's wiring)
#   bounded return: a burst under way waits for a free id before its later beats, so its
#   own id comes back late although no safety property fails
prove-rde-wr-fault:
	$(PROVE_DIR)/plant_fault.sh $(PROVE_ABS)/fault/rde-wr rde wbmc rtl/msm_rde_ids.sv \
	  'assign free_push_id = init_done_r ? i_ret_id : init_id_r;' \
	  'assign free_push_id = init_done_r ? o_free_id : init_id_r;'
	$(PROVE_DIR)/plant_fault.sh $(PROVE_ABS)/fault/rde-pair rde wpbmc rtl/msm_rde.sv \
	  '.m_axi_bid    (m_axi1_bid),' \
	  '.m_axi_bid    (m_axi0_bid),'
	$(PROVE_DIR)/plant_fault.sh $(PROVE_ABS)/fault/rde-live rde wlbmc rtl/msm_rde_wr.sv \
	  'assign o_wr_ready = first ? init_done && free_valid && aw_ready && w_ready : w_ready;' \
	  'assign o_wr_ready = first ? init_done && free_valid && aw_ready && w_ready : w_ready && free_valid;'
