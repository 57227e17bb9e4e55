RAS_BUILD := $(BUILD)/ras
RAS_VFLAGS := --binary --timing --assert -Wall -Wno-fatal -Wno-BLKSEQ \
  -Irtl/include --x-assign unique --x-initial unique

.PHONY: test-ras
test-ras:
	mkdir -p $(RAS_BUILD)
	$(VERILATOR) $(UNIT_VFLAGS) $(RAS_VFLAGS) --top-module tb_hf_ras --Mdir $(RAS_BUILD)/obj -o tb_hf_ras \
	  rtl/hf_ras.v dv/ras/hf_ras_checker.sv dv/ras/tb_hf_ras.sv > $(RAS_BUILD)/build.log
	$(RAS_BUILD)/obj/tb_hf_ras +verilator+rand+reset+2 +verilator+seed+1

TESTS += test-ras
