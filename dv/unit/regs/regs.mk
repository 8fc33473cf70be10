# register block and status unit testbenches, driven from the register port and the status window
REGS_DIR    := dv/unit/regs
REGS_BUILD  ?= $(BUILD)/regs
REGS_SEEDS  ?= 1 2 3
REGS_RTL    := rtl/msm_pkg.sv $(wildcard rtl/common/*.sv) $(wildcard rtl/macros/*.sv) \
               rtl/msm_regs_access.sv rtl/msm_regs_ring.sv rtl/msm_regs_map.sv rtl/msm_regs.sv \
               rtl/msm_placement.sv
REGS_VFLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Irtl \
               --x-assign unique --x-initial unique -O2 --top-module tb_regs
STATUS_RTL  := rtl/msm_pkg.sv rtl/msm_status.sv
STATUS_VFLAGS := $(subst tb_regs,tb_status,$(REGS_VFLAGS))

.PHONY: regs-test

$(REGS_BUILD)/Vtb_regs: $(REGS_RTL) $(REGS_DIR)/tb_regs.sv $(REGS_DIR)/regs.mk
	mkdir -p $(REGS_BUILD)
	verilator $(REGS_VFLAGS) -Mdir $(REGS_BUILD) -o Vtb_regs $(REGS_RTL) $(REGS_DIR)/tb_regs.sv \
	  >$(REGS_BUILD)/build.log 2>&1 || (tail -20 $(REGS_BUILD)/build.log; exit 1)

$(REGS_BUILD)/status/Vtb_status: $(STATUS_RTL) $(REGS_DIR)/tb_status.sv $(REGS_DIR)/regs.mk
	mkdir -p $(REGS_BUILD)/status
	verilator $(STATUS_VFLAGS) -Mdir $(REGS_BUILD)/status -o Vtb_status $(STATUS_RTL) \
	  $(REGS_DIR)/tb_status.sv >$(REGS_BUILD)/status/build.log 2>&1 \
	  || (tail -20 $(REGS_BUILD)/status/build.log; exit 1)

regs-test: $(REGS_BUILD)/Vtb_regs $(REGS_BUILD)/status/Vtb_status
	set -e; for seed in $(REGS_SEEDS); do \
	  echo "registers seed $$seed"; \
	  $(REGS_BUILD)/Vtb_regs +seed=$$seed +verilator+seed+$$seed +verilator+rand+reset+2; \
	  echo "status seed $$seed"; \
	  $(REGS_BUILD)/status/Vtb_status +seed=$$seed +verilator+seed+$$seed +verilator+rand+reset+2; \
	done
