GHIST_BUILD := $(BUILD)/tage/ghist
GHIST_RTL := rtl/ram/hf_ram_1r1w.v rtl/hf_ghist_fold.v rtl/hf_ghist_shift.v rtl/hf_ghist.v \
	dv/ram/hf_ram_rdw_checker.sv
GHIST_VFLAGS := --binary --timing --assert -Wno-fatal -Irtl/include -O2 \
	--x-assign unique --x-initial unique

.PHONY: test-ghist-smoke
test-ghist-smoke: $(GHIST_BUILD)/Vtb_hf_ghist
	$(GHIST_BUILD)/Vtb_hf_ghist +verilator+rand+reset+2 +verilator+seed+1

$(GHIST_BUILD)/Vtb_hf_ghist: $(GHIST_RTL) dv/ghist/hf_ghist_checker.sv dv/ghist/tb_hf_ghist.sv rtl/include/hf_defs.vh
	mkdir -p $(GHIST_BUILD)
	$(VERILATOR) $(UNIT_VFLAGS) $(GHIST_VFLAGS) --Mdir $(GHIST_BUILD) --top-module tb_hf_ghist \
		-o Vtb_hf_ghist $(GHIST_RTL) dv/ghist/hf_ghist_checker.sv dv/ghist/tb_hf_ghist.sv

TESTS += test-ghist-smoke

GHIST_E_BUILD := $(BUILD)/tage_e/ghist

.PHONY: test-ghist-smoke-e
test-ghist-smoke-e: $(GHIST_E_BUILD)/Vtb_hf_ghist
	$(GHIST_E_BUILD)/Vtb_hf_ghist +verilator+rand+reset+2 +verilator+seed+1

$(GHIST_E_BUILD)/Vtb_hf_ghist: $(GHIST_RTL) dv/ghist/hf_ghist_checker.sv dv/ghist/tb_hf_ghist.sv rtl/include/hf_defs.vh
	mkdir -p $(GHIST_E_BUILD)
	$(VERILATOR) $(UNIT_VFLAGS) $(GHIST_VFLAGS) +define+HF_BUILD_E --Mdir $(GHIST_E_BUILD) \
		--top-module tb_hf_ghist -o Vtb_hf_ghist $(GHIST_RTL) dv/ghist/hf_ghist_checker.sv dv/ghist/tb_hf_ghist.sv

TESTS += test-ghist-smoke-e
