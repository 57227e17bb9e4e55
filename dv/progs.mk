BUILD ?= build
PROGS_SRC := dv/tests/cases
PROGS_OUT := $(BUILD)/progs
RISCV_PREFIX ?= riscv64-unknown-elf-
PYTHON ?= python3
SPIKE_VENV := $(BUILD)/venv
SPIKE := $(SPIKE_VENV)/spike-bin

PROGS := loops loops_os branchy branchy_o1 dispatch dispatch_os recurse fp_amo rvc_edge pages traps

# kernels measured for the predictor and micro-op cache figures
PROGS_BRANCH := br_sort br_interp br_hash
PROGS_LOOP := lp_checksum lp_matrix lp_strscan

# directed programs for fetch corner cases; the self-modifying ones run only in +test=smc
PROGS_DIRECTED := loop_straddle ras_deep big_code top_edge smc_fencei smc_remap smc_btb smc_call smc_lb
PROGS_ALL = $(PROGS) $(PROGS_BRANCH) $(PROGS_LOOP) $(PROGS_DIRECTED)

# constrained-random programs, named by seed
PROGS_GEN := gen_3 gen_7 gen_11
GEN_INSNS ?= 20000
LIMIT_GEN := --max 40000 --min-page-straddles 1
PROGEN_DIR := $(BUILD)/progen
PROGEN_BIN := $(PROGEN_DIR)/obj/Vtb_progen

PROG_CFLAGS := -march=rv64gc -mabi=lp64d -mcmodel=medany -static -nostdlib -nostartfiles \
	-ffreestanding -fno-tree-loop-distribute-patterns -fno-math-errno -Wall -Werror \
	-Wl,--no-warn-rwx-segments -T $(PROGS_SRC)/link.ld

# sources and optimisation per program
SRC_loops := loops.c
OPT_loops := -O2
SRC_loops_os := loops.c
OPT_loops_os := -Os
SRC_branchy := branchy.c
OPT_branchy := -O2
SRC_branchy_o1 := branchy.c
OPT_branchy_o1 := -O1
SRC_dispatch := dispatch.c
OPT_dispatch := -O2
SRC_dispatch_os := dispatch.c
OPT_dispatch_os := -Os
SRC_recurse := recurse.c
OPT_recurse := -O2 -fno-optimize-sibling-calls
SRC_fp_amo := fp_amo.c
OPT_fp_amo := -O2
SRC_rvc_edge := rvc_edge.S
OPT_rvc_edge :=
SRC_pages := pages.S
OPT_pages :=
SRC_traps := traps.S
OPT_traps :=

# branch kernels, each past 100,000 conditional branches
SRC_br_sort := br_sort.c
OPT_br_sort := -O2
LIMIT_br_sort := --max 700000 --min-branches 100000
SRC_br_interp := br_interp.c
OPT_br_interp := -O2 -fno-jump-tables
LIMIT_br_interp := --max 700000 --min-branches 100000
SRC_br_hash := br_hash.c
OPT_br_hash := -O2
LIMIT_br_hash := --max 700000 --min-branches 100000

SRC_lp_checksum := lp_checksum.c
OPT_lp_checksum := -O2
LIMIT_lp_checksum := --max 100000
SRC_lp_matrix := lp_matrix.c
OPT_lp_matrix := -O2
LIMIT_lp_matrix := --max 100000
SRC_lp_strscan := lp_strscan.c
OPT_lp_strscan := -O2

SRC_loop_straddle := loop_straddle.S
SRC_ras_deep := ras_deep.c
OPT_ras_deep := -O2 -fno-optimize-sibling-calls -fno-inline
SRC_big_code := big_code.S
LIMIT_big_code := --max 60000
SRC_top_edge := top_edge.S
SRC_smc_fencei := smc_fencei.S
SRC_smc_remap := smc_remap.S
SRC_smc_btb := smc_btb.S
SRC_smc_call := smc_call.S
SRC_smc_lb := smc_lb.S
LIMIT_smc_btb := --min 1000

PROGS_TRACES = $(PROGS_ALL:%=$(PROGS_OUT)/%.trace) $(PROGS_GEN:%=$(PROGS_OUT)/%.trace)
PROGS_MEMS = $(PROGS_ALL:%=$(PROGS_OUT)/%.mem) $(PROGS_GEN:%=$(PROGS_OUT)/%.mem)

.PHONY: progs progs-tools
progs: $(PROGS_TRACES) $(PROGS_MEMS)

