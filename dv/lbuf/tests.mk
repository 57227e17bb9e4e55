LBUF_BUILD := $(BUILD)/lbuf
LBUF_RTL := rtl/hf_lbuf.v
LBUF_DV := dv/lbuf/hf_lbuf_model.sv dv/lbuf/tb_lbuf.sv
LBUF_TESTS := exits bodies overflow fault reset random
LBUF_RUN := +verilator+rand+reset+2 +verilator+seed+19

# Known issues of the RTL, as a comma-separated list of mismatch classes. A test whose only
# mismatches fall in these classes reports XFAIL and does not fail the target.
LBUF_KNOWN :=

.PHONY: test-lbuf
test-lbuf: $(LBUF_BUILD)/Vtb_lbuf
	@fail=0; for t in $(LBUF_TESTS); do \
	  $(LBUF_BUILD)/Vtb_lbuf +TEST=$$t +SEED=$$(( $$(printf %d "'$$t") + 300 )) $(LBUF_RUN) \
	    +KNOWN=$(LBUF_KNOWN) > $(LBUF_BUILD)/$$t.log 2>&1 || fail=1; \
	  grep -E '^(PASS|XFAIL|FAIL)' $(LBUF_BUILD)/$$t.log || { echo "FAIL lbuf.$$t: no verdict"; fail=1; }; \
	done; exit $$fail

$(LBUF_BUILD)/Vtb_lbuf: $(LBUF_RTL) $(LBUF_DV) rtl/include/hf_defs.vh dv/lbuf/tests.mk
	mkdir -p $(LBUF_BUILD)
	$(VERILATOR) $(UNIT_VFLAGS) --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
		--x-assign unique --x-initial unique -Irtl/include +define+HF_BUILD_E --top-module tb_lbuf \
		-Mdir $(LBUF_BUILD) -o Vtb_lbuf $(LBUF_RTL) $(LBUF_DV) > $(LBUF_BUILD)/build.log 2>&1 \
		|| (tail -n 40 $(LBUF_BUILD)/build.log; exit 1)

TESTS += test-lbuf
