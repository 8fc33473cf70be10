OPTIM_DIR   := dv/unit/optim
OPTIM_BUILD ?= $(BUILD)/optim
OPTIM_SEEDS ?= 1 2 3
OPTIM_RTL   := rtl/msm_pkg.sv $(wildcard rtl/common/*.sv) $(wildcard rtl/macros/*.sv) \
               rtl/msm_fp32_add.sv rtl/msm_fp32_mul.sv rtl/msm_fp_pack.sv rtl/common/msm_radix4_digit.sv rtl/msm_fp32_sqrt.sv \
               rtl/msm_fp32_div.sv rtl/msm_optim_step.sv rtl/msm_recip_rom.sv rtl/msm_optim_stage.sv \
               rtl/msm_optim_sumsq.sv rtl/msm_optim_update.sv rtl/msm_optim_write.sv rtl/msm_optim.sv
OPTIM_BIN   := $(OPTIM_BUILD)/Vtb_optim_top
# the reference rounds every operation in binary32, so no contraction into fused multiply-adds
OPTIM_VFLAGS := --cc --exe --build --assert --x-assign unique --x-initial unique -O2 \
               -Wno-fatal -Wno-lint -Wno-style -Irtl --top-module tb_optim_top -CFLAGS "-O2 -ffp-contract=off"

.PHONY: optim-test

$(OPTIM_BIN): $(OPTIM_RTL) $(OPTIM_DIR)/tb_optim_top.sv $(OPTIM_DIR)/tb_optim_arb.sv $(OPTIM_DIR)/tb_optim.cpp $(OPTIM_DIR)/optim.mk
	mkdir -p $(OPTIM_BUILD)
	verilator $(OPTIM_VFLAGS) -j $(DV_JOBS) -Mdir $(OPTIM_BUILD) \
	  $(OPTIM_RTL) $(OPTIM_DIR)/tb_optim_arb.sv $(OPTIM_DIR)/tb_optim_top.sv $(OPTIM_DIR)/tb_optim.cpp \
	  >$(OPTIM_BUILD)/build.log 2>&1 || (tail -30 $(OPTIM_BUILD)/build.log; exit 1)

optim-test: $(OPTIM_BIN)
	set -e; for seed in $(OPTIM_SEEDS); do \
	  echo "optimizer seed $$seed"; \
	  $(OPTIM_BIN) +seed=$$seed +verilator+seed+$$seed +verilator+rand+reset+2; \
	done
