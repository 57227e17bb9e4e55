UOPC_BUILD := $(BUILD)/uopc
UOPC_RTL := rtl/ram/hf_ram_1r1w.v rtl/hf_uopc_cache.v dv/ram/hf_ram_rdw_checker.sv \
	dv/uopc/hf_uopc_cache_checker.sv

.PHONY: test-uopc
test-uopc: $(UOPC_BUILD)/tb_uopc_cache/Vtb_uopc_cache
	$(UOPC_BUILD)/tb_uopc_cache/Vtb_uopc_cache +verilator+rand+reset+2 +verilator+seed+17

$(UOPC_BUILD)/tb_uopc_cache/Vtb_uopc_cache: dv/uopc/tb_uopc_cache.sv $(UOPC_RTL) rtl/include/hf_defs.vh \
		rtl/include/hf_uc_set.vh
	mkdir -p $(UOPC_BUILD)
	$(VERILATOR) $(UNIT_VFLAGS) --binary --timing --assert --timescale 1ns/1ps -Wno-lint -Wno-style -Irtl/include \
		--x-assign unique --x-initial unique \
		--top-module tb_uopc_cache -Mdir $(UOPC_BUILD)/tb_uopc_cache -o Vtb_uopc_cache \
		dv/uopc/tb_uopc_cache.sv $(UOPC_RTL)

TESTS += test-uopc

# hf_uopc of build E with its loop buffer, under the decode and loop-buffer checkers
UOPC_E_RTL := rtl/ram/hf_ram_1r1w.v rtl/hf_uopc_rvc.v rtl/hf_uopc_decode_operand.v rtl/hf_uopc_decode.v \
	rtl/hf_uopc_ibuf.v rtl/hf_uopc_queue.v rtl/hf_uopc_target.v rtl/hf_uopc_deliver.v rtl/hf_uopc_write_queue.v \
	rtl/hf_lbuf_capture_lanes.v rtl/hf_lbuf_capture_rules.v rtl/hf_lbuf_capture.v rtl/hf_lbuf.v rtl/hf_uopc.v
UOPC_E_DV := dv/uopc/tb_uopc_e.sv dv/dec/hf_uopc_checker.sv dv/dec/hf_uopc_queue_checker.sv \
	dv/dec/hf_write_queue_checker.sv dv/lbuf/hf_lbuf_checker.sv

.PHONY: test-uopc-e
test-uopc-e: $(UOPC_BUILD)/tb_uopc_e/Vtb_uopc_e
	$(UOPC_BUILD)/tb_uopc_e/Vtb_uopc_e +verilator+rand+reset+2 +verilator+seed+23 | tee $(UOPC_BUILD)/tb_uopc_e.log
	@grep -q '^PASS tb_uopc_e' $(UOPC_BUILD)/tb_uopc_e.log

$(UOPC_BUILD)/tb_uopc_e/Vtb_uopc_e: $(UOPC_E_DV) $(UOPC_E_RTL) dv/uopc/hf_uopc_tb.svh rtl/include/hf_defs.vh \
		dv/uopc/tests.mk
	mkdir -p $(UOPC_BUILD)
	$(VERILATOR) $(UNIT_VFLAGS) --binary --timing --assert --timescale 1ns/1ps -Wno-lint -Wno-style -Irtl/include \
		-Idv/uopc +define+HF_BUILD_E --x-assign unique --x-initial unique \
		--top-module tb_uopc_e -Mdir $(UOPC_BUILD)/tb_uopc_e -o Vtb_uopc_e \
		$(UOPC_E_DV) $(UOPC_E_RTL)

TESTS += test-uopc-e

# hf_uopc of build P with the micro-op cache, under the decode checkers
UOPC_P_RTL := rtl/ram/hf_ram_1r1w.v rtl/hf_uopc_rvc.v rtl/hf_uopc_decode_operand.v rtl/hf_uopc_decode.v \
	rtl/hf_uopc_ibuf.v rtl/hf_uopc_queue.v rtl/hf_uopc_target.v rtl/hf_uopc_deliver.v rtl/hf_uopc_fill.v \
	rtl/hf_uopc_cache.v rtl/hf_uopc.v
UOPC_P_DV := dv/uopc/tb_uopc_p.sv dv/dec/hf_uopc_checker.sv dv/dec/hf_uopc_queue_checker.sv \
	dv/ram/hf_ram_rdw_checker.sv dv/uopc/hf_uopc_cache_checker.sv

.PHONY: test-uopc-p
test-uopc-p: $(UOPC_BUILD)/tb_uopc_p/Vtb_uopc_p
	$(UOPC_BUILD)/tb_uopc_p/Vtb_uopc_p +verilator+rand+reset+2 +verilator+seed+29 | tee $(UOPC_BUILD)/tb_uopc_p.log
	@grep -q '^PASS tb_uopc_p' $(UOPC_BUILD)/tb_uopc_p.log

$(UOPC_BUILD)/tb_uopc_p/Vtb_uopc_p: $(UOPC_P_DV) $(UOPC_P_RTL) dv/uopc/hf_uopc_tb.svh rtl/include/hf_defs.vh \
		rtl/include/hf_uc_set.vh dv/uopc/tests.mk
	mkdir -p $(UOPC_BUILD)
	$(VERILATOR) $(UNIT_VFLAGS) --binary --timing --assert --timescale 1ns/1ps -Wno-lint -Wno-style -Irtl/include \
		-Idv/uopc --x-assign unique --x-initial unique \
		--top-module tb_uopc_p -Mdir $(UOPC_BUILD)/tb_uopc_p -o Vtb_uopc_p \
		$(UOPC_P_DV) $(UOPC_P_RTL)

TESTS += test-uopc-p
