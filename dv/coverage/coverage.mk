# Line and branch coverage of rtl/ over the top-level and unit testbenches.
# Every testbench is rebuilt instrumented under $(COV_BUILD), every run writes
# its own counts, and the merged counts are checked against the exclusions.

COV_DIR      := dv/coverage
COV_BUILD    ?= $(BUILD)/cov
COV_JOBS     ?= 3
COV_MIN      ?= 90
COV_RANDOM_SEEDS ?= 2 3 4
COV_VFLAGS   := --coverage-line --coverage-user

# The top model is built at the reduced size, with the testbench told the
# same sizes, and its C++ split into small files and functions (as every top
# build is) compiles side by side with light optimization. The instrumented
# full-size model takes too long to compile for a CI run.
COV_OPT      := -CFLAGS -O1 -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"
COV_TB_SIZE  := $(DV_REDUCED_PARAMS) -CFLAGS "$(DV_REDUCED_DEFINES)"
COV_TB_FLAGS := $(subst -j $(DV_JOBS),-j $(COV_JOBS),$(DV_VERILATOR_FLAGS))

COV_TB       := $(COV_BUILD)/tb/obj/tb
COV_LANDING  := $(foreach size,$(LANDING_SIZES),$(COV_BUILD)/landing/$(size)/Vtb_landing)
COV_ONCHIP   := $(COV_BUILD)/onchip/nb4/Vtb_onchip $(COV_BUILD)/onchip/nb2/Vtb_onchip
COV_SCHED    := $(COV_BUILD)/sched/16384/Vtb_sched $(COV_BUILD)/sched/65536/Vtb_sched
COV_RDE      := $(COV_BUILD)/rde/Vtb_rde
COV_REGS     := $(COV_BUILD)/regs/Vtb_regs
COV_FPU      := $(COV_BUILD)/fpu/obj/Vfpu_tb_top
COV_FPU_VEC  := $(COV_BUILD)/fpu/vectors_s$(FPU_SEED)_r$(FPU_RANDOM).txt
COV_STATUS   := $(COV_BUILD)/status/Vtb_status
COV_FE       := $(COV_BUILD)/fe/Vtb_fe
COV_REDUCER  := $(COV_BUILD)/reducer/Vtb_reducer
COV_OPTIM    := $(COV_BUILD)/optim/Vtb_optim_top
COV_FPU_OPT  := $(COV_BUILD)/fpu/opt_obj/Vopt_tb_top

# the optimizer's step vectors, fewer than fpu-opt-test draws, since their
# edge cases lead every file and the random ones only repeat the same paths
COV_OPT_RANDOM  ?= 100000
COV_OPT_STEPS   ?= 20000
COV_OPT_VECTORS := $(call FPU_OPT_FILE,sqrt,$(COV_OPT_RANDOM)) $(call FPU_OPT_FILE,div,$(COV_OPT_RANDOM)) \
                   $(call FPU_OPT_FILE,pack,$(COV_OPT_RANDOM)) $(call FPU_OPT_FILE,step,$(COV_OPT_STEPS))
COV_OPT_ARGS     = --sqrt $(word 1,$(COV_OPT_VECTORS)) --div $(word 2,$(COV_OPT_VECTORS)) \
                   --pack $(word 3,$(COV_OPT_VECTORS)) --step $(word 4,$(COV_OPT_VECTORS))

COV_BINS     := $(COV_TB) $(COV_LANDING) $(COV_ONCHIP) $(COV_SCHED) $(COV_RDE) $(COV_REGS) $(COV_FPU) $(COV_FPU_VEC) \
                $(COV_STATUS) $(COV_FE) $(COV_REDUCER) $(COV_OPTIM) $(COV_FPU_OPT) $(COV_OPT_VECTORS)

.PHONY: coverage cov-build cov-build-units cov-run cov-report

coverage:
	@start=$$(date +%s); \
	 $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -j $(COV_JOBS) cov-build-units && \
	 $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) cov-build && \
	 $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) cov-run && \
	 $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) cov-report; \
	 status=$$?; echo "coverage: $$(( $$(date +%s) - start )) s"; exit $$status

# the unit testbenches build side by side, the top model alone with its own jobs
cov-build-units: $(filter-out $(COV_TB),$(COV_BINS))

cov-build: $(COV_BINS)

