# exchange unit testbench: groups of 2, 3 and 8 instances joined by a network model
XCHG_DIR    := dv/unit/xchg
XCHG_BUILD  ?= $(BUILD)/xchg
XCHG_JOBS   ?= 2
XCHG_RTL_F  := syn/units/msm_xchg.f
XCHG_RTL    := $(shell cat $(XCHG_RTL_F) $(MACROS_F))
XCHG_TB     := $(XCHG_DIR)/tb_xchg.sv $(XCHG_DIR)/tb_xchg_tests.svh
# The testbench's loops over instances and pairs stay loops: unrolled, with its
# tasks inlined into them, its C++ takes many minutes to compile.
XCHG_VFLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Irtl -I$(XCHG_DIR) \
               --x-assign unique --x-initial unique -O2 --unroll-count 1 --top-module tb_xchg

# test, instances and seed of each run
XCHG_RUNS   := random-2-1 random-2-2 random-3-1 random-3-2 random-3-3 random-8-1 random-8-2 eight-8-1 \
               credit-3-1 credit-3-2 credit_edge-2-1 mismatch-3-1 mismatch-3-2 stale-3-1 stale-3-2 newer-3-1 \
               timeout-3-1 timeout-3-2 lone_reset-3-1 lone_reset-3-2 group_reset-3-1 group_reset-3-2 rate-2-1

.PHONY: xchg-test $(addprefix xchg-,$(XCHG_RUNS))

$(XCHG_BUILD)/Vtb_xchg: $(XCHG_RTL) $(XCHG_RTL_F) $(XCHG_TB) $(XCHG_DIR)/xchg.mk
	mkdir -p $(XCHG_BUILD)
	verilator $(XCHG_VFLAGS) -j $(XCHG_JOBS) -Mdir $(XCHG_BUILD) -o Vtb_xchg -f $(XCHG_RTL_F) -f $(MACROS_F) \
	  $(XCHG_DIR)/tb_xchg.sv >$(XCHG_BUILD)/build.log 2>&1 || (tail -20 $(XCHG_BUILD)/build.log; exit 1)
	rm -f $(XCHG_BUILD)/*.gch

# every run checks its own scenario and stops on the first failed check or assertion
xchg-test: $(addprefix xchg-,$(XCHG_RUNS))

$(addprefix xchg-,$(XCHG_RUNS)): xchg-%: $(XCHG_BUILD)/Vtb_xchg
	@set -- $(subst -, ,$*); \
	echo "xchg $$1, $$2 instances, seed $$3"; \
	$(XCHG_BUILD)/Vtb_xchg +test=$$1 +insts=$$2 +seed=$$3 +verilator+seed+$$3 +verilator+rand+reset+2
