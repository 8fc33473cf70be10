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

# the same tests in turn, DV_JOBS at a time, SIM_FIRST first and the
# performance runs last, stopping after the first group with a failure not
# listed as known: the mutant runner's check, where one failing test is a
# kill and the rest need not run
SIM_FIRST ?=

test-sim-kill: $(POPPY_TB)
	mkdir -p $(POPPY_DIR)/kill
	rm -f $(POPPY_DIR)/kill/*.log
	set -- $(SIM_FIRST) $$($(POPPY_TB) --list | grep -v '^perf_' | grep -vx '$(SIM_FIRST)') \
	       $$($(POPPY_TB) --list | grep '^perf_' | grep -vx '$(SIM_FIRST)'); \
	while [ $$# -gt 0 ]; do \
	  group=; count=0; \
	  while [ $$# -gt 0 ] && [ $$count -lt $(DV_JOBS) ]; do group="$$group $$1"; count=$$((count + 1)); shift; done; \
	  printf '%s\n' $$group | xargs -P $(DV_JOBS) -I{} sh -c \
	    '$(POPPY_TB) +test={} +seed=1 +verilator+rand+reset+2 > $(POPPY_DIR)/kill/{}.log 2>&1; true'; \
	  if ! $(DV_DIR)/tb/summary.sh $(POPPY_DIR)/kill $(DV_DIR)/tests/known_failures.txt > $(POPPY_DIR)/kill/summary.txt; then \
	    cat $(POPPY_DIR)/kill/summary.txt; \
	    for test in $$group; do \
	      if grep -qx -e "unexpected failure: $$test" -e "no result: $$test" $(POPPY_DIR)/kill/summary.txt; then \
	        echo "first failing test: $$test"; break; fi; \
	    done; exit 1; fi; \
	done; cat $(POPPY_DIR)/kill/summary.txt

# Layout at the reduced size (2 tier banks, 16 KB landing buffer), unit by
# unit: each unit that msm_top instantiates is synthesized alone with the
# stages kept, laid out by OpenROAD-flow-scripts running laypnr from
# syn/pnr/unit.mk and syn/msm_unit.sdc, and its routed netlist checked by
# eqcheck against its RTL through the synthesized one. The whole reduced
# netlist is simulated at gate level. The block laid out whole is pnr-block.

PNR_DIR        := $(BUILD)/pnr
PNR_UNIT_ROOT  := $(PNR_DIR)/units
PNR_UNITS      := msm_reducer msm_optim msm_merger msm_frontend msm_landing msm_onchip msm_placement msm_rde \
                  msm_sched msm_output msm_status msm_regs
PNR_PARAMS     := NUM_BANKS=2 LANDING_BYTES=16384
PNR_JOBS       ?= 3
PNR_UNIT_CORES ?= 2
PNR_RTL        := $(filter %.sv %.v,$(shell cat $(RTL_F) 2>/dev/null))

# each unit's parameters at the reduced size, as msm_top derives them
pnr_params_msm_frontend := TIER_LINES=4096
pnr_params_msm_onchip   := NUM_BANKS=2
pnr_params_msm_landing  := LANDING_BYTES=16384
pnr_params_msm_rde      := LANDING_BYTES=16384
pnr_params_msm_sched    := LANDING_BYTES=16384
pnr_params_msm_regs     := LANDING_BYTES=16384

# modules kept whole, each checked alone, because the reducer and the
# optimizer flat would have no answer within the equivalence budget
pnr_keep_msm_reducer := msm_fp32_add msm_fp32_mul msm_fp_unpack
pnr_keep_msm_optim   := msm_fp32_add msm_fp32_mul msm_fp32_sqrt msm_fp32_div

# cell libraries of the slow corner, then the macros, whose file sets no unit
PNR_LIB_DIR    := $(FLOW_HOME)/platforms/asap7/lib/NLDM
PNR_CELL_LIBS  := $(addprefix $(PNR_LIB_DIR)/,asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)
PNR_MACRO_LIBS := $(addprefix $(PNR_LIB_DIR)/,fakeram7_2048x39.lib fakeram7_256x256.lib fakeram7_64x256.lib \
  fakeregfile_128x64.lib fakeregfile_64x64.lib fakeregfile_32x46.lib)
PNR_CELL_MODELS := $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v)
PNR_EQ_LIBS    := $(PNR_CELL_LIBS) $(PNR_MACRO_LIBS)
PNR_EQ_WALL    ?= 3600
PNR_EQ_RSS     ?= 4
PNR_EQ_THREADS ?= 1
PNR_SIM_SEED   ?= 1

# directed tests on the whole netlist, each of which must pass; the planted
# datapath faults run against the first
PNR_SIM_TEST          ?= bf16_single_table
PNR_SIM_BACKWARD_TEST ?= backward_adagrad_wide
PNR_SIM_FP8_TEST      ?= fp8_mixed_formats
PNR_SIM_TESTS          = $(PNR_SIM_TEST) $(PNR_SIM_BACKWARD_TEST) $(PNR_SIM_FP8_TEST)

.PHONY: pnr pnr-units pnr-report pnr-times pnr-synth pnr-gatesim pnr-gatesim-reset pnr-gatesim-test \
  pnr-gatesim-fault $(addprefix pnr-unit-,$(PNR_UNITS)) $(addprefix pnr-eqcheck-,$(PNR_UNITS))

# job file pieces shared by the equivalence checks
comma := ,
PNR_EQ_LIB_LIST = [$(subst ' ','$(comma) ',$(foreach lib,$(PNR_EQ_LIBS),'$(lib)'))]
PNR_EQ_BUDGETS = echo "report_json: 'report.json'"; echo "log_file: 'eqcheck.log'"; \
  echo "threads: $(PNR_EQ_THREADS)"; echo "budget_wall_s: $(PNR_EQ_WALL)"; echo "budget_rss_gb: $(PNR_EQ_RSS)"

pnr_eq_need = { test -e $(1) || { echo "FAIL equivalence: $(1) is missing"; exit 1; }; }

# the RTL of top $(2) from file list $(3) with reference options $(4) against
# the netlist $(5), in folder $(1), with the synthesis stages $(6) as hints
# where given (blanks count as none); a top without a clock port has no clock
# in its job
define eq_rtl_run
rm -rf $(1)
mkdir -p $(1)/in
$(call pnr_eq_need,$(5))$(if $(strip $(6)), && $(call pnr_eq_need,$(strip $(6))))
set -o pipefail; $(GATESYN) ref --top $(2) $(addprefix --lib ,$(PNR_EQ_LIBS)) --ignore-assertions \
  --findings $(1)/in/findings.txt -o $(1)/in/ref.v $(4) -f $(3) 2>&1 | tee $(1)/ref.log
cp $(5) $(1)/in/net.v
$(if $(strip $(6)),cp -r $(strip $(6)) $(1)/in/stages)
{ echo "input_paths:"; \
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
  echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
  echo "verilog_design1_top: '$(2)'"; \
  echo "verilog_design2_top: '$(2)'"; \
  echo "liberty_files: $(PNR_EQ_LIB_LIST)"; \
  echo "mode: replace"; \
  echo "golden_x: dont_care"; \
  echo "coarse_cells: true"; \
  if grep -qw 'input i_clk' $(1)/in/net.v; then echo "clock: ['i_clk']"; fi; \
  $(if $(strip $(6)),echo "hints: ['in/stages']";) \
  $(PNR_EQ_BUDGETS); } > $(1)/job.yaml
$(call pnr_eq_run,$(1),synthesized netlist,RTL)
endef

# the synthesized netlist $(2) of top $(3) against the routed netlist $(4),
# registers and macros paired by name, in folder $(1)
define eq_layout_run
rm -rf $(1)
mkdir -p $(1)/in
$(call pnr_eq_need,$(2)) && $(call pnr_eq_need,$(4))
cp $(2) $(1)/in/synth.v
cp $(4) $(1)/in/routed.v
{ echo "input_paths: ['in/synth.v', 'in/routed.v']"; \
  echo "verilog_design1_top: '$(3)'"; \
  echo "verilog_design2_top: '$(3)'"; \
  echo "liberty_files: $(PNR_EQ_LIB_LIST)"; \
  echo "registers: paired"; \
  echo "clock: ['i_clk']"; \
  $(PNR_EQ_BUDGETS); } > $(1)/job.yaml
$(call pnr_eq_run,$(1),routed netlist,synthesized netlist)
endef

# eqcheck exits 0 only for a proof, 1 for a difference and 2 with no answer
# within the budget; any other code means that it did not run. The verdict,
# run time and peak memory go to result.txt beside the job.
define pnr_eq_run
cd $(1) && set -o pipefail && $(EQCHECK) --config job.yaml > run.log 2>&1; \
  status=$$?; case $$status in \
    0) verdict="PASS equivalence: $(2) equals the $(3)";; \
    1) verdict="FAIL equivalence: $(2) differs from the $(3)";; \
    2) verdict="FAIL equivalence: $(2) against the $(3), no answer (inconclusive, or out of budget), see $(1)/run.log";; \
    *) verdict="FAIL equivalence: $(2) against the $(3), the check did not run (exit $$status)";; \
  esac; \
  { echo "$$verdict"; sed -n 's/.*"wall_s":\([0-9.]*\),"cpu_s":[0-9.]*,"peak_rss_mb":\([0-9]*\).*/wall time \1 s, peak memory \2 MB/p' report.json; } \
    | tee result.txt; exit $$status
