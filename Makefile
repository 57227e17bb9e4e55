BUILD ?= build
RTL_F := rtl/hf_ifu_p.f
TOP := hf_ifu
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
TESTS :=

.PHONY: all lint test elab clean
all: lint test elab

-include dv/progs.mk
-include dv/*/tests.mk
include syn/synth.mk

lint:
	$(VERILATOR) --lint-only -Wall -f $(RTL_F) --top-module $(TOP)
	$(SLANG) -f $(RTL_F) --top $(TOP) -Wextra -Werror

elab:
	mkdir -p $(BUILD)/elab
	TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/yosys.log -c syn/elab.tcl

# reached only when every test target has passed
test: $(TESTS)
	@echo "test: $(words $(TESTS)) passed, 0 failed"

clean:
	rm -rf $(BUILD)
