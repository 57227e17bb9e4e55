BUILD ?= build
RTL_F := rtl/hf_ifu_p.f
TOP := hf_ifu
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
TESTS :=

# Unit testbenches build for minutes and run for seconds. Those with many small
# class files are compiled in two groups of files instead of file by file, which
# saves the compiler start-up on each of them.
UNIT_VFLAGS := --output-groups 2

# Every Verilator build compiles through ccache when it is installed, so the
# runtime library is compiled once for all testbenches of the same flags.
ifneq ($(shell command -v ccache 2>/dev/null),)
export OBJCACHE ?= ccache
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_SLOPPINESS ?= pch_defines,time_macros,include_file_mtime,include_file_ctime
endif

.PHONY: all lint test elab clean
all: lint test elab

-include dv/progs.mk
-include dv/*/tests.mk
include syn/synth.mk
include syn/pnr.mk

RTL_E_F := rtl/hf_ifu_e.f

lint:
	$(VERILATOR) --lint-only -Wall -f $(RTL_F) --top-module $(TOP)
	$(SLANG) -f $(RTL_F) --top $(TOP) -Wextra -Werror
	$(VERILATOR) --lint-only -Wall -f $(RTL_E_F) --top-module $(TOP)
	$(SLANG) -f $(RTL_E_F) --top $(TOP) -Wextra -Werror

elab:
	mkdir -p $(BUILD)/elab
	TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/yosys.log -c syn/elab.tcl

# reached only when every test target has passed; the top-level runs start first
# because they hold the longest chain of the test
test: $(filter test-top,$(TESTS)) $(filter-out test-top,$(TESTS))
	@echo "test: $(words $(TESTS)) passed, 0 failed"

clean:
	rm -rf $(BUILD)
