# landing buffer and miss merge, at 32 lines and 8 slots
LANDING_TASKS := slot order credit chain single ring pairs apart queue request \
                 arrival0 arrival1 arrival2 arrival3 beats0 beats1 beats2 beats3 written clear \
                 taken reader write land bound bmc cover
PROVE_TASKS += $(addprefix landing.,$(LANDING_TASKS))

# Every proof task is unbounded and rests on the others in earlier cycles, and some on
# helpers of the same cycle ranked below them (see the head of landing.sby). landing.bmc
# checks every property again from reset, without the helpers. The induction step of the
# drain bound (landing.step) has not finished in 20 minutes with Bitwuzla, nor in 15 with
# Boolector, so landing.step and landing.drain are left out here and run alone, with
# make prove PROVE_TASKS="landing.step landing.drain".

# The drain bound with the scheduler held to 8 lines, 2 slots and 2 readers, in phases,
# and its two covers. Together the tasks take about 7 minutes at two jobs and 9 minutes
# of CPU time, so they stay out of CI.
LANDING_DRAIN_TASKS := pool quiet1 quiet2 quiet3 quiet4 reach longest

# A planted fault in a copy of the tree must make a landing proof fail: the oldest slot
# is freed without waiting for its readers.
LANDING_FAULT_FILE  := rtl/msm_landing_slots.sv
LANDING_FAULT_OLD   := live_r\[free_ptr_r\] \&\& readers_r\[free_ptr_r\] == '0 \&\& !free_blocked
LANDING_FAULT_NEW   := live_r[free_ptr_r] \&\& !free_blocked
LANDING_FAULT_TASKS := landing.bmc
LANDING_FAULT_TREE  := $(abspath $(PROVE_BUILD))/fault/tree

PROVE_LANDING_SOURCES := $(wildcard rtl/msm_landing*.sv) rtl/common/msm_fifo.sv rtl/common/msm_ram_sp.sv \
                         rtl/common/msm_ram_1r1w.sv $(wildcard $(PROVE_DIR)/landing/*)

# Each task of prove-landing is a step of its own, so that a mutant row stops at the
# first task that fails; make -jN runs the steps side by side.
PROVE_LANDING_STEPS := $(addprefix prove-landing-,$(LANDING_TASKS))

.PHONY: prove-landing prove-landing-drain prove-landing-fault prove-landing-drain-fault $(PROVE_LANDING_STEPS)

prove-landing: $(PROVE_LANDING_STEPS)

$(PROVE_LANDING_STEPS): prove-landing-%: $(PROVE_LANDING_SOURCES)
	$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) prove PROVE_TASKS=landing.$*

prove-landing-drain: $(PROVE_LANDING_SOURCES)
	$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) prove \
	  PROVE_TASKS="$(addprefix landing.,$(LANDING_DRAIN_TASKS))"

prove-landing-fault:
	rm -rf $(LANDING_FAULT_TREE) && mkdir -p $(LANDING_FAULT_TREE)
	cp -r rtl dv sw scripts tools syn Makefile $(LANDING_FAULT_TREE)/
	sed -i "s/$(LANDING_FAULT_OLD)/$(LANDING_FAULT_NEW)/" \
	  $(LANDING_FAULT_TREE)/$(LANDING_FAULT_FILE)
	! cmp -s $(LANDING_FAULT_FILE) $(LANDING_FAULT_TREE)/$(LANDING_FAULT_FILE)
	@if $(MAKE) --no-print-directory -C $(LANDING_FAULT_TREE) prove \
	      PROVE_TASKS="$(LANDING_FAULT_TASKS)" JOBS=$(JOBS); then \
	   echo "FAIL prove-landing-fault: the proofs pass with the fault"; exit 1; \
	 fi; \
	 for task in $(LANDING_FAULT_TASKS); do \
	   status=$(LANDING_FAULT_TREE)/build/prove/$$task/status; \
	   if grep -qE '^(FAIL|UNKNOWN)' $$status 2>/dev/null; then \
	     echo "PASS prove-landing-fault: $$task $$(cat $$status)"; exit 0; \
	   fi; \
	 done; \
	 echo "FAIL prove-landing-fault: no task failed on a property"; exit 1

# A planted fault must make the last drain phase fail: a row read out poisoned keeps its
# reader credit.
prove-landing-drain-fault:
	$(PROVE_DIR)/plant_fault.sh $(PROVE_ABS)/fault/landing-drain landing quiet4 rtl/msm_landing_read.sv \
	  'assign o_reader_credit = o_rb_valid && i_rb_ready && o_rb.beat_last;' \
	  'assign o_reader_credit = o_rb_valid && i_rb_ready && o_rb.beat_last && !o_rb.err.row_resp;'
