DEC_BUILD := $(BUILD)/dec
DEC_VFLAGS := --binary --timing -Irtl/include --x-assign unique --x-initial unique --assert -Wno-fatal
DEC_RTL := rtl/ram/hf_ram_1r1w.v rtl/hf_pdec.v rtl/hf_uopc.v rtl/hf_uopc_ibuf.v rtl/hf_uopc_queue.v rtl/hf_uopc_decode.v rtl/hf_uopc_decode_operand.v \
	rtl/hf_uopc_rvc.v rtl/hf_uopc_cache.v rtl/hf_uopc_fill.v rtl/hf_uopc_target.v rtl/hf_uopc_deliver.v
DEC_CHECKERS := dv/dec/hf_pdec_checker.sv dv/dec/hf_uopc_checker.sv dv/dec/hf_uopc_queue_checker.sv dv/dec/dec_bind.sv \
	dv/ram/hf_ram_rdw_checker.sv dv/uopc/hf_uopc_cache_checker.sv

.PHONY: test-dec
test-dec: $(DEC_BUILD)/tb_decode/tb_decode $(DEC_BUILD)/tb_pdec/tb_pdec
	$(DEC_BUILD)/tb_decode/tb_decode +verilator+rand+reset+2
	$(DEC_BUILD)/tb_pdec/tb_pdec +verilator+rand+reset+2 +verilator+seed+7

$(DEC_BUILD)/tb_decode/tb_decode: dv/dec/tb_decode.sv rtl/hf_uopc_decode.v rtl/hf_uopc_decode_operand.v rtl/hf_uopc_rvc.v rtl/include/hf_defs.vh rtl/include/hf_uopc_fmt.vh
	mkdir -p $(DEC_BUILD)
	$(VERILATOR) $(DEC_VFLAGS) --top-module tb_decode -Mdir $(DEC_BUILD)/tb_decode -o tb_decode \
		dv/dec/tb_decode.sv rtl/hf_uopc_decode.v rtl/hf_uopc_decode_operand.v rtl/hf_uopc_rvc.v

$(DEC_BUILD)/tb_pdec/tb_pdec: dv/dec/tb_pdec.sv $(DEC_RTL) $(DEC_CHECKERS) rtl/include/hf_defs.vh
	mkdir -p $(DEC_BUILD)
	$(VERILATOR) $(DEC_VFLAGS) --top-module tb_pdec -Mdir $(DEC_BUILD)/tb_pdec -o tb_pdec \
		dv/dec/tb_pdec.sv $(DEC_CHECKERS) $(DEC_RTL)

# Predecode of build E, with its eight-parcel windows. The testbench checks the record at the
# predecode port (TB_PDEC_RECORD) because hf_uopc does not run in E yet. test-pdec-record
# runs the same check in P, where the decoders confirm it.
PDEC_REC_DV := dv/dec/tb_pdec.sv dv/dec/hf_pdec_checker.sv

.PHONY: test-pdec-e test-pdec-record
test-pdec-e: $(DEC_BUILD)/tb_pdec_e/tb_pdec
	$(DEC_BUILD)/tb_pdec_e/tb_pdec +verilator+rand+reset+2 +verilator+seed+7

test-pdec-record: $(DEC_BUILD)/tb_pdec_record/tb_pdec
	$(DEC_BUILD)/tb_pdec_record/tb_pdec +verilator+rand+reset+2 +verilator+seed+7

$(DEC_BUILD)/tb_pdec_e/tb_pdec: $(PDEC_REC_DV) rtl/hf_pdec.v rtl/include/hf_defs.vh dv/dec/tests.mk
	mkdir -p $(DEC_BUILD)
	$(VERILATOR) $(DEC_VFLAGS) +define+HF_BUILD_E +define+TB_PDEC_RECORD --top-module tb_pdec \
		-Mdir $(DEC_BUILD)/tb_pdec_e -o tb_pdec $(PDEC_REC_DV) rtl/hf_pdec.v

$(DEC_BUILD)/tb_pdec_record/tb_pdec: $(PDEC_REC_DV) rtl/hf_pdec.v rtl/include/hf_defs.vh dv/dec/tests.mk
	mkdir -p $(DEC_BUILD)
	$(VERILATOR) $(DEC_VFLAGS) +define+TB_PDEC_RECORD --top-module tb_pdec \
		-Mdir $(DEC_BUILD)/tb_pdec_record -o tb_pdec $(PDEC_REC_DV) rtl/hf_pdec.v

# the decoders of build E, from the same testbench
.PHONY: test-dec-e
test-dec-e: $(DEC_BUILD)/tb_decode_e/tb_decode
	$(DEC_BUILD)/tb_decode_e/tb_decode +verilator+rand+reset+2

$(DEC_BUILD)/tb_decode_e/tb_decode: dv/dec/tb_decode.sv rtl/hf_uopc_decode.v rtl/hf_uopc_decode_operand.v rtl/hf_uopc_rvc.v rtl/include/hf_defs.vh rtl/include/hf_uopc_fmt.vh
	mkdir -p $(DEC_BUILD)
	$(VERILATOR) $(DEC_VFLAGS) +define+HF_BUILD_E --top-module tb_decode -Mdir $(DEC_BUILD)/tb_decode_e -o tb_decode \
		dv/dec/tb_decode.sv rtl/hf_uopc_decode.v rtl/hf_uopc_decode_operand.v rtl/hf_uopc_rvc.v

TESTS += test-dec test-dec-e test-pdec-e test-pdec-record
