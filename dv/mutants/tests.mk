MUT_RUN := dv/mutants/run.sh
MUT_CI_JOBS ?= 2

# every row of the table, as a report; not part of make test
.PHONY: mutants test-mutants
mutants:
	$(MUT_RUN) --jobs $(MUT_CI_JOBS)

test-mutants:
	$(MUT_RUN) --joined --jobs $(MUT_CI_JOBS)

TESTS += test-mutants

# single builds of test-bpu and test-dec, so that a row builds only the testbench that kills it
.PHONY: test-bpu-stub test-dec-decode test-dec-pdec
test-bpu-stub:
	mkdir -p $(BPU_BUILD)
	$(VERILATOR) $(BPU_VFLAGS) --top-module tb_bpu --Mdir $(BPU_BUILD)/stub -o tb_bpu \
	  $(BPU_CORE) dv/bpu/tb_bpu_stubs.sv $(BPU_TB) > $(BPU_BUILD)/build_stub.log
	$(BPU_BUILD)/stub/tb_bpu $(BPU_RUN)

test-dec-decode: $(DEC_BUILD)/tb_decode/tb_decode
	$(DEC_BUILD)/tb_decode/tb_decode +verilator+rand+reset+2

test-dec-pdec: $(DEC_BUILD)/tb_pdec/tb_pdec
	$(DEC_BUILD)/tb_pdec/tb_pdec +verilator+rand+reset+2 +verilator+seed+7
