FLOW_HOME ?= /opt/orfs/flow
SYN_DIR := $(abspath $(or $(BUILD),build)/syn)
SYN_UNITS ?= hf_bpu hf_tage hf_ghist hf_ftq hf_fetch hf_pdec hf_uopc hf_uopc_cache hf_uopc_fill \
              hf_uopc_deliver hf_ctl
SYN_DESIGNS := hf_ifu $(SYN_UNITS)
# the flow's multi-target netlist rule runs synthesis twice under -j
SYN_ORFS = TMPDIR=/tmp $(MAKE) --no-print-directory -j1 -C $(FLOW_HOME) \
           DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(SYN_DIR)

.PHONY: synth synth-units synth-e

SYN_HEADER = build design cells macros wc_setup_wns wc_setup_tns wc_hold_wns wc_hold_tns \
             bc_setup_wns bc_setup_tns bc_hold_wns bc_hold_tns wc_reset_setup wc_reset_hold \
             bc_reset_setup bc_reset_hold

# Build E runs under the flow variant e, beside the P runs of the same module.
# synth-e-hf_ifu is the E variant of synth-hf_ifu.
SYN_E_RUN ?= hf_ifu hf_bpu hf_tage hf_ghist hf_ftq hf_fetch hf_pdec hf_uopc hf_lbuf \
             hf_uopc_deliver hf_ctl

# Each design writes its summary row apart, and a missing row names the first
# error of its log. $(1) is the build, $(2) the designs, $(3) the flow variant
# and $(4) the log suffix.
define syn_rows
for design in $(2); do \
  row=$(SYN_DIR)/reports/asap7/$$design/$(3)/hf_summary.txt; \
  if [ -s $$row ]; then sed '1s/^/$(1) /' $$row; \
  else echo "$(1) $$design FAILED: $$(grep -m1 -E '^Error|\[ERROR|: error:' $(SYN_DIR)/$$design$(4).log)"; fi; \
done
endef

# At most two runs at once to bound memory use, and a failed design does not
# stop the others, so the summary covers every design of both builds and then
# fails on any missing result or negative slack. The whole design of P runs
# first because it takes longest.
synth: SYN_P_RUN := $(SYN_DESIGNS)
synth: SYN_E_DESIGNS := $(SYN_E_RUN)
synth-units: SYN_P_RUN := $(SYN_UNITS)
synth-e: SYN_E_DESIGNS := $(SYN_E_RUN)
synth synth-units synth-e:
	mkdir -p $(SYN_DIR)
	-$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -j2 -k \
	  $(SYN_P_RUN:%=synth-%) $(SYN_E_DESIGNS:%=synth-e-%)
	@echo "$(strip $(SYN_HEADER))" > $(SYN_DIR)/summary.txt
	@$(call syn_rows,P,$(SYN_P_RUN),base,) >> $(SYN_DIR)/summary.txt
	@$(call syn_rows,E,$(SYN_E_DESIGNS),e,_e) >> $(SYN_DIR)/summary.txt
	@cat $(SYN_DIR)/summary.txt
	@! grep -q -E -e ' FAILED' -e '^[PE] hf_.* -[0-9]' $(SYN_DIR)/summary.txt

SYN_ORFS_E = $(SYN_ORFS) FLOW_VARIANT=e HF_FILE_LIST=rtl/hf_ifu_e.f

synth-e-hf_%:
	mkdir -p $(SYN_DIR)
	rm -f $(SYN_DIR)/reports/asap7/hf_$*/e/hf_summary.txt
	$(SYN_ORFS_E) DESIGN_NAME=hf_$* clean_synth > $(SYN_DIR)/hf_$*_e.log 2>&1
	$(SYN_ORFS_E) DESIGN_NAME=hf_$* synth >> $(SYN_DIR)/hf_$*_e.log 2>&1
	$(SYN_ORFS_E) DESIGN_NAME=hf_$* RUN_SCRIPT=$(CURDIR)/syn/timing.tcl \
	  RUN_LOG_NAME_STEM=hf_timing run >> $(SYN_DIR)/hf_$*_e.log 2>&1

# modules of build E only, run from the E file list
SYN_E_UNITS := hf_lbuf hf_lbuf_capture
syn_list = $(if $(filter $(1),$(SYN_E_UNITS)),rtl/hf_ifu_e.f,rtl/hf_ifu_p.f)

# any module of the file list can be run alone as a unit
synth-hf_%:
	mkdir -p $(SYN_DIR)
	rm -f $(SYN_DIR)/reports/asap7/hf_$*/base/hf_summary.txt
	$(SYN_ORFS) DESIGN_NAME=hf_$* HF_FILE_LIST=$(call syn_list,hf_$*) clean_synth > $(SYN_DIR)/hf_$*.log 2>&1
	$(SYN_ORFS) DESIGN_NAME=hf_$* HF_FILE_LIST=$(call syn_list,hf_$*) synth >> $(SYN_DIR)/hf_$*.log 2>&1
	$(SYN_ORFS) DESIGN_NAME=hf_$* HF_FILE_LIST=$(call syn_list,hf_$*) RUN_SCRIPT=$(CURDIR)/syn/timing.tcl \
	  RUN_LOG_NAME_STEM=hf_timing run >> $(SYN_DIR)/hf_$*.log 2>&1
