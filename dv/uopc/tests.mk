UOPC_BUILD := $(BUILD)/uopc
UOPC_RTL := rtl/ram/hf_ram_1r1w.v rtl/hf_uopc_cache.v dv/ram/hf_ram_rdw_checker.sv

.PHONY: test-uopc
test-uopc: $(UOPC_BUILD)/tb_uopc_cache/Vtb_uopc_cache
	$(UOPC_BUILD)/tb_uopc_cache/Vtb_uopc_cache +verilator+rand+reset+2 +verilator+seed+17

$(UOPC_BUILD)/tb_uopc_cache/Vtb_uopc_cache: dv/uopc/tb_uopc_cache.sv $(UOPC_RTL) rtl/include/hf_defs.vh
	mkdir -p $(UOPC_BUILD)
	$(VERILATOR) $(UNIT_VFLAGS) --binary --timing --assert --timescale 1ns/1ps -Wno-lint -Wno-style -Irtl/include \
		--x-assign unique --x-initial unique \
		--top-module tb_uopc_cache -Mdir $(UOPC_BUILD)/tb_uopc_cache -o Vtb_uopc_cache \
		dv/uopc/tb_uopc_cache.sv $(UOPC_RTL)

TESTS += test-uopc
