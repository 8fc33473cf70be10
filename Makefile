# Misima-EGR build and test entry points. Tool-specific recipes (elab, synth,
# pnr, the event-driven simulator) live in tools/tools.mk.

SHELL       := /bin/bash
BUILD       ?= build
JOBS        ?= $(shell nproc)
TOP         := msm_top
RTL_F       := rtl/msm_top.f
MACROS_F    := rtl/macros/macros.f
PYTHON      ?= python3

# shipped builds: full size, and the reduced size the layout runs at
BUILD_FULL    := -GNUM_BANKS=16 -GLANDING_BYTES=65536
BUILD_REDUCED := -GNUM_BANKS=2 -GLANDING_BYTES=16384

# Testbench builds go through the compiler cache where it is installed. The
# mutant copies compile the same testbench and model sources as the tree, and
# with the base folder set a copy under the tree finds the tree's entries.
ifneq ($(shell command -v ccache),)
export OBJCACHE       ?= ccache
export CCACHE_BASEDIR ?= $(CURDIR)
export CCACHE_DIR     ?= $(abspath $(BUILD))/ccache
export CCACHE_MAXSIZE ?= 2G
endif

VERILATOR_LINT := verilator --lint-only -Wall --top-module $(TOP) rtl/msm_lint.vlt -f $(RTL_F) -f $(MACROS_F)

.PHONY: all ci ci-mutants lint test regs-check perf clean

all: lint test

# What continuous integration runs. The checks are independent, so they run
# side by side with their output kept whole per target, and each runs its own
# simulations and builds with JOBS jobs. The mutant runner reuses the build
# folder of the tests, and its rows of planted proof faults need the unit
# proofs passed unmutated, so it waits for the tests and the proofs.
# The proofs are named first because their slowest tasks set the length of the run.
CI_JOBS ?= $(JOBS)

ci:
	$(MAKE) --no-print-directory --output-sync=target -j$(CI_JOBS) prove lint elab test ci-mutants \
	  DV_JOBS=$(JOBS)

ci-mutants: test prove
	$(MAKE) --no-print-directory mutants MUT_JOBS=$(JOBS) \
	  MUT_PASSED="$(TEST_TARGETS) prove-rde prove-merger prove-landing prove-optim"

# each tool on each shipped build is a target of its own, so that they run side by side
LINT_RUNS := verilator-full verilator-reduced slang-full slang-reduced

.PHONY: $(addprefix lint-,$(LINT_RUNS))

lint: $(addprefix lint-,$(LINT_RUNS)) xchg-lint

lint-verilator-full lint-slang-full: LINT_BUILD = $(BUILD_FULL)
lint-verilator-reduced lint-slang-reduced: LINT_BUILD = $(BUILD_REDUCED)

lint-verilator-full lint-verilator-reduced:
	$(VERILATOR_LINT) $(LINT_BUILD)

lint-slang-full lint-slang-reduced:
	slang -q -Werror --top $(TOP) -f $(RTL_F) -f $(MACROS_F) $(LINT_BUILD)

TEST_TARGETS := regs-check fpu-test fpu-opt-test fp8-unpack-test pool-check-selftest pnr-report-selftest test-landing onchip-test sched-test \
	rde-test reducer-test fe-test optim-test regs-test dv-model-test dv-test dv-test-reduced dv-pool-check \
	grad-check-selftest dv-grad-check test-sim xchg-test

test: $(TEST_TARGETS)

perf: dv-perf

regs-check:
	$(PYTHON) sw/gen_regs.py --check

clean:
	rm -rf $(BUILD)

include dv/tb/tests.mk
include dv/unit/landing/landing.mk
include dv/unit/onchip/onchip.mk
include dv/unit/sched/sched.mk
include dv/unit/rde/rde.mk
include dv/unit/reducer/reducer.mk
include dv/unit/fe/fe.mk
include dv/unit/optim/optim.mk
include dv/unit/regs/regs.mk
include dv/unit/xchg/xchg.mk
include dv/unit/xchg/xchg_rtl.mk
include dv/tests/fpu/fpu.mk
include dv/mutants/mutants.mk
include dv/py/py.mk
include dv/coverage/coverage.mk
include dv/formal/formal.mk
include tools/tools.mk
