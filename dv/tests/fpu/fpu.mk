# FP32 adder and multiplier against SoftFloat vectors

BUILD  ?= build
PYTHON ?= python3

FPU_DIR     := dv/tests/fpu
FPU_BUILD   := $(BUILD)/fpu
FPU_SEED    ?= 1
FPU_RANDOM  ?= 100000
FPU_VECTORS := $(FPU_BUILD)/fp32_vectors_s$(FPU_SEED)_r$(FPU_RANDOM).txt
FPU_BIN     := $(FPU_BUILD)/obj/Vfpu_tb_top
FPU_RTL     := rtl/msm_pkg.sv rtl/common/msm_lead_zeros.sv rtl/msm_fp32_add.sv rtl/msm_fp32_mul.sv $(FPU_DIR)/fpu_tb_top.sv

.PHONY: fpu-test fpu-vectors

fpu-vectors: $(FPU_VECTORS)

$(FPU_VECTORS): dv/py/fp_vectors.py
	@mkdir -p $(FPU_BUILD)
	$(PYTHON) dv/py/fp_vectors.py --seed $(FPU_SEED) --random $(FPU_RANDOM) -o $@

$(FPU_BIN): $(FPU_RTL) $(FPU_DIR)/fpu_tb.cpp
	@mkdir -p $(FPU_BUILD)
	verilator --cc --exe --build -j $(DV_JOBS) --assert --x-assign unique --x-initial unique \
	  --top-module fpu_tb_top -Mdir $(FPU_BUILD)/obj \
	  $(FPU_RTL) $(FPU_DIR)/fpu_tb.cpp >$(FPU_BUILD)/build.log 2>&1 \
	  || { tail -40 $(FPU_BUILD)/build.log; exit 1; }

# the second run drops i_en at random and expects every stage of both units
# to hold while it is low
fpu-test: $(FPU_VECTORS) $(FPU_BIN)
	$(FPU_BIN) $(FPU_VECTORS) +verilator+rand+reset+2 +verilator+seed+$(FPU_SEED)
	$(FPU_BIN) $(FPU_VECTORS) --stall --seed $(FPU_SEED) +verilator+rand+reset+2 +verilator+seed+$(FPU_SEED)
