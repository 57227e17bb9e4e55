BPU_BUILD := $(BUILD)/bpu
BPU_VFLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique -Irtl/include
BPU_RUN := +verilator+rand+reset+2 +verilator+seed+1
BPU_CORE := rtl/ram/hf_ram_1r1w.v rtl/hf_ubtb.v rtl/hf_btb.v $(wildcard rtl/hf_bpu*.v)
BPU_NEIGHBOURS := rtl/hf_ras.v $(wildcard rtl/hf_ghist*.v) \
  $(wildcard rtl/hf_tage*.v) $(wildcard rtl/hf_ittage*.v)
BPU_TB := dv/bpu/hf_bpu_checker.sv dv/ram/hf_array_power_checker.sv dv/bpu/tb_bpu.sv

# tb_bpu runs twice: with the timing stubs of tb_bpu_stubs.sv and with the real neighbours,
# the second with the read-during-write checker, whose binds name the real neighbours' arrays
.PHONY: test-bpu
test-bpu:
	mkdir -p $(BPU_BUILD)
	$(VERILATOR) $(BPU_VFLAGS) --top-module tb_bpu --Mdir $(BPU_BUILD)/stub -o tb_bpu \
	  $(BPU_CORE) dv/bpu/tb_bpu_stubs.sv $(BPU_TB) > $(BPU_BUILD)/build_stub.log
	$(BPU_BUILD)/stub/tb_bpu $(BPU_RUN)
	$(VERILATOR) $(BPU_VFLAGS) --top-module tb_bpu --Mdir $(BPU_BUILD)/real -o tb_bpu \
	  $(BPU_CORE) $(BPU_NEIGHBOURS) $(BPU_TB) dv/ram/hf_ram_rdw_checker.sv > $(BPU_BUILD)/build_real.log
	$(BPU_BUILD)/real/tb_bpu $(BPU_RUN)

TESTS += test-bpu

# the same two runs on build E, without ITTAGE in the real neighbours
BPU_E_NEIGHBOURS := rtl/hf_ras.v $(wildcard rtl/hf_ghist*.v) $(wildcard rtl/hf_tage*.v)

.PHONY: test-bpu-e
test-bpu-e:
	mkdir -p $(BPU_BUILD)_e
	$(VERILATOR) $(BPU_VFLAGS) +define+HF_BUILD_E --top-module tb_bpu --Mdir $(BPU_BUILD)_e/stub -o tb_bpu \
	  $(BPU_CORE) dv/bpu/tb_bpu_stubs.sv $(BPU_TB) > $(BPU_BUILD)_e/build_stub.log
	$(BPU_BUILD)_e/stub/tb_bpu $(BPU_RUN)
	$(VERILATOR) $(BPU_VFLAGS) +define+HF_BUILD_E --top-module tb_bpu --Mdir $(BPU_BUILD)_e/real -o tb_bpu \
	  $(BPU_CORE) $(BPU_E_NEIGHBOURS) $(BPU_TB) dv/ram/hf_ram_rdw_checker.sv > $(BPU_BUILD)_e/build_real.log
	$(BPU_BUILD)_e/real/tb_bpu $(BPU_RUN)

TESTS += test-bpu-e