endef

# the modules of netlist $(1) whose names are in $(2) (keep) or not (drop)
eq_modules = awk -v names=" $(2) " -v mode=$(3) '/^module /{name = $$2; sub(/\(.*/, "", name); \
  inside = index(names, " " name " ") > 0; take = (mode == "keep") ? inside : !inside} \
  take || /^\/\*/ {print} /^endmodule/{take = 0}' $(1)

# every step of every unit runs, side by side, and any one that fails or
# cannot run fails the target once the gate-level runs have had their turn
pnr:
	status=0; \
	$(MAKE) --no-print-directory -k -j$(PNR_JOBS) pnr-units || status=1; \
	$(MAKE) --no-print-directory pnr-report || status=1; \
	$(MAKE) --no-print-directory -k pnr-gatesim pnr-gatesim-fault || status=1; \
	$(MAKE) --no-print-directory pnr-times; exit $$status

pnr-units: $(addprefix pnr-unit-,$(PNR_UNITS))

# one unit: synthesis, layout to the final stage, then the two checks that
# chain its routed netlist to its RTL
define pnr_unit_rules
PNR_UNIT_DIR_$(1)   := $(PNR_UNIT_ROOT)/$(1)
PNR_UNIT_NET_$(1)   := $(PNR_UNIT_ROOT)/$(1)/synth/$(1).v
PNR_UNIT_FLOW_$(1)  := $(PNR_UNIT_ROOT)/$(1)/flow
PNR_UNIT_FINAL_$(1) := $(PNR_UNIT_ROOT)/$(1)/flow/results/asap7/$(1)/base/6_final.v

