ICACHE_BUILD := $(BUILD)/icache
ICACHE_RTL := rtl/ram/hf_ram_sp.v rtl/ram/hf_ram_1r1w.v rtl/hf_icache_mshr.v rtl/hf_icache.v
ICACHE_DV := dv/icache/hf_icache_if.sv dv/icache/hf_icache_tb_pkg.sv dv/fetch/hf_icache_checker.sv \
	dv/ram/hf_ram_rdw_checker.sv dv/icache/tb_icache.sv
ICACHE_TESTS := basic merge axi victim held prefetch error fence reset random
ICACHE_RUN := +verilator+rand+reset+2 +verilator+seed+11

# Known issues of the RTL. A test whose only mismatches fall in these classes reports XFAIL and
# does not fail the target; any other mismatch still does. None are open.
ICACHE_KNOWN :=

.PHONY: test-icache
test-icache: $(ICACHE_BUILD)/Vtb_icache
	@fail=0; for t in $(ICACHE_TESTS); do \
	  $(ICACHE_BUILD)/Vtb_icache +TEST=$$t +SEED=$$(( $$(printf %d "'$$t") + 100 )) $(ICACHE_RUN) \
	    +KNOWN=$(ICACHE_KNOWN) > $(ICACHE_BUILD)/$$t.log 2>&1 || fail=1; \
	  grep -E '^(PASS|XFAIL|FAIL)' $(ICACHE_BUILD)/$$t.log || { echo "FAIL icache.$$t: no verdict"; fail=1; }; \
	done; exit $$fail

$(ICACHE_BUILD)/Vtb_icache: $(ICACHE_RTL) $(ICACHE_DV) rtl/include/hf_defs.vh dv/icache/tests.mk
	mkdir -p $(ICACHE_BUILD)
	$(VERILATOR) $(UNIT_VFLAGS) --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
		--x-assign unique --x-initial unique -Irtl/include --top-module tb_icache \
		-Mdir $(ICACHE_BUILD) -o Vtb_icache $(ICACHE_RTL) $(ICACHE_DV) > $(ICACHE_BUILD)/build.log 2>&1 \
		|| (tail -n 40 $(ICACHE_BUILD)/build.log; exit 1)

TESTS += test-icache
