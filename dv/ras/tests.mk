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

# the stack has the same size in E; the build only changes the widths around it
.PHONY: test-ras-e
test-ras-e:
	mkdir -p $(RAS_BUILD)_e
	$(VERILATOR) $(UNIT_VFLAGS) $(RAS_VFLAGS) +define+HF_BUILD_E --top-module tb_hf_ras \
	  --Mdir $(RAS_BUILD)_e/obj -o tb_hf_ras rtl/hf_ras.v dv/ras/hf_ras_checker.sv dv/ras/tb_hf_ras.sv \
	  > $(RAS_BUILD)_e/build.log
	$(RAS_BUILD)_e/obj/tb_hf_ras +verilator+rand+reset+2 +verilator+seed+1

TESTS += test-ras-e