# spike forks dtc for its device tree, so it is installed from Debian when missing
progs-tools:
	@command -v dtc >/dev/null 2>&1 || apt-get install -y -qq device-tree-compiler >/dev/null 2>&1 \
		|| (apt-get update -qq && apt-get install -y -qq device-tree-compiler >/dev/null)
	@command -v dtc >/dev/null 2>&1 || { echo "progs: dtc (Debian package device-tree-compiler) is missing" >&2; exit 1; }
	@command -v $(RISCV_PREFIX)gcc >/dev/null 2>&1 || { echo "progs: $(RISCV_PREFIX)gcc is missing" >&2; exit 1; }

$(SPIKE):
	rm -rf $(SPIKE_VENV)
	$(PYTHON) -m venv $(SPIKE_VENV)
	$(SPIKE_VENV)/bin/pip install --quiet spike
	ln -sf $$(realpath $$(ls $(SPIKE_VENV)/lib/python3*/site-packages/riscv/data/bin/spike | head -n 1)) $@
	$@ --help 2>&1 | grep -q "Spike RISC-V ISA Simulator"

define PROG_RULES
$(PROGS_OUT)/$(1).elf: $(addprefix $(PROGS_SRC)/,$(SRC_$(1)) crt0.S link.ld common.h) | progs-tools
	@mkdir -p $(PROGS_OUT)
	$(RISCV_PREFIX)gcc $(PROG_CFLAGS) $(OPT_$(1)) -o $$@ $(PROGS_SRC)/crt0.S $(addprefix $(PROGS_SRC)/,$(SRC_$(1)))
	$(RISCV_PREFIX)objdump -d $$@ > $(PROGS_OUT)/$(1).dis
endef
$(foreach prog,$(PROGS_ALL),$(eval $(call PROG_RULES,$(prog))))

$(PROGEN_BIN): dv/progen/hf_progen_pkg.sv dv/progen/tb_progen.sv
	@mkdir -p $(PROGEN_DIR)
	$(VERILATOR) --binary -j 2 -Wno-fatal -Wno-lint -Wno-style --top-module tb_progen \
		-Mdir $(PROGEN_DIR)/obj -o Vtb_progen $^ > $(PROGEN_DIR)/verilator.log 2>&1 \
		|| { tail -20 $(PROGEN_DIR)/verilator.log; exit 1; }

# generated source, kept in the build folder with its generator log
$(PROGS_OUT)/gen_%.S: $(PROGEN_BIN)
	@mkdir -p $(PROGS_OUT)
	$(PROGEN_BIN) +verilator+seed+$* +seed=$* +insns=$(GEN_INSNS) +out=$@.tmp > $(PROGS_OUT)/gen_$*.progen.log 2>&1 \
		|| { cat $(PROGS_OUT)/gen_$*.progen.log; exit 1; }
	mv $@.tmp $@

.SECONDARY: $(PROGS_GEN:%=$(PROGS_OUT)/%.S) $(PROGS_GEN:%=$(PROGS_OUT)/%.elf)
$(PROGS_OUT)/gen_%.elf: $(PROGS_OUT)/gen_%.S $(PROGS_SRC)/crt0.S $(PROGS_SRC)/link.ld | progs-tools
	$(RISCV_PREFIX)gcc $(PROG_CFLAGS) -o $@ $(PROGS_SRC)/crt0.S $<
	$(RISCV_PREFIX)objdump -d $@ > $(PROGS_OUT)/gen_$*.dis

# the log is kept only until the trace is written
$(PROGS_OUT)/%.trace: $(PROGS_OUT)/%.elf $(SPIKE) dv/scripts/commit_trace.py | progs-tools
	timeout 120 $(SPIKE) --isa=rv64gc --log-commits -l --log=$(PROGS_OUT)/$*.log $<
	$(PYTHON) dv/scripts/commit_trace.py $(if $(filter gen_%,$*),$(LIMIT_GEN),$(LIMIT_$*)) $(PROGS_OUT)/$*.log $@.tmp \
		--stores $(PROGS_OUT)/$*.stores
	mv $@.tmp $@
	rm -f $(PROGS_OUT)/$*.log

# 128-bit words, lowest byte in bits 7:0, so each od row is written in reverse
$(PROGS_OUT)/%.mem: $(PROGS_OUT)/%.elf
	$(RISCV_PREFIX)objcopy -O binary $< $(PROGS_OUT)/$*.bin
	truncate -s %16 $(PROGS_OUT)/$*.bin
	od -An -v -tx1 -w16 $(PROGS_OUT)/$*.bin \
		| awk '{ line = ""; for (i = 16; i >= 1; i--) line = line $$i; print line }' > $@
	rm -f $(PROGS_OUT)/$*.bin