# A netlist that comes out the same as before keeps its time, so that a
# change to a file the unit reads but does not build from (a RAM wrapper
# branch it never takes, say) does not start its layout afresh.
$$(PNR_UNIT_NET_$(1)): $$(PNR_UNIT_DIR_$(1))/synth.stamp ;

$$(PNR_UNIT_DIR_$(1))/synth.stamp: $(filter %.sv %.v,$(shell cat syn/units/$(1).f 2>/dev/null)) syn/units/$(1).f \
    syn/msm_unit.sdc tools/synth.tcl
	mkdir -p $$(PNR_UNIT_DIR_$(1))
	rm -f $$(PNR_UNIT_DIR_$(1))/previous.v
	if [ -e $$(PNR_UNIT_NET_$(1)) ]; then cp -p $$(PNR_UNIT_NET_$(1)) $$(PNR_UNIT_DIR_$(1))/previous.v; fi
	rm -rf $$(PNR_UNIT_DIR_$(1))/synth
	mkdir -p $$(PNR_UNIT_DIR_$(1))/synth
	set -o pipefail; SYNTH_STAGES=$$(abspath $$(PNR_UNIT_DIR_$(1)))/synth/stages SYNTH_KEEP="$(pnr_keep_$(1))" \
	  /usr/bin/time -f 'Elapsed time: %E' $(GATESYN) tools/synth.tcl $(1) $$(PNR_UNIT_DIR_$(1))/synth \
	  syn/msm_unit.sdc syn/units/$(1).f $(SYNTH_LIB_DIR) $(PNR_UNIT_CORES) $(pnr_params_$(1)) \
	  > $$(PNR_UNIT_DIR_$(1))/synth/synth.log 2>&1
	if cmp -s $$(PNR_UNIT_DIR_$(1))/previous.v $$(PNR_UNIT_NET_$(1)); then \
	  touch -r $$(PNR_UNIT_DIR_$(1))/previous.v $$(PNR_UNIT_NET_$(1)); fi
	rm -f $$(PNR_UNIT_DIR_$(1))/previous.v
	touch $$@

