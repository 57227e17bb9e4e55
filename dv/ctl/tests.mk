CTL_BUILD := $(BUILD)/ctl
CTL_E_BUILD := $(BUILD)/ctl_e
CTL_VFLAGS := --binary --timing --assert -Wall -Wno-fatal -Wno-BLKSEQ -Wno-WIDTHEXPAND \
  -Irtl/include --x-assign unique --x-initial unique
CTL_SRC := rtl/hf_ctl.v dv/ctl/hf_ctl_checker.sv dv/ctl/tb_hf_ctl.sv

.PHONY: test-ctl test-ctl-e
test-ctl:
	mkdir -p $(CTL_BUILD)
	$(VERILATOR) $(UNIT_VFLAGS) $(CTL_VFLAGS) --top-module tb_hf_ctl --Mdir $(CTL_BUILD)/obj -o tb_hf_ctl \
	  $(CTL_SRC) > $(CTL_BUILD)/build.log
	$(CTL_BUILD)/obj/tb_hf_ctl +verilator+rand+reset+2 +verilator+seed+1

# build E: 28 counters, the E values of CONFIG and SIZES
test-ctl-e:
	mkdir -p $(CTL_E_BUILD)
	$(VERILATOR) $(UNIT_VFLAGS) $(CTL_VFLAGS) +define+HF_BUILD_E --top-module tb_hf_ctl \
	  --Mdir $(CTL_E_BUILD)/obj -o tb_hf_ctl $(CTL_SRC) > $(CTL_E_BUILD)/build.log
	$(CTL_E_BUILD)/obj/tb_hf_ctl +verilator+rand+reset+2 +verilator+seed+1

TESTS += test-ctl test-ctl-e
