# lookahead scheduler unit testbench, at the reduced and the full landing buffer size
SCHED_DIR    := dv/unit/sched
SCHED_BUILD  ?= $(BUILD)/sched
SCHED_SEEDS  ?= 1 2 3
SCHED_RTL    := rtl/msm_pkg.sv $(wildcard rtl/common/*.sv) $(wildcard rtl/macros/*.sv) \
                $(wildcard rtl/msm_sched*.sv)
SCHED_SIZES  := 16384 65536
SCHED_RUNS   := $(addprefix sched-test-,$(SCHED_SIZES))
SCHED_VFLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Irtl \
                --x-assign unique --x-initial unique -O2 --top-module tb_sched

.PHONY: sched-test $(SCHED_RUNS)

# the precompiled headers (150 MB a build) serve only a rebuild, which makes them again
$(SCHED_BUILD)/sched%/Vtb_sched: $(SCHED_RTL) $(SCHED_DIR)/tb_sched.sv $(SCHED_DIR)/sched.mk
	mkdir -p $(SCHED_BUILD)
	verilator $(SCHED_VFLAGS) -GLANDING_BYTES=$* -Mdir $(SCHED_BUILD)/sched$* -o Vtb_sched \
	  $(SCHED_RTL) $(SCHED_DIR)/tb_sched.sv >$(SCHED_BUILD)/sched$*.log
	rm -f $(SCHED_BUILD)/sched$*/*.gch

sched-test: $(SCHED_RUNS)

$(SCHED_RUNS): sched-test-%: $(SCHED_BUILD)/sched%/Vtb_sched
	set -e; for seed in $(SCHED_SEEDS); do \
	  echo "sched $* seed $$seed"; \
	  $(SCHED_BUILD)/sched$*/Vtb_sched +seed=$$seed +verilator+seed+$$seed +verilator+rand+reset+2; \
	done