# A new netlist starts the layout afresh. Later calls pass the copied netlist
# with -o, or the flow would redo every stage; the flow's make names its
# targets relative to its own folder, so -o must too.
$$(PNR_UNIT_FINAL_$(1)): $$(PNR_UNIT_NET_$(1)) syn/pnr/config.mk syn/pnr/unit.mk $(wildcard syn/pnr/$(1).mk) \
    | $(PNR_PORTS_DIR)/stamp
	if [ ! -e $$(PNR_UNIT_FLOW_$(1))/results/asap7/$(1)/base/1_2_yosys.v ] || \
	   [ -n "$$$$(find $$? -newer $$(PNR_UNIT_FLOW_$(1))/results/asap7/$(1)/base/1_2_yosys.v)" ]; then \
	  rm -rf $$(PNR_UNIT_FLOW_$(1)) && mkdir -p $$(PNR_UNIT_FLOW_$(1)) && \
	  $(call pnr_unit_flow,$(1)) do-yosys-canonicalize do-yosys > $$(PNR_UNIT_DIR_$(1))/flow.log 2>&1; fi
	$(call pnr_unit_flow,$(1)) -o results/asap7/$(1)/base/1_2_yosys.v -o results/asap7/$(1)/base/1_2_yosys.sdc \
	  finish >> $$(PNR_UNIT_DIR_$(1))/flow.log 2>&1 || { tail -20 $$(PNR_UNIT_DIR_$(1))/flow.log; exit 1; }

pnr-eqcheck-$(1): $$(PNR_UNIT_FINAL_$(1))
	status=0; \
	for module in $(pnr_keep_$(1)); do \
	  $(MAKE) --no-print-directory pnr-eqcheck-module PNR_EQ_UNIT=$(1) MODULE=$$$$module || status=1; done; \
	$(MAKE) --no-print-directory pnr-eqcheck-module PNR_EQ_UNIT=$(1) MODULE=$(1) || status=1; \
	$(MAKE) --no-print-directory pnr-eqcheck-routed PNR_EQ_UNIT=$(1) || status=1; \
	exit $$$$status

pnr-unit-$(1): pnr-eqcheck-$(1)
endef

# The flow's make runs on its own, one stage after another: under the
# jobserver of a parallel call it looks for a stage's side products (the
# .sdc files) before the stage has written them.
pnr_unit_flow = MAKEFLAGS= make --no-print-directory -C $(PNR_UNIT_ROOT)/$(1)/flow -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath syn/pnr/unit.mk) PNR_UNIT=$(1) OPENROAD_EXE=$(LAYPNR) NUM_CORES=$(PNR_UNIT_CORES) \
  SYNTH_NETLIST_FILES=$(abspath $(PNR_UNIT_ROOT)/$(1)/synth/$(1).v) \
  BLOCK_PORTS_FILE=$(abspath $(PNR_PORTS_DIR))/$(1).txt

# each unit's pins on the block's ports, for the final timing's report of the
# block's port paths; a new list does not start a layout afresh
PNR_PORTS_DIR := $(PNR_DIR)/block_ports

$(PNR_PORTS_DIR)/stamp: $(PNR_RTL) $(RTL_F) scripts/block_ports.py
	$(PYTHON) scripts/block_ports.py -f $(RTL_F) -f $(MACROS_F) $(addprefix --param ,$(PNR_PARAMS)) \
	  --units $(PNR_UNITS) --out $(PNR_PORTS_DIR)
	touch $@

