PRED_BUILD := $(BUILD)/pred
PRED_PKG := dv/pred/hf_tlm_pkg.sv dv/ram/hf_ram_rdw_checker.sv
PRED_DEPS := $(PRED_PKG) $(wildcard dv/pred/*.svh) rtl/include/hf_defs.vh $(wildcard rtl/*.v) $(wildcard rtl/ram/*.v)
PRED_VFLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	--x-assign unique --x-initial unique -Irtl/include -Idv/pred -y rtl -y rtl/ram
PRED_RUN := +verilator+rand+reset+2 +verilator+seed+7 +verilator+error+limit+100000
PRED_SEEDS ?= 1 2

.PHONY: test-tage test-ghist test-ftq test-pred-models
TESTS += test-tage test-ghist test-ftq test-pred-models

$(PRED_BUILD)/tage/Vtb_tage: dv/pred/tb_tage.sv dv/pred/hf_tage_mon.sv $(PRED_DEPS)
	mkdir -p $(PRED_BUILD)
	$(VERILATOR) $(UNIT_VFLAGS) $(PRED_VFLAGS) --top-module tb_tage --Mdir $(@D) -o Vtb_tage \
		$(PRED_PKG) dv/pred/hf_tage_mon.sv dv/pred/tb_tage.sv rtl/hf_tage.v

$(PRED_BUILD)/ghist/Vtb_ghist: dv/pred/tb_ghist.sv $(PRED_DEPS)
	mkdir -p $(PRED_BUILD)
	$(VERILATOR) $(UNIT_VFLAGS) $(PRED_VFLAGS) --top-module tb_ghist --Mdir $(@D) -o Vtb_ghist \
		$(PRED_PKG) dv/pred/tb_ghist.sv rtl/hf_ghist.v

$(PRED_BUILD)/ftq/Vtb_ftq: dv/pred/tb_ftq.sv $(PRED_DEPS)
	mkdir -p $(PRED_BUILD)
	$(VERILATOR) $(UNIT_VFLAGS) $(PRED_VFLAGS) --top-module tb_ftq --Mdir $(@D) -o Vtb_ftq \
		$(PRED_PKG) dv/pred/tb_ftq.sv rtl/hf_ftq_train.v rtl/hf_ftq.v

test-tage: $(PRED_BUILD)/tage/Vtb_tage
	set -e; for seed in $(PRED_SEEDS); do $< +seed=$$seed $(PRED_RUN); done

test-ghist: $(PRED_BUILD)/ghist/Vtb_ghist
	set -e; for seed in $(PRED_SEEDS); do $< +seed=$$seed $(PRED_RUN); done

test-ftq: $(PRED_BUILD)/ftq/Vtb_ftq
	set -e; for seed in $(PRED_SEEDS); do $< +seed=$$seed $(PRED_RUN); done

$(PRED_BUILD)/models/Vtb_pred_models: dv/pred/tb_pred_models.sv $(PRED_PKG) $(wildcard dv/pred/*.svh)
	mkdir -p $(PRED_BUILD)
	$(VERILATOR) $(UNIT_VFLAGS) $(PRED_VFLAGS) --top-module tb_pred_models --Mdir $(@D) -o Vtb_pred_models \
		$(PRED_PKG) dv/pred/tb_pred_models.sv

# the same models compiled with the definitions of E
$(PRED_BUILD)/models_e/Vtb_pred_models: dv/pred/tb_pred_models.sv $(PRED_PKG) $(wildcard dv/pred/*.svh)
	mkdir -p $(PRED_BUILD)
	$(VERILATOR) $(UNIT_VFLAGS) $(PRED_VFLAGS) +define+HF_BUILD_E --top-module tb_pred_models \
		--Mdir $(@D) -o Vtb_pred_models $(PRED_PKG) dv/pred/tb_pred_models.sv

test-pred-models: $(PRED_BUILD)/models/Vtb_pred_models $(PRED_BUILD)/models_e/Vtb_pred_models
	$<
	$< +pred_build=E
	$(PRED_BUILD)/models_e/Vtb_pred_models
