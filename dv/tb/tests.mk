# Testbench and reference-model targets. Included from the top-level Makefile,
# run from the repository root.

DV_DIR ?= dv
DV_BUILD ?= $(BUILD)/tb
DV_SEED ?= 1
DV_RANDOM_SEEDS ?= 2 3 4 5 6 7 8 9 10 11 12 13
DV_JOBS ?= 8
DV_PERF_TESTS := perf_offchip perf_offchip_full_credit perf_mixed perf_mixed_full_credit perf_backward
DV_PERF_SEEDS ?= 1 2 3
PYTHON ?= python3

# reduced size: the model built with these parameters, and the testbench told
# the same sizes (2 banks of 2048 tier lines, 256 landing lines)
DV_BUILD_REDUCED ?= $(BUILD)/tb_reduced
DV_REDUCED_PARAMS := -GNUM_BANKS=2 -GLANDING_BYTES=16384
DV_REDUCED_DEFINES := -DTB_NUM_BANKS=2 -DTB_LANDING_BYTES=16384
DV_REDUCED_TESTS := registers random_mix random_errors duplicate_rows row_errors back_to_back memory_mode \
	address_errors load_port load_bursts ecc_corrected ecc_uncorrectable ecc_mixed_line ecc_scrub_write random_ecc \
	ecc_scrub_write_lines ecc_mixed_load_read ecc_write_strobes ring_wrap_ownership reset_ports_quiet sched_window \
	sched_tag_wrap backward_formats backward_staging backward_one_beat_rows backward_reset random_backward_stream \
	random_backward_errors backward_staging_long_onchip backward_staging_long_offchip backward_long_bags \
	backward_state_lines backward_write_id_pool backward_skip_causes fp8_encodings fp8_row_lengths \
	fp8_format_refused fp8_exp_offset fp8_backward_skip
DV_REDUCED_SEEDS ?= 2 3 4 5

# tests whose pooled vectors are also checked against float64 sums, and the
# backward tests whose aggregated gradients are
DV_POOL_TESTS := random_mix fp32_rows fp16_rows int8_rows mean_pool weighted_pool fp8_encodings fp8_row_lengths \
	fp8_mixed_formats fp8_memory_mode
DV_GRAD_TESTS := backward_formats backward_every_sample backward_duplicate_refs random_backward_stream backward_long_bags
DV_RTL_FILES := -f rtl/msm_top.f -f rtl/macros/macros.f

DV_CXXFLAGS := -std=c++17 -O2 -Wall -Wextra -ffp-contract=off
DV_MODEL_SRC := $(addprefix $(DV_DIR)/model/,msm_fp.cpp msm_memory.cpp msm_model.cpp msm_backward.cpp \
	msm_regs_model.cpp msm_sched_model.cpp msm_spec.cpp msm_group.cpp)
DV_TB_SRC := $(addprefix $(DV_DIR)/tb/,tb_main.cpp tb_env.cpp tb_workload.cpp tb_scenario.cpp tb_backdoor.cpp \
	tb_tests.cpp tb_tests_jobs.cpp tb_tests_ecc.cpp tb_tests_cover.cpp tb_tests_review.cpp tb_tests_access.cpp \
	tb_tests_sched.cpp tb_tests_handshake.cpp)
DV_TB_SRC += $(DV_DIR)/tb/tb_tests_features.cpp $(DV_DIR)/tb/tb_backward.cpp $(DV_DIR)/tb/tb_tests_backward.cpp \
	$(DV_DIR)/tb/tb_tests_bwd_cover.cpp $(DV_DIR)/tb/tb_tests_fp8.cpp
