CTL_BUILD := $(BUILD)/ctl
CTL_VFLAGS := --binary --timing --assert -Wall -Wno-fatal -Wno-BLKSEQ -Wno-WIDTHEXPAND \
  -Irtl/include --x-assign unique --x-initial unique

.PHONY: test-ctl
test-ctl:
	mkdir -p $(CTL_BUILD)
	$(VERILATOR) $(UNIT_VFLAGS) $(CTL_VFLAGS) --top-module tb_hf_ctl --Mdir $(CTL_BUILD)/obj -o tb_hf_ctl \
	  rtl/hf_ctl.v dv/ctl/hf_ctl_checker.sv dv/ctl/tb_hf_ctl.sv > $(CTL_BUILD)/build.log
	$(CTL_BUILD)/obj/tb_hf_ctl +verilator+rand+reset+2 +verilator+seed+1

TESTS += test-ctl
