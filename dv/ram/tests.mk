RAM_BUILD := $(BUILD)/ram

.PHONY: test-ram
test-ram:
	mkdir -p $(RAM_BUILD)
	$(VERILATOR) --binary --timing -Wno-fatal -DHF_ASAP7_MACROS --top-module tb_ram \
	  --Mdir $(RAM_BUILD) -o tb_ram \
	  rtl/ram/hf_ram_sp.v rtl/ram/hf_ram_1r1w.v rtl/ram/hf_ram_sp_asap7.v \
	  rtl/ram/hf_ram_1r1w_asap7.v dv/ram/hf_fakeram_models.v dv/ram/tb_ram.sv > $(RAM_BUILD)/build.log
	$(RAM_BUILD)/tb_ram +verilator+seed+1

TESTS += test-ram