$(foreach unit,$(PNR_UNITS),$(eval $(call pnr_unit_rules,$(unit))))

# The unit against its RTL with its kept modules as black boxes, or one kept
# module alone, from the unit's synthesized netlist. The stages serve as
# hints only where nothing is kept, because kept modules have no partner in them.
PNR_EQ_UNIT      ?=
PNR_EQ_NET        = $(PNR_UNIT_ROOT)/$(PNR_EQ_UNIT)/synth/$(PNR_EQ_UNIT).v
PNR_EQ_KEEP       = $(pnr_keep_$(PNR_EQ_UNIT))
PNR_EQ_IS_UNIT    = $(filter $(PNR_EQ_UNIT),$(MODULE))
PNR_EQ_CHECK_DIR  = $(PNR_UNIT_ROOT)/$(PNR_EQ_UNIT)/eqcheck/rtl$(if $(PNR_EQ_IS_UNIT),,-$(MODULE))
PNR_EQ_MODULE_NET = $(PNR_UNIT_ROOT)/$(PNR_EQ_UNIT)/synth/$(if $(PNR_EQ_IS_UNIT),unit_only.v,module_$(MODULE).v)

.PHONY: pnr-eqcheck-module pnr-eqcheck-routed

pnr-eqcheck-module:
	$(if $(PNR_EQ_IS_UNIT),$(call eq_modules,$(PNR_EQ_NET),$(PNR_EQ_KEEP),drop),$(call eq_modules,$(PNR_EQ_NET),$(MODULE),keep)) \
	  > $(PNR_EQ_MODULE_NET)
	$(call eq_rtl_run,$(PNR_EQ_CHECK_DIR),$(MODULE),syn/units/$(PNR_EQ_UNIT).f,$(if $(PNR_EQ_IS_UNIT),\
	  $(addprefix -G,$(pnr_params_$(PNR_EQ_UNIT))) $(addprefix --blackbox ,$(PNR_EQ_KEEP))),$(PNR_EQ_MODULE_NET),\
	  $(if $(PNR_EQ_IS_UNIT),$(if $(PNR_EQ_KEEP),,$(PNR_UNIT_ROOT)/$(PNR_EQ_UNIT)/synth/stages)))

# The layout only buffers, resizes and adds tie and clock-tree cells, so every
# register and macro pairs by name. The flow's copy of its input must be the
# synthesized netlist, or the two checks would not chain.
pnr-eqcheck-routed:
	cmp -s $(PNR_EQ_NET) $(PNR_UNIT_ROOT)/$(PNR_EQ_UNIT)/flow/results/asap7/$(PNR_EQ_UNIT)/base/1_2_yosys.v || \
	  { echo "FAIL equivalence: the layout of $(PNR_EQ_UNIT) did not start from $(PNR_EQ_NET)"; exit 1; }
	$(call eq_layout_run,$(PNR_UNIT_ROOT)/$(PNR_EQ_UNIT)/eqcheck/layout,$(PNR_EQ_NET),$(PNR_EQ_UNIT),\
	  $(PNR_UNIT_ROOT)/$(PNR_EQ_UNIT)/flow/results/asap7/$(PNR_EQ_UNIT)/base/6_final.v)

# every unit's figures in one table; a missing unit, report or verdict fails
pnr-report:
	$(PYTHON) scripts/pnr_report.py $(PNR_UNIT_ROOT) --units $(PNR_UNITS) \
	  $(foreach unit,$(PNR_UNITS),$(if $(pnr_keep_$(unit)),--keep $(unit)=$(subst $(space),$(comma),$(pnr_keep_$(unit)))))

space := $(subst ,, )

pnr-times:
	status=0; for unit in $(PNR_UNITS); do echo "$$unit"; \
	  $(PYTHON) scripts/pnr_report.py --times $(PNR_UNIT_ROOT)/$$unit/flow/logs/asap7/$$unit/base \
	    $(PNR_UNIT_ROOT)/$$unit/synth/synth.log || status=1; done; exit $$status

# the whole reduced block, synthesized for the gate-level runs
PNR_SYNTH_DIR := $(PNR_DIR)/block/synth
PNR_NETLIST   := $(PNR_SYNTH_DIR)/msm_top.v
PNR_SIM_DIR   := $(PNR_DIR)/gatesim

