# front-end unit testbench: backward jobs among forward ones, and the backward dispatch rate.
# With one reference a row, 64 bag slots held for 450 cycles would bound the rate before
# the front end does, so that run returns slots sooner.
FE_DIR    := dv/unit/fe
FE_BUILD  ?= $(BUILD)/fe-unit
FE_SEEDS  ?= 1 2 3 4
FE_RTL    := rtl/msm_pkg.sv rtl/msm_fe_pkg.sv $(wildcard rtl/common/*.sv) $(wildcard rtl/macros/*.sv) \
             rtl/msm_row_locate.sv $(filter-out rtl/msm_fe_pkg.sv,$(wildcard rtl/msm_fe_*.sv)) \
             rtl/msm_frontend.sv
FE_VFLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Irtl \
             --x-assign unique --x-initial unique -O2 --top-module tb_fe

.PHONY: fe-test

$(FE_BUILD)/Vtb_fe: $(FE_RTL) $(FE_DIR)/tb_fe.sv $(FE_DIR)/fe.mk
	mkdir -p $(FE_BUILD)
	verilator $(FE_VFLAGS) -Mdir $(FE_BUILD) -o Vtb_fe $(FE_RTL) $(FE_DIR)/tb_fe.sv \
	  >$(FE_BUILD)/build.log 2>&1 || (tail -30 $(FE_BUILD)/build.log; exit 1)
	rm -f $(FE_BUILD)/*.gch

fe-test: $(FE_BUILD)/Vtb_fe
	set -e; for seed in $(FE_SEEDS); do \
	  echo "fe seed $$seed"; \
	  $(FE_BUILD)/Vtb_fe +seed=$$seed +verilator+seed+$$seed +verilator+rand+reset+2; \
	done; \
	echo "fe perf"; $(FE_BUILD)/Vtb_fe +perf +seed=7 +verilator+seed+7 +verilator+rand+reset+2; \
	echo "fe perf, one reference a row, slots back after 150 cycles"; \
	  $(FE_BUILD)/Vtb_fe +perf +kmax=1 +slotlat=150 +seed=8 +verilator+seed+8 +verilator+rand+reset+2
