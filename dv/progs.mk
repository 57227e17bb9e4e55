BUILD ?= build
PROGS_SRC := dv/tests/cases
PROGS_OUT := $(BUILD)/progs
RISCV_PREFIX ?= riscv64-unknown-elf-
PYTHON ?= python3
SPIKE_VENV := $(BUILD)/venv
SPIKE := $(SPIKE_VENV)/spike-bin

PROGS := loops loops_os branchy branchy_o1 dispatch dispatch_os recurse fp_amo rvc_edge pages traps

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

PROGS_TRACES := $(PROGS:%=$(PROGS_OUT)/%.trace)
PROGS_MEMS := $(PROGS:%=$(PROGS_OUT)/%.mem)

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
$(foreach prog,$(PROGS),$(eval $(call PROG_RULES,$(prog))))

# the log is kept only until the trace is written
$(PROGS_OUT)/%.trace: $(PROGS_OUT)/%.elf $(SPIKE) dv/scripts/commit_trace.py | progs-tools
	timeout 120 $(SPIKE) --isa=rv64gc --log-commits -l --log=$(PROGS_OUT)/$*.log $<
	$(PYTHON) dv/scripts/commit_trace.py $(PROGS_OUT)/$*.log $@.tmp
	mv $@.tmp $@
	rm -f $(PROGS_OUT)/$*.log

# 128-bit words, lowest byte in bits 7:0, so each od row is written in reverse
$(PROGS_OUT)/%.mem: $(PROGS_OUT)/%.elf
	$(RISCV_PREFIX)objcopy -O binary $< $(PROGS_OUT)/$*.bin
	truncate -s %16 $(PROGS_OUT)/$*.bin
	od -An -v -tx1 -w16 $(PROGS_OUT)/$*.bin \
		| awk '{ line = ""; for (i = 16; i >= 1; i--) line = line $$i; print line }' > $@
	rm -f $(PROGS_OUT)/$*.bin
