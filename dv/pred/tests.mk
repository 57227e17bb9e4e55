PRED_BUILD := $(BUILD)/pred
PRED_PKG := dv/pred/hf_tlm_pkg.sv dv/ram/hf_ram_rdw_checker.sv
PRED_DEPS := $(PRED_PKG) $(wildcard dv/pred/*.svh) rtl/include/hf_defs.vh $(wildcard rtl/*.v) $(wildcard rtl/ram/*.v)
PRED_VFLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	--x-assign unique --x-initial unique -Irtl/include -Idv/pred -y rtl -y rtl/ram
PRED_RUN := +verilator+rand+reset+2 +verilator+seed+7 +verilator+error+limit+100000
PRED_SEEDS ?= 1 2
# seeds 4 to 10 failed while restarts and discarded blocks could shift bits into the history
GHIST_SEEDS ?= 1 2 4 5 6 8 9 10

.PHONY: test-tage test-ghist test-ftq test-pred-models
TESTS += test-tage test-ghist test-ftq test-pred-models

$(PRED_BUILD)/tage/Vtb_tage: dv/pred/tb_tage.sv dv/pred/hf_tage_mon.sv $(PRED_DEPS)
	mkdir -p $(PRED_BUILD)
	$(VERILATOR) $(UNIT_VFLAGS) $(PRED_VFLAGS) --top-module tb_tage --Mdir $(@D) -o Vtb_tage \
		$(PRED_PKG) dv/pred/hf_tage_mon.sv dv/pred/tb_tage.sv rtl/hf_tage.v

$(PRED_BUILD)/ghist/Vtb_ghist: dv/pred/tb_ghist.sv dv/ghist/hf_ghist_checker.sv $(PRED_DEPS)
	mkdir -p $(PRED_BUILD)
	$(VERILATOR) $(UNIT_VFLAGS) $(PRED_VFLAGS) --top-module tb_ghist --Mdir $(@D) -o Vtb_ghist \
		$(PRED_PKG) dv/ghist/hf_ghist_checker.sv dv/pred/tb_ghist.sv rtl/hf_ghist.v

$(PRED_BUILD)/ftq/Vtb_ftq: dv/pred/tb_ftq.sv $(PRED_DEPS)
	mkdir -p $(PRED_BUILD)
	$(VERILATOR) $(UNIT_VFLAGS) $(PRED_VFLAGS) --top-module tb_ftq --Mdir $(@D) -o Vtb_ftq \
		$(PRED_PKG) dv/pred/tb_ftq.sv rtl/hf_ftq_train.v rtl/hf_ftq.v

test-tage: $(PRED_BUILD)/tage/Vtb_tage
	set -e; for seed in $(PRED_SEEDS); do $< +seed=$$seed $(PRED_RUN); done

# hf_tage and its monitor at the sizes of E
$(PRED_BUILD)/tage_e/Vtb_tage: dv/pred/tb_tage.sv dv/pred/hf_tage_mon.sv $(PRED_DEPS)
	mkdir -p $(PRED_BUILD)
	$(VERILATOR) $(UNIT_VFLAGS) $(PRED_VFLAGS) +define+HF_BUILD_E --top-module tb_tage --Mdir $(@D) \
		-o Vtb_tage $(PRED_PKG) dv/pred/hf_tage_mon.sv dv/pred/tb_tage.sv rtl/hf_tage.v

.PHONY: test-tage-e
TESTS += test-tage-e
test-tage-e: $(PRED_BUILD)/tage_e/Vtb_tage
	set -e; for seed in $(PRED_SEEDS); do $< +seed=$$seed $(PRED_RUN); done

test-ghist: $(PRED_BUILD)/ghist/Vtb_ghist
	set -e; for seed in $(GHIST_SEEDS); do $< +seed=$$seed $(PRED_RUN); done

# hf_ghist with E's 256-bit buffer, four tables and 8-bit index folds
$(PRED_BUILD)/ghist_e/Vtb_ghist: dv/pred/tb_ghist.sv dv/ghist/hf_ghist_checker.sv $(PRED_DEPS)
	mkdir -p $(PRED_BUILD)
	$(VERILATOR) $(UNIT_VFLAGS) $(PRED_VFLAGS) +define+HF_BUILD_E --top-module tb_ghist --Mdir $(@D) \
		-o Vtb_ghist $(PRED_PKG) dv/ghist/hf_ghist_checker.sv dv/pred/tb_ghist.sv rtl/hf_ghist.v

.PHONY: test-ghist-e
TESTS += test-ghist-e
test-ghist-e: $(PRED_BUILD)/ghist_e/Vtb_ghist
	set -e; for seed in $(GHIST_SEEDS); do $< +seed=$$seed $(PRED_RUN); done

test-ftq: $(PRED_BUILD)/ftq/Vtb_ftq
	set -e; for seed in $(PRED_SEEDS); do $< +seed=$$seed $(PRED_RUN); done

$(PRED_BUILD)/models/Vtb_pred_models: dv/pred/tb_pred_models.sv $(PRED_PKG) $(wildcard dv/pred/*.svh) \
		rtl/include/hf_defs.vh
	mkdir -p $(PRED_BUILD)
	$(VERILATOR) $(UNIT_VFLAGS) $(PRED_VFLAGS) --top-module tb_pred_models --Mdir $(@D) -o Vtb_pred_models \
		$(PRED_PKG) dv/pred/tb_pred_models.sv

# the same models compiled with the definitions of E
$(PRED_BUILD)/models_e/Vtb_pred_models: dv/pred/tb_pred_models.sv $(PRED_PKG) $(wildcard dv/pred/*.svh) \
		rtl/include/hf_defs.vh
	mkdir -p $(PRED_BUILD)
	$(VERILATOR) $(UNIT_VFLAGS) $(PRED_VFLAGS) +define+HF_BUILD_E --top-module tb_pred_models \
		--Mdir $(@D) -o Vtb_pred_models $(PRED_PKG) dv/pred/tb_pred_models.sv

test-pred-models: $(PRED_BUILD)/models/Vtb_pred_models $(PRED_BUILD)/models_e/Vtb_pred_models
	$<
	$< +pred_build=E
	$(PRED_BUILD)/models_e/Vtb_pred_models

# TAGE-SC-L of the models against a same-storage gshare on the branch kernels, with every
# branch known and trained at once; build P is printed beside E as the calibration against the
# top-level figure of P
PRED_TRACE_VFLAGS := --binary -O3 -Wno-fatal -Wno-lint -Wno-style -Irtl/include -Idv/pred
PRED_TRACE_SRC := dv/pred/hf_tlm_pkg.sv dv/pred/tb_pred_trace.sv
PRED_TRACE_DEPS := $(PRED_TRACE_SRC) $(wildcard dv/pred/*.svh) rtl/include/hf_defs.vh

.PHONY: test-pred-gshare
TESTS += test-pred-gshare

$(PRED_BUILD)/trace_p/Vtb_pred_trace: $(PRED_TRACE_DEPS)
	mkdir -p $(@D)
	$(VERILATOR) $(UNIT_VFLAGS) $(PRED_TRACE_VFLAGS) --top-module tb_pred_trace --Mdir $(@D) \
		-o Vtb_pred_trace $(PRED_TRACE_SRC) > $(@D)/build.log 2>&1 || { tail -20 $(@D)/build.log; exit 1; }

$(PRED_BUILD)/trace_e/Vtb_pred_trace: $(PRED_TRACE_DEPS)
	mkdir -p $(@D)
	$(VERILATOR) $(UNIT_VFLAGS) $(PRED_TRACE_VFLAGS) +define+HF_BUILD_E --top-module tb_pred_trace \
		--Mdir $(@D) -o Vtb_pred_trace $(PRED_TRACE_SRC) > $(@D)/build.log 2>&1 \
		|| { tail -20 $(@D)/build.log; exit 1; }

test-pred-gshare: $(PRED_BUILD)/trace_p/Vtb_pred_trace $(PRED_BUILD)/trace_e/Vtb_pred_trace \
		$(PROGS_BRANCH:%=$(PROGS_OUT)/%.trace)
	set -e; for b in p e; do for p in $(PROGS_BRANCH); do \
		$(PRED_BUILD)/trace_$$b/Vtb_pred_trace +trace=$(PROGS_OUT)/$$p.trace +name=$$p; done; done \
		| tee $(PRED_BUILD)/gshare.log | grep '^TRACE'
	awk '/^RESULT/ { runs[$$3]++; tage[$$3] += $$5; gsh[$$3] += $$6 } \
		END { for (b in runs) if (runs[b] != $(words $(PROGS_BRANCH)) || gsh[b] == 0) { print "test-pred-gshare: build " b " not measured"; exit 1 } \
		if (runs["P"] == 0 || runs["E"] == 0) { print "test-pred-gshare: a build is missing"; exit 1 } \
		printf "  model of P, TAGE-SC-L conditional mispredicts vs same-storage gshare: %d / %d = %.1f%%\n", tage["P"], gsh["P"], 100 * tage["P"] / gsh["P"]; \
		printf "  model of E, TAGE-SC-L conditional mispredicts vs same-storage gshare: %d / %d = %.1f%% (target at most 60%%) %s\n", \
			tage["E"], gsh["E"], 100 * tage["E"] / gsh["E"], tage["E"] <= 0.6 * gsh["E"] ? "met" : "missed" }' \
		$(PRED_BUILD)/gshare.log

# hf_btb sets and tags against the model, in the build of the definitions and in E
$(PRED_BUILD)/btb_index/Vtb_btb_index: dv/pred/tb_btb_index.sv dv/pred/hf_btb_mon.sv $(PRED_DEPS)
	mkdir -p $(PRED_BUILD)
	$(VERILATOR) $(UNIT_VFLAGS) $(PRED_VFLAGS) --top-module tb_btb_index --Mdir $(@D) -o Vtb_btb_index \
		$(PRED_PKG) dv/pred/hf_btb_mon.sv dv/pred/tb_btb_index.sv rtl/hf_btb.v

$(PRED_BUILD)/btb_index_e/Vtb_btb_index: dv/pred/tb_btb_index.sv dv/pred/hf_btb_mon.sv $(PRED_DEPS)
	mkdir -p $(PRED_BUILD)
	$(VERILATOR) $(UNIT_VFLAGS) $(PRED_VFLAGS) +define+HF_BUILD_E --top-module tb_btb_index --Mdir $(@D) \
		-o Vtb_btb_index $(PRED_PKG) dv/pred/hf_btb_mon.sv dv/pred/tb_btb_index.sv rtl/hf_btb.v

.PHONY: test-btb-index
TESTS += test-btb-index
test-btb-index: $(PRED_BUILD)/btb_index/Vtb_btb_index $(PRED_BUILD)/btb_index_e/Vtb_btb_index
	$(PRED_BUILD)/btb_index/Vtb_btb_index $(PRED_RUN)
	$(PRED_BUILD)/btb_index_e/Vtb_btb_index $(PRED_RUN)

# direction-rule options of the model on the branch kernels in E, one row per option set; the
# first row is the specified predictor, and every row is an option of the trace testbench
PRED_RULES_E := specified \
	alloc_random/+alloc_rule=1 alloc_two/+alloc_rule=2 alloc_throttle/+alloc_throttle=1 \
	alloc_throttle_half/+alloc_throttle=2 alt_train/+alt_train use_alt_by_table/+use_alt_by_table \
	no_path/+no_path bim_shared/+bim_shared loop_never/+loop_off loop_conf7/+loop_conf=7 \
	loop_gate/+loop_gate sc_tage_weight1/+sc_tage_weight=1 sc_tage_weight2/+sc_tage_weight=2 \
	sc_tage_weight4/+sc_tage_weight=4 sc_tage_weight8/+sc_tage_weight=8 sc_weak_only/+sc_weak_only \
	sc_theta8/+sc_theta=8 sc_theta16/+sc_theta=16 sc_theta64/+sc_theta=64 \
	sc_conf_in_bias/+sc_conf_in_bias sc_double_rows/+sc_double_rows sc_local/+sc_local \
	two_weak/+alloc_rule=2,+sc_weak_only two_theta16/+alloc_rule=2,+sc_theta=16 \
	two_weak_theta16/+alloc_rule=2,+sc_weak_only,+sc_theta=16 \
	two_weak_theta16_gate/+alloc_rule=2,+sc_weak_only,+sc_theta=16,+loop_gate \
	two_weak_theta16_local/+alloc_rule=2,+sc_weak_only,+sc_theta=16,+sc_local \
	two_weak_theta16_double/+alloc_rule=2,+sc_weak_only,+sc_theta=16,+sc_double_rows

.PHONY: pred-rules-e
pred-rules-e: $(PRED_BUILD)/trace_e/Vtb_pred_trace $(PROGS_BRANCH:%=$(PROGS_OUT)/%.trace)
	set -e; for row in $(PRED_RULES_E); do \
		label=$${row%%/*}; args=$$(echo "$${row#$$label}" | sed 's#^/##; s#,# #g'); \
		for p in $(PROGS_BRANCH); do \
			$< +trace=$(PROGS_OUT)/$$p.trace +name=$$p $$args | grep '^RESULT' | sed "s#^#$$label #"; \
		done; \
	done > $(PRED_BUILD)/rules_e.log
	awk '{ rows[$$1] += 0; if (!($$1 in order)) { order[$$1] = ++n; names[n] = $$1 } \
		tage[$$1] += $$6; gsh[$$1] += $$7; runs[$$1]++; detail[$$1] = detail[$$1] sprintf(" %s %d/%d", $$3, $$6, $$7) } \
		END { if (n == 0) { print "pred-rules-e: no result"; exit 1 } \
		for (i = 1; i <= n; i++) { r = names[i]; if (runs[r] != $(words $(PROGS_BRANCH)) || gsh[r] == 0) { print "pred-rules-e: " r " not measured"; exit 1 } \
		printf "  %-28s %6d / %6d = %5.1f%%%s\n", r, tage[r], gsh[r], 100 * tage[r] / gsh[r], detail[r] } }' \
		$(PRED_BUILD)/rules_e.log
