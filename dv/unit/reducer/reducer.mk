# reducer unit testbench: targets, state lines and gradient rows with the staging shut for long stretches,
# and FP8 rows with their values from the table of dv/py/fp8_table.py
REDUCER_DIR    := dv/unit/reducer
REDUCER_BUILD  ?= $(BUILD)/reducer
REDUCER_SEEDS  ?= 1 2 3
REDUCER_FP8    := $(BUILD)/fpu/fp8_table.txt
REDUCER_RTL    := rtl/msm_pkg.sv $(wildcard rtl/common/*.sv) $(wildcard rtl/macros/*.sv) \
                  rtl/msm_fp32_add.sv rtl/msm_fp32_mul.sv rtl/msm_fp_unpack.sv $(wildcard rtl/msm_reducer*.sv)
REDUCER_VFLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Irtl -Idv/tests/fpu \
                  --x-assign unique --x-initial unique -O2 --top-module tb_reducer

.PHONY: reducer-test

$(REDUCER_BUILD)/Vtb_reducer: $(REDUCER_RTL) $(REDUCER_DIR)/tb_reducer.sv dv/tests/fpu/fp8_table.svh $(REDUCER_DIR)/reducer.mk
	mkdir -p $(REDUCER_BUILD)
	verilator $(REDUCER_VFLAGS) -Mdir $(REDUCER_BUILD) -o Vtb_reducer $(REDUCER_RTL) \
	  $(REDUCER_DIR)/tb_reducer.sv >$(REDUCER_BUILD)/build.log 2>&1 || (tail -20 $(REDUCER_BUILD)/build.log; exit 1)
	rm -f $(REDUCER_BUILD)/*.gch

reducer-test: $(REDUCER_BUILD)/Vtb_reducer $(REDUCER_FP8)
	set -e; for seed in $(REDUCER_SEEDS); do \
	  echo "reducer seed $$seed"; \
	  $(REDUCER_BUILD)/Vtb_reducer +seed=$$seed +fp8_table=$(REDUCER_FP8) +verilator+seed+$$seed +verilator+rand+reset+2; \
	done
