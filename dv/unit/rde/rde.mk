RDE_DIR    := dv/unit/rde
RDE_BUILD  ?= $(BUILD)/rde
RDE_SEEDS  ?= 1 2
RDE_RTL    := rtl/msm_pkg.sv $(wildcard rtl/common/*.sv) $(wildcard rtl/macros/*.sv) \
              $(wildcard rtl/msm_rde*.sv)
RDE_VFLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Irtl \
              --x-assign unique --x-initial unique -O2 --top-module tb_rde

.PHONY: rde-test

$(RDE_BUILD)/Vtb_rde: $(RDE_RTL) $(RDE_DIR)/tb_rde.sv $(RDE_DIR)/rde.mk
	mkdir -p $(RDE_BUILD)
	verilator $(RDE_VFLAGS) -Mdir $(RDE_BUILD) -o Vtb_rde $(RDE_RTL) $(RDE_DIR)/tb_rde.sv \
	  >$(RDE_BUILD)/build.log 2>&1 || (tail -20 $(RDE_BUILD)/build.log; exit 1)

rde-test: $(RDE_BUILD)/Vtb_rde
	set -e; for seed in $(RDE_SEEDS); do \
	  echo "rde port seed $$seed"; \
	  $(RDE_BUILD)/Vtb_rde +seed=$$seed +verilator+seed+$$seed +verilator+rand+reset+2; \
	done