DV_HEADERS := $(wildcard $(DV_DIR)/model/*.h $(DV_DIR)/tb/*.h)

DV_VERILATOR_FLAGS := --cc --exe --build --assert -Wno-fatal --x-assign unique --x-initial unique \
	--output-split 20000 --output-split-cfuncs 2000 \
	--top-module msm_top -j $(DV_JOBS) -CFLAGS "$(DV_CXXFLAGS) -I$(abspath $(DV_DIR))/model -I$(abspath $(DV_DIR))/tb"

.PHONY: dv-model-test dv-build dv-test dv-perf dv-clean dv-trace-build dv-build-reduced dv-test-reduced \
	dv-pool-check dv-grad-check soak

# the model's objects are shared by its two self-tests
DV_MODEL_OBJ := $(patsubst $(DV_DIR)/model/%.cpp,$(DV_BUILD)/model_obj/%.o,$(DV_MODEL_SRC))

$(DV_BUILD)/model_obj/%.o: $(DV_DIR)/model/%.cpp $(DV_HEADERS) sw/msm_regs.h
	@mkdir -p $(dir $@)
	$(CXX) $(DV_CXXFLAGS) -I$(DV_DIR)/model -I$(DV_DIR)/tb -Isw -c $< -o $@

$(DV_BUILD)/model_test: $(DV_MODEL_OBJ) $(DV_BUILD)/model_obj/msm_model_test.o
	$(CXX) $(DV_CXXFLAGS) $^ -o $@

$(DV_BUILD)/group_model_test: $(DV_MODEL_OBJ) $(DV_BUILD)/model_obj/msm_group_test.o
	$(CXX) $(DV_CXXFLAGS) $^ -o $@

# the group model's self-test also dumps its clean home vectors of sharded
# tables, which are then checked against float64 sums
dv-model-test: $(DV_BUILD)/model_test $(DV_BUILD)/group_model_test
	$(DV_BUILD)/model_test
	@rm -f $(DV_BUILD)/group_pool.dump
	$(DV_BUILD)/group_model_test $(DV_BUILD)/group_pool.dump
	$(PYTHON) $(DV_DIR)/py/pool_check.py $(DV_BUILD)/group_pool.dump

$(DV_BUILD)/obj/tb: $(DV_MODEL_SRC) $(DV_TB_SRC) $(DV_HEADERS) $(filter %.sv %.v,$(shell cat rtl/msm_top.f rtl/macros/macros.f 2>/dev/null))
	@mkdir -p $(DV_BUILD)
	verilator $(DV_VERILATOR_FLAGS) -Mdir $(DV_BUILD)/obj -o tb $(DV_RTL_FILES) \
		$(abspath $(DV_TB_SRC) $(DV_MODEL_SRC)) > $(DV_BUILD)/verilate.log 2>&1 || \
		{ tail -40 $(DV_BUILD)/verilate.log; exit 1; }

dv-build: $(DV_BUILD)/obj/tb

$(DV_BUILD_REDUCED)/obj/tb: $(DV_MODEL_SRC) $(DV_TB_SRC) $(DV_HEADERS) $(filter %.sv %.v,$(shell cat rtl/msm_top.f rtl/macros/macros.f 2>/dev/null))
	@mkdir -p $(DV_BUILD_REDUCED)
	verilator $(DV_VERILATOR_FLAGS) $(DV_REDUCED_PARAMS) -CFLAGS "$(DV_REDUCED_DEFINES)" -Mdir $(DV_BUILD_REDUCED)/obj \
		-o tb $(DV_RTL_FILES) $(abspath $(DV_TB_SRC) $(DV_MODEL_SRC)) > $(DV_BUILD_REDUCED)/verilate.log 2>&1 || \
		{ tail -40 $(DV_BUILD_REDUCED)/verilate.log; exit 1; }

dv-build-reduced: $(DV_BUILD_REDUCED)/obj/tb

# port-level waveforms: run $(DV_BUILD)/obj_trace/tb +test=NAME +trace=FILE.vcd
dv-trace-build:
	@mkdir -p $(DV_BUILD)
	verilator $(DV_VERILATOR_FLAGS) --trace -Mdir $(DV_BUILD)/obj_trace -o tb $(DV_RTL_FILES) \
		$(abspath $(DV_TB_SRC) $(DV_MODEL_SRC)) > $(DV_BUILD)/verilate_trace.log 2>&1 || \
		{ tail -40 $(DV_BUILD)/verilate_trace.log; exit 1; }

# every test in its own process, all of them in parallel, then one summary;
# the random tests also run on further seeds
dv-test: dv-build
	@mkdir -p $(DV_BUILD)/logs
	@rm -f $(DV_BUILD)/logs/*.log
	@{ for test in $$($(DV_BUILD)/obj/tb --list); do echo "$$test $(DV_SEED)"; done; \
	   for test in $$($(DV_BUILD)/obj/tb --list | grep '^random_'); do \
	     for seed in $(DV_RANDOM_SEEDS); do echo "$$test $$seed"; done; done; } | \
	 xargs -P $(DV_JOBS) -n 2 sh -c '$(DV_BUILD)/obj/tb +test=$$0 +seed=$$1 +verilator+rand+reset+2 \
	   > $(DV_BUILD)/logs/$$0.$$1.log 2>&1; grep -h -E "^(PASS|FAIL) |PERF" $(DV_BUILD)/logs/$$0.$$1.log || \
	   echo "NO RESULT $$0 seed $$1"'
	@$(DV_DIR)/tb/summary.sh $(DV_BUILD)/logs $(DV_DIR)/tests/known_failures.txt

# the representative subset at the reduced size
dv-test-reduced: dv-build-reduced
	@mkdir -p $(DV_BUILD_REDUCED)/logs
	@rm -f $(DV_BUILD_REDUCED)/logs/*.log
	@{ for test in $(DV_REDUCED_TESTS); do echo "$$test $(DV_SEED)"; done; \
	   for test in $(filter random_%,$(DV_REDUCED_TESTS)); do \
	     for seed in $(DV_REDUCED_SEEDS); do echo "$$test $$seed"; done; done; } | \
	 xargs -P $(DV_JOBS) -n 2 sh -c '$(DV_BUILD_REDUCED)/obj/tb +test=$$0 +seed=$$1 +verilator+rand+reset+2 \
	   > $(DV_BUILD_REDUCED)/logs/$$0.$$1.log 2>&1; grep -h -E "^(PASS|FAIL) " $(DV_BUILD_REDUCED)/logs/$$0.$$1.log || \
	   echo "NO RESULT $$0 seed $$1"'
	@$(DV_DIR)/tb/summary.sh $(DV_BUILD_REDUCED)/logs $(DV_DIR)/tests/known_failures.txt reduced

# pooled vectors of the data tests against float64 sums; the testbench's own
# verdict is left to dv-test, and a missing or empty dump fails the check
dv-pool-check: dv-build
	@mkdir -p $(DV_BUILD)/pool
	@rm -f $(DV_BUILD)/pool/*.dump $(DV_BUILD)/pool/*.log $(DV_BUILD)/pool/*.check
	@for test in $(DV_POOL_TESTS); do echo $$test; done | \
	 xargs -P $(DV_JOBS) -n 1 sh -c '$(DV_BUILD)/obj/tb +test=$$0 +seed=$(DV_SEED) +verilator+rand+reset+2 \
	   +pooldump=$(DV_BUILD)/pool/$$0.dump > $(DV_BUILD)/pool/$$0.log 2>&1; true'
	@status=0; for test in $(DV_POOL_TESTS); do \
		if $(PYTHON) $(DV_DIR)/py/pool_check.py $(DV_BUILD)/pool/$$test.dump > $(DV_BUILD)/pool/$$test.check 2>&1; \
		then echo "PASS pool check $$test: $$(tail -1 $(DV_BUILD)/pool/$$test.check)"; \
		else echo "FAIL pool check $$test:"; tail -20 $(DV_BUILD)/pool/$$test.check; status=1; fi; \
	done; exit $$status

# the model's aggregated gradients of the backward tests against float64 sums
# of their gradient rows; a missing or empty dump fails the check
dv-grad-check: dv-build
	@mkdir -p $(DV_BUILD)/grad
	@rm -f $(DV_BUILD)/grad/*.dump $(DV_BUILD)/grad/*.log $(DV_BUILD)/grad/*.check
	@for test in $(DV_GRAD_TESTS); do echo $$test; done | \
	 xargs -P $(DV_JOBS) -n 1 sh -c '$(DV_BUILD)/obj/tb +test=$$0 +seed=$(DV_SEED) +verilator+rand+reset+2 \
	   +graddump=$(DV_BUILD)/grad/$$0.dump > $(DV_BUILD)/grad/$$0.log 2>&1; true'
	@status=0; for test in $(DV_GRAD_TESTS); do \
		if $(PYTHON) $(DV_DIR)/py/grad_check.py $(DV_BUILD)/grad/$$test.dump > $(DV_BUILD)/grad/$$test.check 2>&1; \
		then echo "PASS gradient check $$test: $$(tail -1 $(DV_BUILD)/grad/$$test.check)"; \
		else echo "FAIL gradient check $$test:"; tail -20 $(DV_BUILD)/grad/$$test.check; status=1; fi; \
	done; exit $$status

# every performance run on several seeds, then the table of figures; a missed
# target or a run without figures fails
dv-perf: dv-build
	@mkdir -p $(DV_BUILD)/perf
	@rm -f $(DV_BUILD)/perf/*.log
	@for test in $(DV_PERF_TESTS); do for seed in $(DV_PERF_SEEDS); do echo "$$test $$seed"; done; done | \
	 xargs -P $(DV_JOBS) -n 2 sh -c '$(DV_BUILD)/obj/tb +test=$$0 +seed=$$1 +verilator+rand+reset+2 \
	   > $(DV_BUILD)/perf/$$0.$$1.log 2>&1; grep -h -E "^(PASS|FAIL) " $(DV_BUILD)/perf/$$0.$$1.log; true'
	@$(PYTHON) $(DV_DIR)/py/perf_table.py --tests "$(DV_PERF_TESTS)" --seeds "$(DV_PERF_SEEDS)" $(DV_BUILD)/perf

# seed soak, outside CI: every random test on SOAK_SEEDS new seeds at both
# sizes, each run with memory, backpressure, register and error settings
# drawn from its test and seed (SOAK_PLAIN=1 keeps the tests' own settings);
# with SOAK_BUDGET minutes no run starts after that time
SOAK_FIRST_SEED ?= 1000
SOAK_SEEDS ?= 20
SOAK_JOBS ?= 2
SOAK_PLAIN ?= 0
SOAK_BUDGET ?= 0
SOAK_TESTS ?= random_mix random_bf16_sum random_bf16_one_copy random_errors random_reset random_ecc \
	random_job_stream random_latency random_backward_stream random_backward_errors
# the tests whose tables are scaled to the reduced tier
SOAK_TESTS_REDUCED ?= random_mix random_errors random_reset random_ecc random_job_stream random_latency \
	random_backward_stream random_backward_errors
SOAK_ARGS = --first-seed $(SOAK_FIRST_SEED) --seeds $(SOAK_SEEDS) --jobs $(SOAK_JOBS) --budget $(SOAK_BUDGET) \
	$(if $(filter 1,$(SOAK_PLAIN)),--plain)

soak: dv-build dv-build-reduced
	@$(PYTHON) $(DV_DIR)/py/soak.py $(SOAK_ARGS) \
		--size full $(DV_BUILD)/obj/tb $(DV_BUILD)/soak "$(SOAK_TESTS)" \
		--size reduced $(DV_BUILD_REDUCED)/obj/tb $(DV_BUILD_REDUCED)/soak "$(SOAK_TESTS_REDUCED)"

dv-clean:
	rm -rf $(DV_BUILD)
