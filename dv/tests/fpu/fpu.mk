# FP32 units of the reducer, the merger and the optimizer against SoftFloat vectors

BUILD  ?= build
PYTHON ?= python3

FPU_DIR     := dv/tests/fpu
FPU_BUILD   := $(BUILD)/fpu
FPU_SEED    ?= 1
FPU_RANDOM  ?= 100000
FPU_VECTORS := $(FPU_BUILD)/fp32_vectors_s$(FPU_SEED)_r$(FPU_RANDOM).txt
FPU_BIN     := $(FPU_BUILD)/obj/Vfpu_tb_top
FPU_RTL     := rtl/msm_pkg.sv rtl/common/msm_lead_zeros.sv rtl/common/msm_csa_tree.sv \
               rtl/common/msm_fp32_operand.sv rtl/msm_fp32_add.sv rtl/msm_fp32_mul.sv $(FPU_DIR)/fpu_tb_top.sv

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

# square root, division, pack and optimizer step vectors, each file named by
# its unit, seed and count (opt_div_s1_r1000000.txt)
FPU_OPT_RANDOM  ?= 1000000
FPU_OPT_STEPS   ?= 200000
FPU_OPT_FILE     = $(FPU_BUILD)/opt_$(1)_s$(FPU_SEED)_r$(2).txt
FPU_OPT_VECTORS := $(call FPU_OPT_FILE,sqrt,$(FPU_OPT_RANDOM)) $(call FPU_OPT_FILE,div,$(FPU_OPT_RANDOM)) \
                   $(call FPU_OPT_FILE,pack,$(FPU_OPT_RANDOM)) $(call FPU_OPT_FILE,step,$(FPU_OPT_STEPS))
FPU_OPT_BIN     := $(FPU_BUILD)/opt_obj/Vopt_tb_top
FPU_OPT_RTL     := rtl/msm_pkg.sv rtl/common/msm_lead_zeros.sv rtl/common/msm_csa_tree.sv \
                   rtl/common/msm_fp32_operand.sv rtl/msm_fp32_add.sv rtl/msm_fp32_mul.sv \
                   rtl/common/msm_radix4_digit.sv rtl/msm_fp32_sqrt.sv rtl/msm_fp32_div.sv rtl/msm_fp_pack.sv rtl/msm_optim_step.sv \
                   $(FPU_DIR)/opt_tb_top.sv
FPU_OPT_ARGS     = --sqrt $(word 1,$(FPU_OPT_VECTORS)) --div $(word 2,$(FPU_OPT_VECTORS)) \
                   --pack $(word 3,$(FPU_OPT_VECTORS)) --step $(word 4,$(FPU_OPT_VECTORS))

.PHONY: fpu-opt-test fpu-opt-vectors

fpu-opt-vectors: $(FPU_OPT_VECTORS)

$(FPU_BUILD)/opt_%.txt: dv/py/opt_vectors.py
	@mkdir -p $(FPU_BUILD)
	$(PYTHON) dv/py/opt_vectors.py $(word 1,$(subst _, ,$*)) \
	  --seed $(patsubst s%,%,$(word 2,$(subst _, ,$*))) \
	  --random $(patsubst r%,%,$(word 3,$(subst _, ,$*))) -o $@

$(FPU_OPT_BIN): $(FPU_OPT_RTL) $(FPU_DIR)/opt_tb.cpp
	@mkdir -p $(FPU_BUILD)
	verilator --cc --exe --build -j $(DV_JOBS) --assert --x-assign unique --x-initial unique \
	  --top-module opt_tb_top -Mdir $(FPU_BUILD)/opt_obj \
	  $(FPU_OPT_RTL) $(FPU_DIR)/opt_tb.cpp >$(FPU_BUILD)/opt_build.log 2>&1 \
	  || { tail -40 $(FPU_BUILD)/opt_build.log; exit 1; }

# the second run drops i_en of the square root and the divider at random,
# leaves gaps between the step's rows and resets the step twice in mid-stream
fpu-opt-test: $(FPU_OPT_VECTORS) $(FPU_OPT_BIN)
	$(FPU_OPT_BIN) $(FPU_OPT_ARGS) +verilator+rand+reset+2 +verilator+seed+$(FPU_SEED)
	$(FPU_OPT_BIN) $(FPU_OPT_ARGS) --stall --seed $(FPU_SEED) +verilator+rand+reset+2 +verilator+seed+$(FPU_SEED)

# every E4M3 and E5M2 byte at every exponent offset through one unpack lane,
# against the values of ml_dtypes
FP8_TABLE    := $(FPU_BUILD)/fp8_table.txt
FP8_LANE_BIN := $(FPU_BUILD)/unpack_obj/Vunpack_tb
FP8_LANE_RTL := rtl/msm_pkg.sv rtl/common/msm_lead_zeros.sv rtl/msm_fp_unpack.sv $(FPU_DIR)/unpack_tb.sv

.PHONY: fp8-unpack-test

$(FP8_TABLE): dv/py/fp8_table.py
	@mkdir -p $(FPU_BUILD)
	$(PYTHON) dv/py/fp8_table.py -o $@

$(FP8_LANE_BIN): $(FP8_LANE_RTL) $(FPU_DIR)/fp8_table.svh
	@mkdir -p $(FPU_BUILD)
	verilator --binary -j $(DV_JOBS) --assert --x-assign unique --x-initial unique -Wno-fatal \
	  -I$(FPU_DIR) --top-module unpack_tb -Mdir $(FPU_BUILD)/unpack_obj \
	  $(FP8_LANE_RTL) >$(FPU_BUILD)/unpack_build.log 2>&1 \
	  || { tail -40 $(FPU_BUILD)/unpack_build.log; exit 1; }

fp8-unpack-test: $(FP8_TABLE) $(FP8_LANE_BIN)
	$(FP8_LANE_BIN) +table=$(FP8_TABLE)
