PNR_DIR := $(abspath $(or $(BUILD),build)/pnr)

# A layout is named <build>-<module>: p and e lay out the module at full size
# from the file list of build P or E, pr and er at the reduced sizes of
# HF_LAYOUT_REDUCED. Modules whose sources use no size that differs between the
# builds are laid out once, from the file list of P.
PNR_P_LAYOUTS := p-hf_ctl p-hf_ubtb p-hf_ras p-hf_btb p-hf_ittage p-hf_bpu_f0 p-hf_bpu_redirect \
                 p-hf_bpu_sweep p-hf_tage_loop p-hf_tage_sc p-hf_tage_table p-hf_tage_train \
                 p-hf_tage_bim p-hf_tage_select pr-hf_ghist pr-hf_ftq p-hf_itlb p-hf_icache \
                 p-hf_prefetch p-hf_fetch_issue p-hf_fetch_track p-hf_pdec p-hf_uopc_decode \
                 p-hf_uopc_ibuf p-hf_uopc_queue pr-hf_uopc_cache p-hf_uopc_fill p-hf_uopc_deliver
PNR_E_LAYOUTS := e-hf_ctl e-hf_ubtb e-hf_btb e-hf_bpu_f0 e-hf_bpu_redirect e-hf_tage_loop \
                 e-hf_tage_sc e-hf_tage_table e-hf_tage_train e-hf_ghist er-hf_ftq e-hf_icache \
                 e-hf_fetch_issue e-hf_fetch_track e-hf_pdec e-hf_uopc_ibuf e-hf_uopc_queue \
                 e-hf_uopc_write_queue e-hf_uopc_deliver e-hf_lbuf_capture_lanes \
                 e-hf_lbuf_capture_rules
PNR_LAYOUTS ?= $(PNR_P_LAYOUTS) $(PNR_E_LAYOUTS)
PNR_JOBS ?= 2
PNR_CORES ?= 4
PNR_TIMEOUT ?= 4h

pnr_build = $(word 1,$(subst -, ,$(1)))
pnr_design = $(word 2,$(subst -, ,$(1)))
pnr_list = $(if $(filter e er,$(call pnr_build,$(1))),rtl/hf_ifu_e.f,rtl/hf_ifu_p.f)
pnr_reduced = $(if $(filter pr er,$(call pnr_build,$(1))),1)
PNR_ORFS = env TMPDIR=/tmp $(MAKE) --no-print-directory -j1 -C $(FLOW_HOME) \
           DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(PNR_DIR) NUM_CORES=$(PNR_CORES) \
           FLOW_VARIANT=$(1) DESIGN_NAME=$(call pnr_design,$(1)) \
           HF_FILE_LIST=$(call pnr_list,$(1)) HF_LAYOUT_REDUCED=$(call pnr_reduced,$(1))

PNR_HEADER = layout cells macros die_um wc_setup wc_hold bc_setup bc_hold drc_count unrouted \
             minutes peak_gb verdict worst_start worst_end

.PHONY: pnr

# The gate-level checks of the netlists of make synth are run after the
# layouts and give a row each. A check without a rule fails like one that ran.
PNR_GATE_CHECKS ?= gate-reset gate-top

# a failed layout does not stop the others, so the summary covers every layout
# and then fails on any missing row, negative slack, violation or open net
pnr:
	mkdir -p $(PNR_DIR)
	$(if $(PNR_LAYOUTS),-$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -j$(PNR_JOBS) -k \
	  $(PNR_LAYOUTS:%=pnr-%))
	@echo "$(strip $(PNR_HEADER))" > $(PNR_DIR)/summary.txt
	@for layout in $(PNR_LAYOUTS); do \
	  if [ -s $(PNR_DIR)/$$layout.row ]; then cat $(PNR_DIR)/$$layout.row; \
	  else echo "$$layout FAILED: $$(grep -h -m1 -E '^Error|\[ERROR|: error:|Command exited' \
	    $(PNR_DIR)/$$layout.log $(PNR_DIR)/$$layout.time 2>/dev/null | head -1)"; fi; \
	done >> $(PNR_DIR)/summary.txt
	@for check in $(PNR_GATE_CHECKS); do \
	  if $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) $$check > $(PNR_DIR)/$$check.log 2>&1; \
	  then echo "$$check met"; \
	  else echo "$$check FAILED: $$(tail -1 $(PNR_DIR)/$$check.log)"; fi; \
	done >> $(PNR_DIR)/summary.txt
	@cat $(PNR_DIR)/summary.txt
	@! grep -v '^layout ' $(PNR_DIR)/summary.txt | grep -q -v -E ' met( |$$)'

# Each layout runs the whole flow from a clean synthesis under its own variant
# and time limit. The row is written only when every stage finished and the
# check of the final database ran.
pnr-%:
	mkdir -p $(PNR_DIR)
	rm -f $(PNR_DIR)/$*.row $(PNR_DIR)/reports/asap7/$(call pnr_design,$*)/$*/hf_pnr_row.txt
	$(call PNR_ORFS,$*) clean_all > $(PNR_DIR)/$*.log 2>&1
	/usr/bin/time -v -o $(PNR_DIR)/$*.time timeout $(PNR_TIMEOUT) \
	  $(call PNR_ORFS,$*) finish >> $(PNR_DIR)/$*.log 2>&1
	$(call PNR_ORFS,$*) RUN_SCRIPT=$(CURDIR)/syn/pnr_check.tcl \
	  RUN_LOG_NAME_STEM=hf_pnr_check run >> $(PNR_DIR)/$*.log 2>&1
	python3 syn/pnr_row.py $* $(PNR_DIR)/reports/asap7/$(call pnr_design,$*)/$*/hf_pnr_row.txt \
	  $(PNR_DIR)/$*.time > $(PNR_DIR)/$*.row
	cat $(PNR_DIR)/$*.row
	grep -q ' met ' $(PNR_DIR)/$*.row
