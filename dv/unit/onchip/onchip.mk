# on-chip tier unit testbench, built at NUM_BANKS = 4 and 2

ONCHIP_DIR   := dv/unit/onchip
ONCHIP_BUILD ?= $(BUILD)/onc
ONCHIP_SEED  ?= 1
ONCHIP_RTL   := rtl/msm_pkg.sv rtl/common/msm_fifo.sv rtl/common/msm_skid.sv \
                rtl/common/msm_ram_sp.sv rtl/common/msm_ram_1r1w.sv \
                $(wildcard rtl/macros/*.sv) rtl/msm_secded_enc.sv rtl/msm_secded_dec.sv \
                $(wildcard rtl/msm_onchip*.sv)
ONCHIP_TB    := $(ONCHIP_DIR)/tb_onchip.sv
ONCHIP_VFLAGS := --binary --timing --assert --x-initial unique --x-assign unique \
                 -Wno-fatal -Wno-lint -Wno-style -Irtl --top-module tb_onchip
ONCHIP_RUN   := +seed=$(ONCHIP_SEED) +verilator+rand+reset+2 +verilator+seed+$(ONCHIP_SEED)
ONCHIP_LINT  := verilator --lint-only -Wall -Irtl --top-module msm_onchip $(ONCHIP_DIR)/onchip.vlt

ONCHIP_RUNS  := onchip-test-nb4 onchip-test-nb2

.PHONY: onchip-test $(ONCHIP_RUNS) onchip-lint

onchip-test: $(ONCHIP_RUNS)

$(ONCHIP_RUNS): onchip-test-%: $(ONCHIP_BUILD)/%/Vtb_onchip
	$(ONCHIP_BUILD)/$*/Vtb_onchip $(ONCHIP_RUN)

# the precompiled headers (150 MB a build) serve only a rebuild, which makes them again
$(ONCHIP_BUILD)/nb%/Vtb_onchip: $(ONCHIP_RTL) $(ONCHIP_TB) $(ONCHIP_DIR)/onchip.mk
	mkdir -p $(ONCHIP_BUILD)
	verilator $(ONCHIP_VFLAGS) -GNB=$* -Mdir $(ONCHIP_BUILD)/nb$* -o Vtb_onchip \
	  $(ONCHIP_RTL) $(ONCHIP_TB)
	rm -f $(ONCHIP_BUILD)/nb$*/*.gch

onchip-lint:
	$(ONCHIP_LINT) $(ONCHIP_RTL) -GNUM_BANKS=16
	$(ONCHIP_LINT) $(ONCHIP_RTL) -GNUM_BANKS=2
	slang -q --top msm_onchip $(ONCHIP_RTL) -GNUM_BANKS=16
	slang -q --top msm_onchip $(ONCHIP_RTL) -GNUM_BANKS=2