pnr-synth: $(PNR_NETLIST)

$(PNR_NETLIST): $(PNR_RTL) $(RTL_F) syn/msm_top.sdc tools/synth.tcl
	rm -rf $(PNR_SYNTH_DIR)
	mkdir -p $(PNR_SYNTH_DIR)
	set -o pipefail; /usr/bin/time -f 'Elapsed time: %E' $(GATESYN) tools/synth.tcl $(TOP) $(PNR_SYNTH_DIR) \
	  syn/msm_top.sdc $(RTL_F) $(SYNTH_LIB_DIR) $(SYNTH_THREADS) $(PNR_PARAMS) > $(PNR_SYNTH_DIR)/synth.log 2>&1

# gate-level runs of the whole synthesized netlist with the kit's cell models
# and the project's macro models: four-state from unknown values through
# reset, once for each reset length, then the directed tests in the two-state
# harness from random values. The lengths are the testbench's default and the
# specification's minimum of one cycle.
PNR_RESET_CYCLES ?= 8 1

pnr_gate_reset = $(POPPY) sim -nospecify --timescale 1ns/1ps rtl/msm_pkg.sv $(1) $(PNR_CELL_MODELS) \
  $(shell cat $(MACROS_F)) dv/gate/tb_gate_reset.sv --top tb_gate_reset +reset_cycles=$(2) > $(3) 2>&1

pnr-gatesim: pnr-gatesim-reset pnr-gatesim-test

pnr-gatesim-reset: $(PNR_NETLIST)
	mkdir -p $(PNR_SIM_DIR)
	status=0; for cycles in $(PNR_RESET_CYCLES); do \
	  log=$(PNR_SIM_DIR)/reset_$$cycles.log; \
	  $(call pnr_gate_reset,$(PNR_NETLIST),$$cycles,$$log); \
	  if ! grep '^PASS gate reset' $$log; then \
	    grep -h -m5 'ERROR\|^FAIL gate reset' $$log; echo "FAIL gate reset of $$cycles cycles, see $$log"; status=1; fi; \
	done; exit $$status

$(PNR_SIM_DIR)/obj/tb: $(PNR_NETLIST) $(DV_MODEL_SRC) $(DV_TB_SRC) $(DV_HEADERS)
	mkdir -p $(PNR_SIM_DIR)
	$(POPPY) verilate $(DV_VERILATOR_FLAGS) -CFLAGS "$(DV_REDUCED_DEFINES)" -Mdir $(PNR_SIM_DIR)/obj -o tb \
	  $(PNR_NETLIST) $(PNR_CELL_MODELS) $(shell cat $(MACROS_F)) $(abspath $(DV_TB_SRC) $(DV_MODEL_SRC)) \
	  > $(PNR_SIM_DIR)/build.log 2>&1 || { tail -40 $(PNR_SIM_DIR)/build.log; exit 1; }

# a crash or a run without its verdict fails as a failing test does
pnr-gatesim-test: $(PNR_SIM_DIR)/obj/tb
	status=0; for test in $(PNR_SIM_TESTS); do \
	  log=$(PNR_SIM_DIR)/$$test.log; \
	  $(PNR_SIM_DIR)/obj/tb +test=$$test +seed=$(PNR_SIM_SEED) +verilator+rand+reset+2 > $$log 2>&1; \
	  if ! grep "^PASS $$test " $$log; then \
	    grep -h -m5 'ERROR\|^FAIL' $$log; echo "FAIL $$test on the netlist, see $$log"; status=1; fi; \
	done; exit $$status

# planted faults: each copy of the netlist carries one fault from the list,
# and the run named for it must end with the testbench's own failing verdict
# (a build error, a crash or a missing verdict is no catch). The netlist
# builds of the harness take over 5 GB each, so they run one at a time.
PNR_FAULT_DIR  := $(PNR_DIR)/fault
PNR_FAULTS     := dv/gate/faults.txt
PNR_FAULT_LIST  = $(shell awk '!/^\#/ && $$2 == "$(1)" {print $$1}' $(PNR_FAULTS))

