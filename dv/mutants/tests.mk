MUT_RUN := dv/mutants/run.sh
MUT_CI_JOBS ?= 2

# build folder of each target's testbench under build/; a row starts from the baseline's copy
MUT_BUILD_MAP := test-bpu-stub=bpu/stub test-ctl=ctl/obj test-dec-decode=dec/tb_decode \
  test-dec-pdec=dec/tb_pdec test-fetch=fetch/tb_fetch test-ftq=pred/ftq test-ghist=pred/ghist \
  test-icache=icache test-itlb=itlb test-ghist-smoke=tage/ghist test-lbuf=lbuf/tb_lbuf

# every row of the table, as a report; not part of make test
.PHONY: mutants test-mutants
mutants:
	$(MUT_RUN) --jobs $(MUT_CI_JOBS) --build-map "$(MUT_BUILD_MAP)"

# the unit targets run first in the tree and stand for the baselines of the joined rows; the
# single-build targets below are parts of test-bpu and test-dec
MUT_CI_BASE := test-bpu test-ctl test-fetch test-ftq test-ghist-smoke test-icache test-dec
test-mutants: $(MUT_CI_BASE)
	$(MUT_RUN) --joined --jobs $(MUT_CI_JOBS) --build-map "$(MUT_BUILD_MAP)" \
	  --base-passed "$(MUT_CI_BASE) test-bpu-stub test-dec-decode test-dec-pdec"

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
