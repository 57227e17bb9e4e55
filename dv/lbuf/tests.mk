LBUF_BUILD := $(BUILD)/lbuf
LBUF_RTL := rtl/ram/hf_ram_1r1w.v rtl/hf_lbuf_capture_lanes.v rtl/hf_lbuf_capture_rules.v \
	rtl/hf_lbuf_capture.v rtl/hf_lbuf.v
LBUF_DV := dv/lbuf/hf_lbuf_model.sv dv/lbuf/tb_lbuf.sv dv/lbuf/hf_lbuf_checker.sv
LBUF_TESTS := exits bodies overflow fault rules named fresh spread reuse refetch gap overflow_drop \
	overflow_late named_second confirm named_all straddle watch wrong_pass stale nest rejoin reset random soak
LBUF_RUN := +verilator+rand+reset+2 +verilator+seed+19

# Known issues of the RTL, as a comma-separated list of mismatch classes. A test whose only
# mismatches fall in these classes reports XFAIL and does not fail the target.
LBUF_KNOWN :=

.PHONY: test-lbuf test-lbuf-smoke
test-lbuf: $(LBUF_BUILD)/tb_lbuf/Vtb_lbuf
	@fail=0; for t in $(LBUF_TESTS); do \
	  timeout 300 $(LBUF_BUILD)/tb_lbuf/Vtb_lbuf +TEST=$$t +SEED=$$(( $$(printf %d "'$$t") + 300 )) $(LBUF_RUN) \
	    +KNOWN=$(LBUF_KNOWN) > $(LBUF_BUILD)/$$t.log 2>&1 || fail=1; \
	  grep -E '^(PASS|XFAIL|FAIL)' $(LBUF_BUILD)/$$t.log || { echo "FAIL lbuf.$$t: no verdict"; fail=1; }; \
	done; exit $$fail

$(LBUF_BUILD)/tb_lbuf/Vtb_lbuf: $(LBUF_RTL) $(LBUF_DV) rtl/include/hf_defs.vh dv/lbuf/tests.mk
	mkdir -p $(LBUF_BUILD)/tb_lbuf
	$(VERILATOR) $(UNIT_VFLAGS) --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
		--x-assign unique --x-initial unique -Irtl/include +define+HF_BUILD_E --top-module tb_lbuf \
		-Mdir $(LBUF_BUILD)/tb_lbuf -o Vtb_lbuf $(LBUF_RTL) $(LBUF_DV) > $(LBUF_BUILD)/tb_lbuf/build.log 2>&1 \
		|| (tail -n 40 $(LBUF_BUILD)/tb_lbuf/build.log; exit 1)

test-lbuf-smoke: $(LBUF_BUILD)/tb_lbuf_smoke/Vtb_lbuf_smoke
	$(LBUF_BUILD)/tb_lbuf_smoke/Vtb_lbuf_smoke +verilator+rand+reset+2 +verilator+seed+5

$(LBUF_BUILD)/tb_lbuf_smoke/Vtb_lbuf_smoke: dv/lbuf/tb_lbuf_smoke.sv dv/lbuf/hf_lbuf_checker.sv $(LBUF_RTL) rtl/include/hf_defs.vh
	mkdir -p $(LBUF_BUILD)
	$(VERILATOR) --binary --timing --assert --timescale 1ns/1ps -Wno-lint -Wno-style -Irtl/include \
		+define+HF_BUILD_E --x-assign unique --x-initial unique \
		--top-module tb_lbuf_smoke -Mdir $(LBUF_BUILD)/tb_lbuf_smoke -o Vtb_lbuf_smoke \
		dv/lbuf/tb_lbuf_smoke.sv dv/lbuf/hf_lbuf_checker.sv $(LBUF_RTL)

TESTS += test-lbuf test-lbuf-smoke