pnr-gatesim-fault: pnr-gatesim
	test -n "$(call PNR_FAULT_LIST,reset)" && test -n "$(call PNR_FAULT_LIST,test)" || \
	  { echo "FAIL planted faults: $(PNR_FAULTS) needs faults for both the reset run and the test"; exit 1; }
	rm -rf $(PNR_FAULT_DIR)
	$(PYTHON) scripts/netlist_fault.py --netlist $(PNR_NETLIST) --faults $(PNR_FAULTS) \
	  --models $(PNR_CELL_MODELS) $(shell cat $(MACROS_F)) --out $(PNR_FAULT_DIR)
	status=0; \
	for fault in $(call PNR_FAULT_LIST,reset); do \
	  caught=; \
	  for cycles in $(PNR_RESET_CYCLES); do \
	    log=$(PNR_FAULT_DIR)/$$fault.reset_$$cycles.log; \
	    $(call pnr_gate_reset,$(PNR_FAULT_DIR)/$$fault.v,$$cycles,$$log); \
	    if grep -q '^FAIL gate reset' $$log; then \
	      caught="$$caught; reset of $$cycles, $$(grep -m1 -o 'in reset.*\|after reset.*\|register 0x.*' $$log)"; fi; \
	  done; \
	  if [ -n "$$caught" ]; then echo "CAUGHT $$fault: FAIL gate reset$$caught"; \
	  else echo "MISSED $$fault: no reset run gave a failing verdict, see $(PNR_FAULT_DIR)/$$fault.reset_*.log"; status=1; fi; \
	done; \
	for fault in $(call PNR_FAULT_LIST,test); do \
	  if ! $(POPPY) verilate $(DV_VERILATOR_FLAGS) -CFLAGS "$(DV_REDUCED_DEFINES)" -Mdir $(PNR_FAULT_DIR)/$$fault.obj -o tb \
	      $(PNR_FAULT_DIR)/$$fault.v $(PNR_CELL_MODELS) $(shell cat $(MACROS_F)) $(abspath $(DV_TB_SRC) $(DV_MODEL_SRC)) \
	      > $(PNR_FAULT_DIR)/$$fault.build.log 2>&1; then \
	    echo "MISSED $$fault: the build failed, see $(PNR_FAULT_DIR)/$$fault.build.log"; status=1; continue; fi; \
	  $(PNR_FAULT_DIR)/$$fault.obj/tb +test=$(PNR_SIM_TEST) +seed=$(PNR_SIM_SEED) +verilator+rand+reset+2 \
	    > $(PNR_FAULT_DIR)/$$fault.log 2>&1; \
	  if grep -q '^FAIL $(PNR_SIM_TEST) ' $(PNR_FAULT_DIR)/$$fault.log && \
	     grep -q 'ERROR @[0-9]*: stream: .* word 0x[0-9a-f]*, expected 0x' $(PNR_FAULT_DIR)/$$fault.log; then \
	    echo "CAUGHT $$fault: $$(grep -m1 '^FAIL $(PNR_SIM_TEST) ' $(PNR_FAULT_DIR)/$$fault.log), vector data differs from the model"; \
	  else echo "MISSED $$fault: $(PNR_SIM_TEST) gave no data mismatch, see $(PNR_FAULT_DIR)/$$fault.log"; status=1; fi; \
	  rm -rf $(PNR_FAULT_DIR)/$$fault.obj; \
	done; \
	exit $$status
# the whole reduced block laid out in one piece to global route, outside
# make pnr: at 1.7 million cells its detailed route takes hours
PNR_BLOCK_FLOW_DIR := $(PNR_DIR)/block/flow
PNR_BLOCK_VARIANT  := asap7/msm_top_reduced/base
PNR_BLOCK_CORES    ?= 4

PNR_BLOCK_FLOW = $(MAKE) --no-print-directory -C $(PNR_BLOCK_FLOW_DIR) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath syn/pnr/block.mk) OPENROAD_EXE=$(LAYPNR) NUM_CORES=$(PNR_BLOCK_CORES) \
  SYNTH_NETLIST_FILES=$(abspath $(PNR_NETLIST))

.PHONY: pnr-block

