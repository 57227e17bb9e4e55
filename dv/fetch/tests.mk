FETCH_BUILD := $(BUILD)/fetch
FETCH_RTL := rtl/ram/hf_ram_sp.v rtl/hf_itlb.v rtl/hf_icache_mshr.v rtl/hf_icache.v rtl/hf_prefetch.v rtl/hf_fetch_outq.v rtl/hf_fetch_waypred.v rtl/hf_fetch_buffer.v rtl/hf_fetch_issue.v rtl/hf_fetch_if2.v rtl/hf_fetch_track.v rtl/hf_fetch.v
FETCH_CHECKERS := dv/fetch/hf_icache_checker.sv dv/fetch/hf_itlb_checker.sv dv/fetch/hf_refill_checker.sv \
	dv/fetch/hf_prefetch_checker.sv dv/fetch/hf_outq_checker.sv dv/fetch/hf_buffer_checker.sv \
	dv/fetch/hf_hold_checker.sv dv/fetch/hf_convert_checker.sv dv/fetch/hf_fetch_bind.sv \
	dv/ram/hf_ram_rdw_checker.sv
FETCH_DV := $(FETCH_CHECKERS) dv/fetch/tb_fetch.sv

.PHONY: test-fetch
test-fetch: $(FETCH_BUILD)/tb_fetch/Vtb_fetch
	$(FETCH_BUILD)/tb_fetch/Vtb_fetch +verilator+rand+reset+2 +verilator+seed+7

$(FETCH_BUILD)/tb_fetch/Vtb_fetch: $(FETCH_RTL) $(FETCH_DV) rtl/include/hf_defs.vh dv/fetch/tests.mk
	mkdir -p $(FETCH_BUILD)
	$(VERILATOR) $(UNIT_VFLAGS) --binary --timing --assert --timescale 1ns/1ps -Wno-lint -Wno-style -Irtl/include \
		--x-assign unique --x-initial unique \
		--top-module tb_fetch -Mdir $(FETCH_BUILD)/tb_fetch -o Vtb_fetch \
		$(FETCH_RTL) $(FETCH_DV)

# Build E. It stays out of TESTS until hf_fetch drives the icache with VA[12:6] and
# VA[5:4], the set and window of E.
.PHONY: test-fetch-e
test-fetch-e: $(FETCH_BUILD)/tb_fetch_e/Vtb_fetch
	$(FETCH_BUILD)/tb_fetch_e/Vtb_fetch +verilator+rand+reset+2 +verilator+seed+7

$(FETCH_BUILD)/tb_fetch_e/Vtb_fetch: $(FETCH_RTL) $(FETCH_DV) rtl/include/hf_defs.vh dv/fetch/tests.mk
	mkdir -p $(FETCH_BUILD)
	$(VERILATOR) $(UNIT_VFLAGS) --binary --timing --assert --timescale 1ns/1ps -Wno-lint -Wno-style -Irtl/include \
		--x-assign unique --x-initial unique +define+HF_BUILD_E \
		--top-module tb_fetch -Mdir $(FETCH_BUILD)/tb_fetch_e -o Vtb_fetch \
		$(FETCH_RTL) $(FETCH_DV)

TESTS += test-fetch

# loop-buffer lookup, record index kept by the fetch buffer, build E
FETCH_LB_BUILD := $(BUILD)/fetch_lb_e

.PHONY: test-fetch-lb-e
test-fetch-lb-e: $(FETCH_LB_BUILD)/Vtb_fetch_lb
	$(FETCH_LB_BUILD)/Vtb_fetch_lb +verilator+rand+reset+2 +verilator+seed+5

$(FETCH_LB_BUILD)/Vtb_fetch_lb: $(FETCH_RTL) $(FETCH_CHECKERS) dv/fetch/tb_fetch_lb.sv rtl/include/hf_defs.vh \
		dv/fetch/tests.mk
	mkdir -p $(FETCH_LB_BUILD)
	$(VERILATOR) $(UNIT_VFLAGS) --binary --timing --assert --timescale 1ns/1ps -Wno-lint -Wno-style \
		-Irtl/include +define+HF_BUILD_E --x-assign unique --x-initial unique \
		--top-module tb_fetch_lb -Mdir $(FETCH_LB_BUILD) -o Vtb_fetch_lb \
		$(FETCH_RTL) $(FETCH_CHECKERS) dv/fetch/tb_fetch_lb.sv

TESTS += test-fetch-lb-e