$(COV_TB): $(DV_MODEL_SRC) $(DV_TB_SRC) $(DV_HEADERS) \
	$(filter %.sv %.v,$(shell cat rtl/msm_top.f rtl/macros/macros.f 2>/dev/null))
	@mkdir -p $(COV_BUILD)/tb
	verilator $(COV_TB_FLAGS) $(COV_VFLAGS) $(COV_OPT) $(COV_TB_SIZE) \
		-Mdir $(COV_BUILD)/tb/obj -o tb $(DV_RTL_FILES) $(abspath $(DV_TB_SRC) $(DV_MODEL_SRC)) \
		> $(COV_BUILD)/tb/verilate.log 2>&1 || { tail -40 $(COV_BUILD)/tb/verilate.log; exit 1; }

$(COV_BUILD)/landing/%/Vtb_landing: $(LANDING_RTL) $(LANDING_DIR)/tb_landing.sv
	@mkdir -p $(COV_BUILD)/landing
	verilator $(LANDING_VFLAGS) $(COV_VFLAGS) -GLANDING_BYTES=$* --Mdir $(COV_BUILD)/landing/$* \
		--top-module tb_landing $(LANDING_RTL) $(LANDING_DIR)/tb_landing.sv \
		> $(COV_BUILD)/landing/$*.log 2>&1 || { tail -20 $(COV_BUILD)/landing/$*.log; exit 1; }

$(COV_BUILD)/onchip/nb%/Vtb_onchip: $(ONCHIP_RTL) $(ONCHIP_TB)
	@mkdir -p $(COV_BUILD)/onchip
	verilator $(ONCHIP_VFLAGS) $(COV_VFLAGS) -GNB=$* -Mdir $(COV_BUILD)/onchip/nb$* -o Vtb_onchip \
		$(ONCHIP_RTL) $(ONCHIP_TB) > $(COV_BUILD)/onchip/nb$*.log 2>&1 || { tail -20 $(COV_BUILD)/onchip/nb$*.log; exit 1; }

$(COV_BUILD)/sched/%/Vtb_sched: $(SCHED_RTL) $(SCHED_DIR)/tb_sched.sv
	@mkdir -p $(COV_BUILD)/sched
	verilator $(SCHED_VFLAGS) $(COV_VFLAGS) -GLANDING_BYTES=$* -Mdir $(COV_BUILD)/sched/$* -o Vtb_sched \
		$(SCHED_RTL) $(SCHED_DIR)/tb_sched.sv > $(COV_BUILD)/sched/$*.log 2>&1 || { tail -20 $(COV_BUILD)/sched/$*.log; exit 1; }

$(COV_RDE): $(RDE_RTL) $(RDE_DIR)/tb_rde.sv
	@mkdir -p $(COV_BUILD)/rde
	verilator $(RDE_VFLAGS) $(COV_VFLAGS) -Mdir $(COV_BUILD)/rde -o Vtb_rde $(RDE_RTL) $(RDE_DIR)/tb_rde.sv \
		> $(COV_BUILD)/rde/build.log 2>&1 || { tail -20 $(COV_BUILD)/rde/build.log; exit 1; }

$(COV_REGS): $(REGS_RTL) $(REGS_DIR)/tb_regs.sv
	@mkdir -p $(COV_BUILD)/regs
	verilator $(REGS_VFLAGS) $(COV_VFLAGS) -Mdir $(COV_BUILD)/regs -o Vtb_regs $(REGS_RTL) $(REGS_DIR)/tb_regs.sv \
		> $(COV_BUILD)/regs/build.log 2>&1 || { tail -20 $(COV_BUILD)/regs/build.log; exit 1; }

$(COV_STATUS): $(STATUS_RTL) $(REGS_DIR)/tb_status.sv
	@mkdir -p $(COV_BUILD)/status
	verilator $(STATUS_VFLAGS) $(COV_VFLAGS) -Mdir $(COV_BUILD)/status -o Vtb_status $(STATUS_RTL) $(REGS_DIR)/tb_status.sv \
		> $(COV_BUILD)/status/build.log 2>&1 || { tail -20 $(COV_BUILD)/status/build.log; exit 1; }

$(COV_FE): $(FE_RTL) $(FE_DIR)/tb_fe.sv
	@mkdir -p $(COV_BUILD)/fe
	verilator $(FE_VFLAGS) $(COV_VFLAGS) -Mdir $(COV_BUILD)/fe -o Vtb_fe $(FE_RTL) $(FE_DIR)/tb_fe.sv \
		> $(COV_BUILD)/fe/build.log 2>&1 || { tail -20 $(COV_BUILD)/fe/build.log; exit 1; }

