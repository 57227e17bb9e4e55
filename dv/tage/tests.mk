TAGE_BUILD := $(BUILD)/tage
TAGE_RTL := rtl/ram/hf_ram_sp.v rtl/hf_tage_bank.v rtl/hf_tage_table.v rtl/hf_tage_bim.v rtl/hf_tage.v
TAGE_VFLAGS := --binary --timing --assert -Wno-fatal -Irtl/include -O2 \
	--x-assign unique --x-initial unique

.PHONY: test-tage-smoke
test-tage-smoke: $(TAGE_BUILD)/Vtb_hf_tage
	$(TAGE_BUILD)/Vtb_hf_tage +verilator+rand+reset+2 +verilator+seed+1

$(TAGE_BUILD)/Vtb_hf_tage: $(TAGE_RTL) dv/tage/hf_tage_checker.sv dv/tage/tb_hf_tage.sv rtl/include/hf_defs.vh
	mkdir -p $(TAGE_BUILD)
	$(VERILATOR) $(TAGE_VFLAGS) --Mdir $(TAGE_BUILD) --top-module tb_hf_tage \
		-o Vtb_hf_tage $(TAGE_RTL) dv/tage/hf_tage_checker.sv dv/tage/tb_hf_tage.sv

TESTS += test-tage-smoke
