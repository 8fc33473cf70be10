.PHONY: xchg-lint

# the exchange unit alone, from its unit file list, with the macro models that its buffer maps to
xchg-lint:
	verilator --lint-only -Wall --top-module msm_xchg rtl/msm_lint.vlt -f syn/units/msm_xchg.f -f $(MACROS_F)
	slang -q -Werror --top msm_xchg -f syn/units/msm_xchg.f -f $(MACROS_F)