$(COV_REDUCER): $(REDUCER_RTL) $(REDUCER_DIR)/tb_reducer.sv dv/tests/fpu/fp8_table.svh
	@mkdir -p $(COV_BUILD)/reducer
	verilator $(REDUCER_VFLAGS) $(COV_VFLAGS) -Mdir $(COV_BUILD)/reducer -o Vtb_reducer $(REDUCER_RTL) \
		$(REDUCER_DIR)/tb_reducer.sv > $(COV_BUILD)/reducer/build.log 2>&1 \
		|| { tail -20 $(COV_BUILD)/reducer/build.log; exit 1; }

$(COV_OPTIM): $(OPTIM_RTL) $(OPTIM_DIR)/tb_optim_top.sv $(OPTIM_DIR)/tb_optim_arb.sv $(OPTIM_DIR)/tb_optim.cpp
	@mkdir -p $(COV_BUILD)/optim
	verilator $(OPTIM_VFLAGS) $(COV_VFLAGS) -j 1 -Mdir $(COV_BUILD)/optim \
		$(OPTIM_RTL) $(OPTIM_DIR)/tb_optim_arb.sv $(OPTIM_DIR)/tb_optim_top.sv $(abspath $(OPTIM_DIR)/tb_optim.cpp) \
		> $(COV_BUILD)/optim/build.log 2>&1 || { tail -30 $(COV_BUILD)/optim/build.log; exit 1; }

$(COV_FPU_OPT): $(FPU_OPT_RTL) $(FPU_DIR)/opt_tb.cpp
	@mkdir -p $(COV_BUILD)/fpu
	verilator --cc --exe --build -j 1 --assert --x-assign unique --x-initial unique $(COV_VFLAGS) \
		--top-module opt_tb_top -Mdir $(COV_BUILD)/fpu/opt_obj \
		$(FPU_OPT_RTL) $(abspath $(FPU_DIR)/opt_tb.cpp) > $(COV_BUILD)/fpu/opt_build.log 2>&1 \
		|| { tail -40 $(COV_BUILD)/fpu/opt_build.log; exit 1; }

$(COV_FPU): $(FPU_RTL) $(FPU_DIR)/fpu_tb.cpp
	@mkdir -p $(COV_BUILD)/fpu
	verilator --cc --exe --build -j 1 --assert --x-assign unique --x-initial unique $(COV_VFLAGS) \
		--top-module fpu_tb_top -Mdir $(COV_BUILD)/fpu/obj \
		$(FPU_RTL) $(abspath $(FPU_DIR)/fpu_tb.cpp) > $(COV_BUILD)/fpu/build.log 2>&1 \
		|| { tail -40 $(COV_BUILD)/fpu/build.log; exit 1; }

$(COV_FPU_VEC): dv/py/fp_vectors.py
	@mkdir -p $(COV_BUILD)/fpu
	$(PYTHON) dv/py/fp_vectors.py --seed $(FPU_SEED) --random $(FPU_RANDOM) -o $@

