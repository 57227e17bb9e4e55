MUT_RUN := dv/mutants/run.sh
MUT_CI_JOBS ?= 2

# build folder of each target's testbench under build/; a row starts from the baseline's copy
MUT_BUILD_MAP := test-bpu-stub=bpu/stub test-ctl=ctl/obj test-dec-decode=dec/tb_decode \
  test-dec-pdec=dec/tb_pdec test-fetch=fetch/tb_fetch test-ftq=pred/ftq test-ghist=pred/ghist \
  test-icache=icache test-itlb=itlb test-ghist-smoke=tage/ghist test-lbuf=lbuf/tb_lbuf \
  test-lbuf-exits=lbuf/tb_lbuf test-lbuf-random=lbuf/tb_lbuf

# every row of the table, as a report; not part of make test
.PHONY: mutants test-mutants
mutants:
	$(MUT_RUN) --jobs $(MUT_CI_JOBS) --build-map "$(MUT_BUILD_MAP)"

# the unit targets run first in the tree and stand for the baselines of the joined rows; the
# single-build targets below are parts of test-bpu and test-dec, and the single tests of test-lbuf
MUT_CI_BASE := test-bpu test-ctl test-fetch test-ftq test-ghist-smoke test-icache test-dec test-lbuf
test-mutants: $(MUT_CI_BASE)
	$(MUT_RUN) --joined --jobs $(MUT_CI_JOBS) --build-map "$(MUT_BUILD_MAP)" \
	  --base-passed "$(MUT_CI_BASE) test-bpu-stub test-dec-decode test-dec-pdec $(LBUF_SINGLE:%=test-lbuf-%)"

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

# single tests of test-lbuf, with the seed and arguments that test-lbuf gives them. They have no
# wall-clock limit of their own, so that a hang ends at the cycle watchdog or at the runner's limit.
LBUF_SINGLE := exits random
.PHONY: $(LBUF_SINGLE:%=test-lbuf-%)
$(LBUF_SINGLE:%=test-lbuf-%): test-lbuf-%: $(LBUF_BUILD)/tb_lbuf/Vtb_lbuf
	@$(LBUF_BUILD)/tb_lbuf/Vtb_lbuf +TEST=$* +SEED=$$(( $$(printf %d "'$*") + 300 )) $(LBUF_RUN) \
	  +KNOWN=$(LBUF_KNOWN) > $(LBUF_BUILD)/$*.log 2>&1; status=$$?; \
	grep -E '^(PASS|XFAIL|FAIL)' $(LBUF_BUILD)/$*.log \
	  || { grep -m 1 -E '%(Error|Fatal)' $(LBUF_BUILD)/$*.log; echo "FAIL lbuf.$*: no verdict"; status=1; }; \
	exit $$status
