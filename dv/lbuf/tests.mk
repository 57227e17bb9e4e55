LBUF_BUILD := $(BUILD)/lbuf
LBUF_RTL := rtl/ram/hf_ram_1r1w.v rtl/hf_lbuf_capture.v rtl/hf_lbuf.v

.PHONY: test-lbuf-smoke
test-lbuf-smoke: $(LBUF_BUILD)/tb_lbuf_smoke/Vtb_lbuf_smoke
	$(LBUF_BUILD)/tb_lbuf_smoke/Vtb_lbuf_smoke +verilator+rand+reset+2 +verilator+seed+5

$(LBUF_BUILD)/tb_lbuf_smoke/Vtb_lbuf_smoke: dv/lbuf/tb_lbuf_smoke.sv dv/lbuf/hf_lbuf_checker.sv $(LBUF_RTL) rtl/include/hf_defs.vh
	mkdir -p $(LBUF_BUILD)
	$(VERILATOR) --binary --timing --assert --timescale 1ns/1ps -Wno-lint -Wno-style -Irtl/include \
		+define+HF_BUILD_E --x-assign unique --x-initial unique \
		--top-module tb_lbuf_smoke -Mdir $(LBUF_BUILD)/tb_lbuf_smoke -o Vtb_lbuf_smoke \
		dv/lbuf/tb_lbuf_smoke.sv dv/lbuf/hf_lbuf_checker.sv $(LBUF_RTL)

TESTS += test-lbuf-smoke