# one line per run: a name for its log and counts, then the command; every
# top-level test but the performance runs on the seed of dv-test, and the
# random tests on a few of its further seeds
$(COV_BUILD)/runs.txt: $(COV_BINS) $(REDUCER_FP8)
	@{ for test in $$($(COV_TB) --list | grep -v '^perf_'); do \
	     echo "tb.$$test.$(DV_SEED) $(COV_TB) +test=$$test +seed=$(DV_SEED) +verilator+rand+reset+2"; done; \
	   for test in $$($(COV_TB) --list | grep '^random_'); do for seed in $(COV_RANDOM_SEEDS); do \
	     echo "tb.$$test.$$seed $(COV_TB) +test=$$test +seed=$$seed +verilator+rand+reset+2"; done; done; \
	   for size in $(LANDING_SIZES); do for seed in $(LANDING_SEEDS); do \
	     echo "landing.$$size.$$seed $(COV_BUILD)/landing/$$size/Vtb_landing +seed=$$seed +verilator+seed+$$seed +verilator+rand+reset+2"; \
	   done; done; \
	   for nb in 4 2; do \
	     echo "onchip.nb$$nb.$(ONCHIP_SEED) $(COV_BUILD)/onchip/nb$$nb/Vtb_onchip $(ONCHIP_RUN)"; done; \
	   for size in 16384 65536; do for seed in $(SCHED_SEEDS); do \
	     echo "sched.$$size.$$seed $(COV_BUILD)/sched/$$size/Vtb_sched +seed=$$seed +verilator+seed+$$seed +verilator+rand+reset+2"; \
	   done; done; \
	   for seed in $(RDE_SEEDS); do \
	     echo "rde.$$seed $(COV_RDE) +seed=$$seed +verilator+seed+$$seed +verilator+rand+reset+2"; done; \
	   for seed in $(REGS_SEEDS); do \
	     echo "regs.$$seed $(COV_REGS) +seed=$$seed +verilator+seed+$$seed +verilator+rand+reset+2"; \
	     echo "status.$$seed $(COV_STATUS) +seed=$$seed +verilator+seed+$$seed +verilator+rand+reset+2"; done; \
	   for seed in $(FE_SEEDS); do \
	     echo "fe.$$seed $(COV_FE) +seed=$$seed +verilator+seed+$$seed +verilator+rand+reset+2"; done; \
	   echo "fe.perf.7 $(COV_FE) +perf +seed=7 +verilator+seed+7 +verilator+rand+reset+2"; \
	   echo "fe.perf_one_ref.8 $(COV_FE) +perf +kmax=1 +slotlat=150 +seed=8 +verilator+seed+8 +verilator+rand+reset+2"; \
	   for seed in $(REDUCER_SEEDS); do \
	     echo "reducer.$$seed $(COV_REDUCER) +seed=$$seed +fp8_table=$(REDUCER_FP8) +verilator+seed+$$seed +verilator+rand+reset+2"; done; \
	   for seed in $(OPTIM_SEEDS); do \
	     echo "optim.$$seed $(COV_OPTIM) +seed=$$seed +verilator+seed+$$seed +verilator+rand+reset+2"; done; \
	   echo "fpu.plain.$(FPU_SEED) $(COV_FPU) $(COV_FPU_VEC) +verilator+rand+reset+2 +verilator+seed+$(FPU_SEED)"; \
	   echo "fpu.stall.$(FPU_SEED) $(COV_FPU) $(COV_FPU_VEC) --stall --seed $(FPU_SEED) +verilator+rand+reset+2 +verilator+seed+$(FPU_SEED)"; \
	   echo "fpu_opt.plain.$(FPU_SEED) $(COV_FPU_OPT) $(COV_OPT_ARGS) +verilator+rand+reset+2 +verilator+seed+$(FPU_SEED)"; \
	   echo "fpu_opt.stall.$(FPU_SEED) $(COV_FPU_OPT) $(COV_OPT_ARGS) --stall --seed $(FPU_SEED) +verilator+rand+reset+2 +verilator+seed+$(FPU_SEED)"; \
	 } > $@

# a run that fails its own checks still counts, because dv-test and the unit
# targets judge the tests; a run that leaves no counts fails here
cov-run: $(COV_BUILD)/runs.txt
	@mkdir -p $(COV_BUILD)/dat $(COV_BUILD)/logs
	@rm -f $(COV_BUILD)/dat/*.dat $(COV_BUILD)/logs/*.log
	@xargs -P $(COV_JOBS) -L 1 sh -c 'name=$$0; "$$@" +verilator+coverage+file+$(COV_BUILD)/dat/$$name.dat \
	   > $(COV_BUILD)/logs/$$name.log 2>&1; echo "$$name exit $$?"' < $< > $(COV_BUILD)/runs.log
	@missing=0; while read -r name rest; do \
	   [ -s $(COV_BUILD)/dat/$$name.dat ] || { echo "no coverage counts: $$name"; missing=1; }; \
	 done < $<; \
	 echo "$$(wc -l < $<) runs, $$(grep -vc ' exit 0$$' $(COV_BUILD)/runs.log) with a nonzero exit"; \
	 exit $$missing

cov-report:
	@verilator_coverage --write $(COV_BUILD)/merged.dat $(COV_BUILD)/dat/*.dat
	@verilator_coverage --write-info $(COV_BUILD)/merged.info $(COV_BUILD)/merged.dat
	@rm -rf $(COV_BUILD)/annotate
	@verilator_coverage --annotate $(COV_BUILD)/annotate --annotate-all $(COV_BUILD)/merged.dat > /dev/null
	$(PYTHON) $(COV_DIR)/cov_report.py --dat $(COV_BUILD)/merged.dat \
		--exclusions $(COV_DIR)/exclusions.txt --min $(COV_MIN) --uncovered $(COV_BUILD)/uncovered.txt