pnr-block: $(PNR_NETLIST)
	if [ ! -e $(PNR_BLOCK_FLOW_DIR)/results/$(PNR_BLOCK_VARIANT)/1_2_yosys.v ] || \
	   [ $(PNR_NETLIST) -nt $(PNR_BLOCK_FLOW_DIR)/results/$(PNR_BLOCK_VARIANT)/1_2_yosys.v ]; then \
	  rm -rf $(PNR_BLOCK_FLOW_DIR) && mkdir -p $(PNR_BLOCK_FLOW_DIR) && \
	  $(PNR_BLOCK_FLOW) do-yosys-canonicalize do-yosys; fi
	$(PNR_BLOCK_FLOW) -o results/$(PNR_BLOCK_VARIANT)/1_2_yosys.v -o results/$(PNR_BLOCK_VARIANT)/1_2_yosys.sdc grt
	$(PYTHON) scripts/pnr_report.py --stage grt $(PNR_BLOCK_FLOW_DIR)/reports/$(PNR_BLOCK_VARIANT)

# one unit, synthesized on its own with the stages kept, against its RTL: the
# check that each unit would get once the layout's netlist keeps the units.
# Modules in UNIT_KEEP stay whole with their ports. The unit is then checked
# with them as black boxes, and each of them alone, from the same netlist.
UNIT_KEEP   ?=
EQ_UNIT_DIR  = $(BUILD)/eqcheck/$(UNIT)
EQ_UNIT_NET  = $(SYNTH_DIR)/$(UNIT)/$(UNIT).v

# the modules of netlist $(1) whose names are in $(2) (keep) or not (drop)
eq_modules = awk -v names=" $(2) " -v mode=$(3) '/^module /{name = $$2; sub(/\(.*/, "", name); \
  inside = index(names, " " name " ") > 0; take = (mode == "keep") ? inside : !inside} \
  take || /^\/\*/ {print} /^endmodule/{take = 0}' $(1)

.PHONY: eqcheck-unit eqcheck-module

eqcheck-unit:
	test -n "$(UNIT)" || { echo "make eqcheck-unit UNIT=<module> [UNIT_KEEP='<module> ..']"; exit 1; }
	rm -rf $(SYNTH_DIR)/$(UNIT) $(EQ_UNIT_DIR)
	SYNTH_STAGES=$(abspath $(SYNTH_DIR)/$(UNIT)/stages) SYNTH_KEEP="$(UNIT_KEEP)" \
	  $(MAKE) --no-print-directory synth-unit UNIT=$(UNIT)
	$(call eq_modules,$(EQ_UNIT_NET),$(UNIT_KEEP),drop) > $(SYNTH_DIR)/$(UNIT)/unit_only.v
	status=0; for module in $(UNIT_KEEP); do \
	  $(MAKE) --no-print-directory eqcheck-module MODULE=$$module || status=1; done; \
	$(MAKE) --no-print-directory eqcheck-module MODULE=$(UNIT) || status=1; \
	grep -H . $(EQ_UNIT_DIR)/*/result.txt; exit $$status

# one kept module, or the unit with them as black boxes, from that netlist
EQ_MODULE_IS_UNIT = $(filter $(UNIT),$(MODULE))
EQ_MODULE_NET     = $(SYNTH_DIR)/$(UNIT)/$(if $(EQ_MODULE_IS_UNIT),unit_only.v,module_$(MODULE).v)
EQ_MODULE_BOXES   = $(if $(EQ_MODULE_IS_UNIT),$(addprefix --blackbox ,$(UNIT_KEEP)))
EQ_MODULE_STAGES  = $(if $(EQ_MODULE_IS_UNIT),$(if $(UNIT_KEEP),,$(SYNTH_DIR)/$(UNIT)/stages))

eqcheck-module:
	$(if $(EQ_MODULE_IS_UNIT),,$(call eq_modules,$(EQ_UNIT_NET),$(MODULE),keep) > $(EQ_MODULE_NET))
	$(call eq_rtl_run,$(EQ_UNIT_DIR)/$(MODULE),$(MODULE),$(UNIT_F),$(EQ_MODULE_BOXES),$(EQ_MODULE_NET),$(EQ_MODULE_STAGES))

