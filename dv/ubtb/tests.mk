UBTB_BUILD := $(BUILD)/ubtb
UBTB_VFLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique -Irtl/include

.PHONY: test-ubtb
test-ubtb: $(UBTB_BUILD)/obj/tb_hf_ubtb
	$(UBTB_BUILD)/obj/tb_hf_ubtb +verilator+rand+reset+2 +verilator+seed+5

$(UBTB_BUILD)/obj/tb_hf_ubtb: rtl/hf_ubtb.v dv/ubtb/tb_hf_ubtb.sv rtl/include/hf_defs.vh dv/ubtb/tests.mk
	mkdir -p $(UBTB_BUILD)
	$(VERILATOR) $(UNIT_VFLAGS) $(UBTB_VFLAGS) --top-module tb_hf_ubtb --Mdir $(UBTB_BUILD)/obj -o tb_hf_ubtb \
	  rtl/hf_ubtb.v dv/ubtb/tb_hf_ubtb.sv > $(UBTB_BUILD)/build.log 2>&1 \
	  || (tail -n 40 $(UBTB_BUILD)/build.log; exit 1)

TESTS += test-ubtb

UBTB_E_BUILD := $(BUILD)/ubtb_e

.PHONY: test-ubtb-e
test-ubtb-e: $(UBTB_E_BUILD)/obj/tb_hf_ubtb
	$(UBTB_E_BUILD)/obj/tb_hf_ubtb +verilator+rand+reset+2 +verilator+seed+5

$(UBTB_E_BUILD)/obj/tb_hf_ubtb: rtl/hf_ubtb.v dv/ubtb/tb_hf_ubtb.sv rtl/include/hf_defs.vh dv/ubtb/tests.mk
	mkdir -p $(UBTB_E_BUILD)
	$(VERILATOR) $(UNIT_VFLAGS) $(UBTB_VFLAGS) +define+HF_BUILD_E --top-module tb_hf_ubtb \
	  --Mdir $(UBTB_E_BUILD)/obj -o tb_hf_ubtb rtl/hf_ubtb.v dv/ubtb/tb_hf_ubtb.sv \
	  > $(UBTB_E_BUILD)/build.log 2>&1 || (tail -n 40 $(UBTB_E_BUILD)/build.log; exit 1)

TESTS += test-ubtb-e
