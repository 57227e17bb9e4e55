RAM_BUILD := $(BUILD)/ram

.PHONY: test-ram
test-ram:
	mkdir -p $(RAM_BUILD)
	$(VERILATOR) $(UNIT_VFLAGS) --binary --timing -Wno-fatal -DHF_ASAP7_MACROS --top-module tb_ram \
	  --Mdir $(RAM_BUILD) -o tb_ram \
	  rtl/ram/hf_ram_sp.v rtl/ram/hf_ram_1r1w.v rtl/ram/hf_ram_sp_asap7.v \
	  rtl/ram/hf_ram_1r1w_asap7.v dv/ram/hf_fakeram_models.v dv/ram/tb_ram.sv > $(RAM_BUILD)/build.log
	$(RAM_BUILD)/tb_ram +verilator+seed+1

TESTS += test-ram

.PHONY: test-tage-table
test-tage-table:
	mkdir -p $(RAM_BUILD)/tage_table
	$(VERILATOR) $(UNIT_VFLAGS) --binary --timing --assert -Wno-fatal -Irtl/include --top-module tb_tage_table \
	  --x-assign unique --x-initial unique --Mdir $(RAM_BUILD)/tage_table -o tb_tage_table \
	  rtl/ram/hf_ram_1r1w.v rtl/hf_tage_bank.v rtl/hf_tage_table.v dv/tage/hf_tage_checker.sv \
	  dv/ram/hf_array_power_checker.sv \
	  dv/ram/tb_tage_table.sv > $(RAM_BUILD)/tage_table/build.log
	$(RAM_BUILD)/tage_table/tb_tage_table +verilator+rand+reset+2 +verilator+seed+3

TESTS += test-tage-table
