.PHONY: xchg-lint

# the exchange unit alone, from its unit file list, with the macro models that its buffer maps to
# unused package constants document the specification, so that warning is off here too
xchg-lint:
	verilator --lint-only -Wall -Wno-UNUSEDPARAM --top-module msm_xchg -f syn/units/msm_xchg.f -f $(MACROS_F)
	slang -q --top msm_xchg -f syn/units/msm_xchg.f -f $(MACROS_F)
