TAGE_BUILD := $(BUILD)/tage
TAGE_RTL := rtl/ram/hf_ram_1r1w.v rtl/hf_tage_bank.v rtl/hf_tage_table.v rtl/hf_tage_fwd.v rtl/hf_tage_train.v rtl/hf_tage_select.v \
	rtl/hf_tage_bim.v rtl/hf_tage_sc.v rtl/hf_tage_loop.v rtl/hf_tage.v dv/ram/hf_ram_rdw_checker.sv
TAGE_VFLAGS := --binary --timing --assert -Wno-fatal -Irtl/include -O2 \
	--x-assign unique --x-initial unique

.PHONY: test-tage-smoke
test-tage-smoke: $(TAGE_BUILD)/Vtb_hf_tage
	$(TAGE_BUILD)/Vtb_hf_tage +verilator+rand+reset+2 +verilator+seed+1

$(TAGE_BUILD)/Vtb_hf_tage: $(TAGE_RTL) dv/tage/hf_tage_checker.sv dv/tage/tb_hf_tage.sv rtl/include/hf_defs.vh
	mkdir -p $(TAGE_BUILD)
	$(VERILATOR) $(UNIT_VFLAGS) $(TAGE_VFLAGS) --Mdir $(TAGE_BUILD) --top-module tb_hf_tage \
		-o Vtb_hf_tage $(TAGE_RTL) dv/tage/hf_tage_checker.sv dv/tage/tb_hf_tage.sv

TESTS += test-tage-smoke

# corrector, loop predictor and ITTAGE against their own reference models
PRED_UNIT_VFLAGS := --binary --timing --assert -Wno-fatal -Irtl/include -O2 \
	--x-assign unique --x-initial unique
PRED_UNIT_RUN := +verilator+rand+reset+2 +verilator+seed+1
SC_RTL := rtl/ram/hf_ram_1r1w.v rtl/hf_tage_fwd.v rtl/hf_tage_sc.v dv/ram/hf_ram_rdw_checker.sv
LOOP_RTL := rtl/hf_tage_loop.v
ITTAGE_RTL := rtl/ram/hf_ram_1r1w.v rtl/hf_tage_bank.v rtl/hf_ittage_table.v rtl/hf_ittage.v \
	dv/ram/hf_ram_rdw_checker.sv

$(TAGE_BUILD)/sc/tb: $(SC_RTL) dv/tage/tb_hf_tage_sc.sv rtl/include/hf_defs.vh
	mkdir -p $(@D)
	$(VERILATOR) $(UNIT_VFLAGS) $(PRED_UNIT_VFLAGS) --Mdir $(@D) --top-module tb_hf_tage_sc -o tb \
		$(SC_RTL) dv/tage/tb_hf_tage_sc.sv > $(@D)/build.log

$(TAGE_BUILD)/loop/tb: $(LOOP_RTL) dv/tage/tb_hf_tage_loop.sv rtl/include/hf_defs.vh
	mkdir -p $(@D)
	$(VERILATOR) $(UNIT_VFLAGS) $(PRED_UNIT_VFLAGS) --Mdir $(@D) --top-module tb_hf_tage_loop -o tb \
		$(LOOP_RTL) dv/tage/tb_hf_tage_loop.sv > $(@D)/build.log

$(TAGE_BUILD)/ittage/tb: $(ITTAGE_RTL) dv/tage/hf_ittage_checker.sv dv/tage/tb_hf_ittage.sv \
		rtl/include/hf_defs.vh
	mkdir -p $(@D)
	$(VERILATOR) $(UNIT_VFLAGS) $(PRED_UNIT_VFLAGS) --Mdir $(@D) --top-module tb_hf_ittage -o tb \
		$(ITTAGE_RTL) dv/tage/hf_ittage_checker.sv dv/tage/tb_hf_ittage.sv > $(@D)/build.log

.PHONY: test-pred-units
test-pred-units: $(TAGE_BUILD)/sc/tb $(TAGE_BUILD)/loop/tb $(TAGE_BUILD)/ittage/tb
	$(TAGE_BUILD)/sc/tb $(PRED_UNIT_RUN) | tee $(TAGE_BUILD)/sc/run.log
	grep -q '^PASS' $(TAGE_BUILD)/sc/run.log
	$(TAGE_BUILD)/loop/tb $(PRED_UNIT_RUN) | tee $(TAGE_BUILD)/loop/run.log
	grep -q '^PASS' $(TAGE_BUILD)/loop/run.log
	$(TAGE_BUILD)/ittage/tb $(PRED_UNIT_RUN) | tee $(TAGE_BUILD)/ittage/run.log
	grep -q '^PASS' $(TAGE_BUILD)/ittage/run.log

TESTS += test-pred-units

# the same testbenches on the tables and corrector of build E
TAGE_E_BUILD := $(BUILD)/tage_e

.PHONY: test-tage-smoke-e
test-tage-smoke-e: $(TAGE_E_BUILD)/Vtb_hf_tage
	$(TAGE_E_BUILD)/Vtb_hf_tage +verilator+rand+reset+2 +verilator+seed+1

$(TAGE_E_BUILD)/Vtb_hf_tage: $(TAGE_RTL) dv/tage/hf_tage_checker.sv dv/tage/tb_hf_tage.sv rtl/include/hf_defs.vh
	mkdir -p $(TAGE_E_BUILD)
	$(VERILATOR) $(UNIT_VFLAGS) $(TAGE_VFLAGS) +define+HF_BUILD_E --Mdir $(TAGE_E_BUILD) \
		--top-module tb_hf_tage -o Vtb_hf_tage $(TAGE_RTL) dv/tage/hf_tage_checker.sv dv/tage/tb_hf_tage.sv

$(TAGE_E_BUILD)/sc/tb: $(SC_RTL) dv/tage/tb_hf_tage_sc.sv rtl/include/hf_defs.vh
	mkdir -p $(@D)
	$(VERILATOR) $(UNIT_VFLAGS) $(PRED_UNIT_VFLAGS) +define+HF_BUILD_E --Mdir $(@D) \
		--top-module tb_hf_tage_sc -o tb $(SC_RTL) dv/tage/tb_hf_tage_sc.sv > $(@D)/build.log

.PHONY: test-tage-sc-e
test-tage-sc-e: $(TAGE_E_BUILD)/sc/tb
	$(TAGE_E_BUILD)/sc/tb $(PRED_UNIT_RUN) | tee $(TAGE_E_BUILD)/sc/run.log
	grep -q '^PASS' $(TAGE_E_BUILD)/sc/run.log

TESTS += test-tage-smoke-e test-tage-sc-e

$(TAGE_E_BUILD)/loop/tb: $(LOOP_RTL) dv/tage/tb_hf_tage_loop.sv rtl/include/hf_defs.vh
	mkdir -p $(@D)
	$(VERILATOR) $(UNIT_VFLAGS) $(PRED_UNIT_VFLAGS) +define+HF_BUILD_E --Mdir $(@D) \
		--top-module tb_hf_tage_loop -o tb $(LOOP_RTL) dv/tage/tb_hf_tage_loop.sv > $(@D)/build.log

.PHONY: test-tage-loop-e
test-tage-loop-e: $(TAGE_E_BUILD)/loop/tb
	$(TAGE_E_BUILD)/loop/tb $(PRED_UNIT_RUN) | tee $(TAGE_E_BUILD)/loop/run.log
	grep -q '^PASS' $(TAGE_E_BUILD)/loop/run.log

TESTS += test-tage-loop-e
