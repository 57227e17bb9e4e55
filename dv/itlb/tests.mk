ITLB_BUILD := $(BUILD)/itlb
ITLB_RTL := rtl/ram/hf_ram_sp.v rtl/ram/hf_ram_1r1w.v rtl/hf_itlb.v
ITLB_DV := dv/itlb/hf_itlb_if.sv dv/itlb/hf_itlb_tb_pkg.sv dv/fetch/hf_itlb_checker.sv \
	dv/itlb/tb_itlb.sv
ITLB_TESTS := bare sv39 sv48 asid walks replace sfence switch reset random
ITLB_RUN := +verilator+rand+reset+2 +verilator+seed+13

# Known issues of the RTL, as a comma-separated list of mismatch classes. A test whose only
# mismatches fall in these classes reports XFAIL and does not fail the target. None is open.
ITLB_KNOWN :=

.PHONY: test-itlb
test-itlb: $(ITLB_BUILD)/Vtb_itlb
	@fail=0; for t in $(ITLB_TESTS); do \
	  $(ITLB_BUILD)/Vtb_itlb +TEST=$$t +SEED=$$(( $$(printf %d "'$$t") + 200 )) $(ITLB_RUN) \
	    +KNOWN=$(ITLB_KNOWN) > $(ITLB_BUILD)/$$t.log 2>&1 || fail=1; \
	  grep -E '^(PASS|XFAIL|FAIL)' $(ITLB_BUILD)/$$t.log || { echo "FAIL itlb.$$t: no verdict"; fail=1; }; \
	done; exit $$fail

$(ITLB_BUILD)/Vtb_itlb: $(ITLB_RTL) $(ITLB_DV) rtl/include/hf_defs.vh dv/itlb/tests.mk
	mkdir -p $(ITLB_BUILD)
	$(VERILATOR) $(UNIT_VFLAGS) --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
		--x-assign unique --x-initial unique -Irtl/include --top-module tb_itlb \
		-Mdir $(ITLB_BUILD) -o Vtb_itlb $(ITLB_RTL) $(ITLB_DV) > $(ITLB_BUILD)/build.log 2>&1 \
		|| (tail -n 40 $(ITLB_BUILD)/build.log; exit 1)

TESTS += test-itlb
