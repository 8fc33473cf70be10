XCHG_RTL := rtl/msm_pkg.sv rtl/msm_xchg_pkg.sv rtl/common/msm_skid.sv rtl/common/msm_fifo.sv \
            rtl/common/msm_ram_1r1w.sv rtl/msm_xchg_recv.sv rtl/msm_xchg_head.sv rtl/msm_xchg_send.sv \
            rtl/msm_xchg_log.sv rtl/msm_xchg.sv

.PHONY: xchg-lint

# the exchange unit alone, with the macro models that its buffer maps to
xchg-lint:
	verilator --lint-only -Wall -Wno-UNUSEDPARAM --top-module msm_xchg $(XCHG_RTL) -f $(MACROS_F)
	slang -q --top msm_xchg $(XCHG_RTL) -f $(MACROS_F)
