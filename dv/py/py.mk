# pooled-result checker and its self-test, and the self-test of the layout report reader

BUILD  ?= build
PYTHON ?= python3

POOL_BUILD := $(BUILD)/pool
POOL_ROUNDTRIP := $(POOL_BUILD)/pool_dump_roundtrip

.PHONY: pool-check-selftest pool-check grad-check-selftest pnr-report-selftest

$(POOL_ROUNDTRIP): dv/py/pool_dump_roundtrip.cpp dv/tb/pool_dump.h
	@mkdir -p $(POOL_BUILD)
	g++ -std=c++17 -O1 -Wall -Wextra -Werror -I dv/tb $< -o $@

pool-check-selftest: $(POOL_ROUNDTRIP)
	$(PYTHON) dv/py/pool_selftest.py --build $(POOL_BUILD) --roundtrip $(POOL_ROUNDTRIP)

grad-check-selftest:
	$(PYTHON) dv/py/grad_selftest.py --build $(POOL_BUILD)

# check a dump written by the top-level testbench: make pool-check POOL_DUMP=...
pool-check:
	@test -n "$(POOL_DUMP)" || { echo "POOL_DUMP is not set"; exit 1; }
	$(PYTHON) dv/py/pool_check.py $(POOL_DUMP)

# the layout report reader on a clean summary and variants of it
pnr-report-selftest:
	$(PYTHON) dv/py/pnr_report_selftest.py
