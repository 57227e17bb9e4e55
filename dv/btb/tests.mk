BTB_BUILD := $(BUILD)/btb
BTB_VFLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique -Irtl/include
BTB_RTL := rtl/ram/hf_ram_1r1w.v rtl/hf_btb.v
BTB_DV := dv/btb/hf_btb_tb_pkg.sv dv/ram/hf_array_power_checker.sv dv/ram/hf_ram_rdw_checker.sv \
	dv/btb/tb_hf_btb.sv

.PHONY: test-btb
test-btb: $(BTB_BUILD)/obj/tb_hf_btb
	$(BTB_BUILD)/obj/tb_hf_btb +verilator+rand+reset+2 +verilator+seed+3

$(BTB_BUILD)/obj/tb_hf_btb: $(BTB_RTL) $(BTB_DV) rtl/include/hf_defs.vh dv/btb/tests.mk
	mkdir -p $(BTB_BUILD)
	$(VERILATOR) $(UNIT_VFLAGS) $(BTB_VFLAGS) --top-module tb_hf_btb --Mdir $(BTB_BUILD)/obj -o tb_hf_btb \
	  $(BTB_RTL) $(BTB_DV) > $(BTB_BUILD)/build.log 2>&1 || (tail -n 40 $(BTB_BUILD)/build.log; exit 1)

TESTS += test-btb

BTB_E_BUILD := $(BUILD)/btb_e

.PHONY: test-btb-e
test-btb-e: $(BTB_E_BUILD)/obj/tb_hf_btb
	$(BTB_E_BUILD)/obj/tb_hf_btb +verilator+rand+reset+2 +verilator+seed+3

$(BTB_E_BUILD)/obj/tb_hf_btb: $(BTB_RTL) $(BTB_DV) rtl/include/hf_defs.vh dv/btb/tests.mk
	mkdir -p $(BTB_E_BUILD)
	$(VERILATOR) $(UNIT_VFLAGS) $(BTB_VFLAGS) +define+HF_BUILD_E --top-module tb_hf_btb \
	  --Mdir $(BTB_E_BUILD)/obj -o tb_hf_btb $(BTB_RTL) $(BTB_DV) > $(BTB_E_BUILD)/build.log 2>&1 \
	  || (tail -n 40 $(BTB_E_BUILD)/build.log; exit 1)

TESTS += test-btb-e
