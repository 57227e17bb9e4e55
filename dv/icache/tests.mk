ICACHE_BUILD := $(BUILD)/icache
ICACHE_E_BUILD := $(BUILD)/icache_e
ICACHE_RTL := rtl/ram/hf_ram_sp.v rtl/ram/hf_ram_1r1w.v rtl/hf_icache_mshr.v rtl/hf_icache.v
ICACHE_DV := dv/icache/hf_icache_if.sv dv/icache/hf_icache_tb_pkg.sv dv/fetch/hf_icache_checker.sv \
	dv/ram/hf_ram_rdw_checker.sv dv/icache/tb_icache.sv
ICACHE_TESTS := basic merge axi victim held prefetch error fence reset random protect
ICACHE_RUN := +verilator+rand+reset+2 +verilator+seed+11

# Known issues of the RTL. A test whose only mismatches fall in these classes reports XFAIL and
# does not fail the target; any other mismatch still does. None are open.
ICACHE_KNOWN :=

# $(1) build folder, $(2) test name prefix
define ICACHE_RUN_ALL
	@fail=0; for t in $(ICACHE_TESTS); do \
	  $(1)/Vtb_icache +TEST=$$t +SEED=$$(( $$(printf %d "'$$t") + 100 )) $(ICACHE_RUN) \
	    +KNOWN=$(ICACHE_KNOWN) > $(1)/$$t.log 2>&1 || fail=1; \
	  grep -E '^(PASS|XFAIL|FAIL)' $(1)/$$t.log || { echo "FAIL $(2).$$t: no verdict"; fail=1; }; \
	done; exit $$fail
endef

# $(1) build folder, $(2) extra Verilator options
define ICACHE_BUILD_TB
	mkdir -p $(1)
	$(VERILATOR) $(UNIT_VFLAGS) --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
		--x-assign unique --x-initial unique -Irtl/include $(2) --top-module tb_icache \
		-Mdir $(1) -o Vtb_icache $(ICACHE_RTL) $(ICACHE_DV) > $(1)/build.log 2>&1 \
		|| (tail -n 40 $(1)/build.log; exit 1)
endef

.PHONY: test-icache test-icache-e
test-icache: $(ICACHE_BUILD)/Vtb_icache
	$(call ICACHE_RUN_ALL,$(ICACHE_BUILD),icache)

# build E: 128 sets and 16-byte windows, four windows a line
test-icache-e: $(ICACHE_E_BUILD)/Vtb_icache
	$(call ICACHE_RUN_ALL,$(ICACHE_E_BUILD),icache_e)

$(ICACHE_BUILD)/Vtb_icache: $(ICACHE_RTL) $(ICACHE_DV) rtl/include/hf_defs.vh dv/icache/tests.mk
	$(call ICACHE_BUILD_TB,$(ICACHE_BUILD),)

$(ICACHE_E_BUILD)/Vtb_icache: $(ICACHE_RTL) $(ICACHE_DV) rtl/include/hf_defs.vh dv/icache/tests.mk
	$(call ICACHE_BUILD_TB,$(ICACHE_E_BUILD),+define+HF_BUILD_E)

TESTS += test-icache test-icache-e
