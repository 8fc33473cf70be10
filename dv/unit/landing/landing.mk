# landing buffer unit testbench, at the reduced and the full size
LANDING_DIR    := dv/unit/landing
LANDING_BUILD  ?= $(BUILD)/landing
LANDING_SEEDS  ?= 1 2 3
LANDING_SIZES  := 16384 65536
LANDING_RTL    := rtl/msm_pkg.sv $(wildcard rtl/common/*.sv) $(wildcard rtl/macros/*.sv) \
                  $(wildcard rtl/msm_landing*.sv) dv/formal/landing/msm_landing_check.sv
LANDING_VFLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Irtl \
                  --x-assign unique --x-initial unique -O2

LANDING_RUNS   := $(addprefix test-landing-,$(LANDING_SIZES))

.PHONY: test-landing $(LANDING_RUNS)

# the precompiled headers (150 MB a build) serve only a rebuild, which makes them again
$(LANDING_BUILD)/%/Vtb_landing: $(LANDING_RTL) $(LANDING_DIR)/tb_landing.sv
	mkdir -p $(LANDING_BUILD)
	verilator $(LANDING_VFLAGS) -GLANDING_BYTES=$* --Mdir $(LANDING_BUILD)/$* \
	  --top-module tb_landing $(LANDING_RTL) $(LANDING_DIR)/tb_landing.sv \
	  >$(LANDING_BUILD)/$*.log 2>&1 || (tail -20 $(LANDING_BUILD)/$*.log; exit 1)
	rm -f $(LANDING_BUILD)/$*/*.gch

# one run per size, random initial state per seed; any failed scenario or
# assertion stops the run
test-landing: $(LANDING_RUNS)

$(LANDING_RUNS): test-landing-%: $(LANDING_BUILD)/%/Vtb_landing
	set -e; for seed in $(LANDING_SEEDS); do \
	  echo "landing $* seed $$seed"; \
	  $(LANDING_BUILD)/$*/Vtb_landing +seed=$$seed +verilator+seed+$$seed \
	    +verilator+rand+reset+2; \
	done
