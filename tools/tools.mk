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

# synthesis at the ASAP7 slow corner: the whole top at full size, or one unit
# from its file list in syn/units (else from the top's list)

SYNTH_DIR     := $(BUILD)/synth
SYNTH_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_THREADS ?= $(JOBS)
UNIT          ?=
UNIT_F        = $(firstword $(wildcard syn/units/$(UNIT).f) $(RTL_F))
SYNTH_PARAMS  := NUM_BANKS=16 LANDING_BYTES=65536

# the flow refuses inferred memories over 4,096 bits, so synthesis does too
export SYNTH_MEMORY_BITS ?= 4096

.PHONY: synth synth-unit

synth:
	mkdir -p $(SYNTH_DIR)/$(TOP)
	set -o pipefail; $(GATESYN) tools/synth.tcl $(TOP) $(SYNTH_DIR)/$(TOP) syn/msm_top.sdc \
	  $(RTL_F) $(SYNTH_LIB_DIR) $(SYNTH_THREADS) $(SYNTH_PARAMS) 2>&1 | tee $(SYNTH_DIR)/$(TOP)/synth.log
	grep -h 'FLOW-04[0-6]' $(SYNTH_DIR)/$(TOP)/synth.log >> $(SYNTH_DIR)/$(TOP)/summary.rpt || true

synth-unit:
	test -n "$(UNIT)" || { echo "make synth-unit UNIT=<module>"; exit 1; }
	mkdir -p $(SYNTH_DIR)/$(UNIT)
	set -o pipefail; $(GATESYN) tools/synth.tcl $(UNIT) $(SYNTH_DIR)/$(UNIT) syn/msm_unit.sdc \
	  $(UNIT_F) $(SYNTH_LIB_DIR) $(SYNTH_THREADS) 2>&1 | tee $(SYNTH_DIR)/$(UNIT)/synth.log
	grep -h 'FLOW-04[0-6]' $(SYNTH_DIR)/$(UNIT)/synth.log >> $(SYNTH_DIR)/$(UNIT)/summary.rpt || true

# the top-level testbench in poppy, which runs the assertions in four-state
# simulation; the same C++ harness and model as the Verilator build
POPPY_DIR   := $(BUILD)/poppy
POPPY_TB    := $(POPPY_DIR)/obj/tb
POPPY_TESTS ?= registers bf16_26_tables random_mix duplicate_rows row_errors reset_mid_traffic memory_mode \
			   ecc_uncorrectable ecc_mixed_line

.PHONY: test-sim test-sim-all test-sim-kill

$(POPPY_TB): $(DV_MODEL_SRC) $(DV_TB_SRC) $(DV_HEADERS) $(shell cat $(RTL_F) $(MACROS_F) 2>/dev/null)
	mkdir -p $(POPPY_DIR)
	$(POPPY) verilate $(DV_VERILATOR_FLAGS) -Mdir $(POPPY_DIR)/obj -o tb $(DV_RTL_FILES) \
	  $(abspath $(DV_TB_SRC) $(DV_MODEL_SRC)) > $(POPPY_DIR)/build.log 2>&1 || \
	  { tail -40 $(POPPY_DIR)/build.log; exit 1; }

test-sim: $(POPPY_TB)
	mkdir -p $(POPPY_DIR)/logs
	rm -f $(POPPY_DIR)/logs/*.log
	echo $(POPPY_TESTS) | tr ' ' '\n' | xargs -P $(DV_JOBS) -I{} sh -c \
	  '$(POPPY_TB) +test={} +seed=$(DV_SEED) +verilator+rand+reset+2 > $(POPPY_DIR)/logs/{}.log 2>&1; \
	   grep -h -E "^(PASS|FAIL) " $(POPPY_DIR)/logs/{}.log'
	$(DV_DIR)/tb/summary.sh $(POPPY_DIR)/logs $(DV_DIR)/tests/known_failures.txt

# every top-level test but the performance runs, on seed 1: the build takes
# seconds, so the top-level mutants run against this target
test-sim-all: $(POPPY_TB)
	mkdir -p $(POPPY_DIR)/all
	rm -f $(POPPY_DIR)/all/*.log
	$(POPPY_TB) --list | grep -v '^perf_' | xargs -P $(DV_JOBS) -I{} sh -c \
	  '$(POPPY_TB) +test={} +seed=1 +verilator+rand+reset+2 > $(POPPY_DIR)/all/{}.log 2>&1; \
	   grep -h -E "^(PASS|FAIL) " $(POPPY_DIR)/all/{}.log'
	$(DV_DIR)/tb/summary.sh $(POPPY_DIR)/all $(DV_DIR)/tests/known_failures.txt

# the same tests one after another, SIM_FIRST first and the performance runs
# last, stopping at the first failure not listed as known: the mutant runner's
# check, where one failing test is a kill and the rest need not run
SIM_FIRST ?=

test-sim-kill: $(POPPY_TB)
	mkdir -p $(POPPY_DIR)/kill
	rm -f $(POPPY_DIR)/kill/*.log
	for test in $(SIM_FIRST) $$($(POPPY_TB) --list | grep -v '^perf_' | grep -vx '$(SIM_FIRST)') \
	            $$($(POPPY_TB) --list | grep '^perf_' | grep -vx '$(SIM_FIRST)'); do \
	  $(POPPY_TB) +test=$$test +seed=1 +verilator+rand+reset+2 > $(POPPY_DIR)/kill/$$test.log 2>&1; \
	  $(DV_DIR)/tb/summary.sh $(POPPY_DIR)/kill $(DV_DIR)/tests/known_failures.txt > $(POPPY_DIR)/kill/summary.txt || \
	    { cat $(POPPY_DIR)/kill/summary.txt; echo "first failing test: $$test"; exit 1; }; \
	done; cat $(POPPY_DIR)/kill/summary.txt
