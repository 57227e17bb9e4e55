FLOW_HOME ?= /opt/orfs/flow
GATE_BUILD := $(BUILD)/gate
GATE_SYN := $(BUILD)/syn/results/asap7/hf_ifu
GATE_TIMEOUT ?= 3600
GATE_JOBS ?= 3

# netlists of make synth (P) and make synth-e-hf_ifu (E)
GATE_NETLIST_p := $(GATE_SYN)/base/1_2_yosys.v
GATE_NETLIST_e := $(GATE_SYN)/e/1_2_yosys.v
GATE_DEFINES_p :=
GATE_DEFINES_e := -DHF_BUILD_E

GATE_STDCELL := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELL_MODELS := $(wildcard $(GATE_STDCELL)/*_RVT_*.v) $(GATE_STDCELL)/empty.v
GATE_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
GATE_CELL_LIBS := $(addprefix $(GATE_LIB_DIR)/,asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)
GATE_MACRO_MODELS := dv/ram/hf_fakeram_models.v

# one program of the top-level suite, with the seed of its run there, and the testbench without
# the bound checkers and predictor monitors, which need the RTL hierarchy
GATE_PROG := fp_amo
GATE_SEED_p := 11
GATE_SEED_e := 137
GATE_TB_p := dv/pred/hf_tlm_pkg.sv dv/top/hf_tb_pkg.sv dv/top/hf_tb_axi_l2.sv dv/top/hf_tb_ptw.sv \
	dv/top/hf_tb_refdec.sv dv/top/hf_tb_directed.sv dv/top/hf_tb_loops.sv dv/top/hf_tb_nest.sv \
	dv/top/hf_tb_straddle.sv dv/top/hf_tb_scoreboard.sv dv/top/hf_tb_gshare.sv dv/top/hf_tb_backend.sv \
	dv/top/tb_top.sv dv/top/hf_tb_sim.cpp
GATE_TB_e := dv/lbuf/hf_lbuf_model.sv dv/top/hf_tb_lbuf_mon.sv $(GATE_TB_p)
# The generated C++ of a netlist is compiled without optimization to shorten its build, because
# the program runs for only a few thousand cycles.
GATE_LIB_VFLAGS := --cc --build --hierarchical --lib-create hf_ifu_gatelib --x-assign unique \
	--x-initial unique -Wno-fatal -Wno-lint -Wno-style --top-module hf_ifu_netlist \
	-MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0"
GATE_VFLAGS := --binary --timing --assert --x-assign unique --x-initial unique --timescale 1ns/1ps \
	-Wno-fatal -Wno-lint -Wno-style -Irtl/include -Idv/pred --top-module tb_top

.PHONY: gate-reset gate-top
gate-reset: gate-reset-p gate-reset-e
gate-top: gate-top-p gate-top-e

# a missing netlist fails the target
$(GATE_NETLIST_p) $(GATE_NETLIST_e):
	@echo "gate: no netlist $@, run make synth (P) or make synth-e-hf_ifu (E) first" >&2; exit 1

$(GATE_BUILD)/liberty_cells.v: $(GATE_CELL_LIBS)
	@mkdir -p $(GATE_BUILD)
	TMPDIR=/tmp $(YOSYS) -q -l $(GATE_BUILD)/liberty_cells.log \
		-p "$(foreach lib,$^,read_liberty -ignore_miss_func $(lib);) write_verilog -noattr $@"

# the Liberty function of each cell as a module of its own
$(GATE_BUILD)/cells/.done: $(GATE_BUILD)/liberty_cells.v dv/gate/split_netlist.py
	rm -rf $(GATE_BUILD)/cells
	$(PYTHON) dv/gate/split_netlist.py $< $(GATE_BUILD)/cells
	@touch $@

define GATE_RULES
# reset from unknown state, in Icarus with the platform's cell models
$(GATE_BUILD)/$(1)/reset.vvp: $(GATE_NETLIST_$(1)) dv/gate/tb_gate_reset.sv $(GATE_MACRO_MODELS) rtl/include/hf_defs.vh
	@mkdir -p $(GATE_BUILD)/$(1)
	iverilog -g2012 -Irtl/include $(GATE_DEFINES_$(1)) -s tb_gate_reset -o $$@ dv/gate/tb_gate_reset.sv \
		$(GATE_NETLIST_$(1)) $(GATE_MACRO_MODELS) $(GATE_CELL_MODELS) > $(GATE_BUILD)/$(1)/reset_build.log 2>&1 \
		|| { grep -v sorry $(GATE_BUILD)/$(1)/reset_build.log | tail -20; rm -f $$@; exit 1; }
	@! grep -E "expects [0-9]+ bit" $(GATE_BUILD)/$(1)/reset_build.log || { rm -f $$@; exit 1; }

$(GATE_BUILD)/$(1)/reset.log: $(GATE_BUILD)/$(1)/reset.vvp
	@echo "  gate reset $(1)"
	@timeout $(GATE_TIMEOUT) vvp -n $$< > $$@.tmp 2>&1; echo "EXIT $$$$?" >> $$@.tmp; mv $$@.tmp $$@

.PHONY: gate-reset-$(1)
gate-reset-$(1): $(GATE_BUILD)/$(1)/reset.log
	@grep -q "^PASS gate_reset$$$$" $$< && grep -q "^EXIT 0$$$$" $$< || { tail -25 $$<; exit 1; }
	@grep "^gate reset:" $$<

# the Liberty function of every cell the netlist uses against the platform's cell models
$(GATE_BUILD)/$(1)/cells.log: $(GATE_NETLIST_$(1)) $(GATE_BUILD)/liberty_cells.v dv/gate/cell_check.py
	@mkdir -p $(GATE_BUILD)/$(1)
	$(PYTHON) dv/gate/cell_check.py --liberty $(GATE_BUILD)/liberty_cells.v --models $(GATE_CELL_MODELS) \
		--netlist $(GATE_NETLIST_$(1)) --work $(GATE_BUILD)/$(1)/cells > $$@.tmp 2>&1 \
		|| { cat $$@.tmp; exit 1; }
	mv $$@.tmp $$@

# one file per module, the netlist's top renamed hf_ifu_netlist, so that each block of the
# hierarchical Verilator build reads its own module and the Liberty models of its cells
$(GATE_BUILD)/$(1)/netlist/.done: $(GATE_NETLIST_$(1)) dv/gate/split_netlist.py $(GATE_BUILD)/$(1)/cells.log
	rm -rf $(GATE_BUILD)/$(1)/netlist
	$(PYTHON) dv/gate/split_netlist.py --rename hf_ifu hf_ifu_netlist $(GATE_NETLIST_$(1)) $(GATE_BUILD)/$(1)/netlist
	@touch $$@

# The netlist becomes a library of its own, built without the testbench, because a hierarchical
# block cannot be built beside the testbench's timing controls.
$(GATE_BUILD)/$(1)/lib/libhf_ifu_gatelib.a: $(GATE_BUILD)/$(1)/netlist/.done $(GATE_BUILD)/cells/.done \
		dv/gate/gate.vlt $(GATE_MACRO_MODELS)
	rm -rf $(GATE_BUILD)/$(1)/lib
	$(VERILATOR) $(GATE_LIB_VFLAGS) -j $(GATE_JOBS) -Mdir $(GATE_BUILD)/$(1)/lib \
		-y $(GATE_BUILD)/$(1)/netlist -y $(GATE_BUILD)/cells +libext+.v dv/gate/gate.vlt \
		$(GATE_BUILD)/$(1)/netlist/hf_ifu_netlist.v $(GATE_MACRO_MODELS) \
		> $(GATE_BUILD)/$(1)/verilator_lib.log 2>&1 || { tail -40 $(GATE_BUILD)/$(1)/verilator_lib.log; exit 1; }

$(GATE_BUILD)/$(1)/obj/Vtb_top: $(GATE_BUILD)/$(1)/lib/libhf_ifu_gatelib.a dv/gate/hf_ifu_gate.sv \
		$(GATE_TB_$(1)) rtl/include/hf_defs.vh $(wildcard dv/pred/*.svh)
	$(VERILATOR) $(GATE_VFLAGS) $(GATE_DEFINES_$(1)) -j $(GATE_JOBS) -Mdir $(GATE_BUILD)/$(1)/obj -o Vtb_top \
		dv/gate/hf_ifu_gate.sv $(GATE_BUILD)/$(1)/lib/hf_ifu_gatelib.sv $(abspath $$<) $(GATE_TB_$(1)) \
		> $(GATE_BUILD)/$(1)/verilator.log 2>&1 || { tail -40 $(GATE_BUILD)/$(1)/verilator.log; exit 1; }

$(GATE_BUILD)/$(1)/top.log: $(GATE_BUILD)/$(1)/obj/Vtb_top $(PROGS_OUT)/$(GATE_PROG).trace $(PROGS_OUT)/$(GATE_PROG).mem
	@echo "  gate top $(1) bare_$(GATE_PROG)"
	@timeout $(GATE_TIMEOUT) $$< +verilator+rand+reset+2 +verilator+seed+$(GATE_SEED_$(1)) \
		+name=bare_$(GATE_PROG) +test=run $$(call TOP_PROG_ARGS,$(GATE_PROG)) \
		> $$@.tmp 2>&1; echo "EXIT $$$$?" >> $$@.tmp; mv $$@.tmp $$@

.PHONY: gate-top-$(1)
gate-top-$(1): $(GATE_BUILD)/$(1)/top.log
	@grep -q "^PASS bare_$(GATE_PROG)$$$$" $$< && grep -q "^EXIT 0$$$$" $$< || { tail -25 $$<; exit 1; }
	@grep -E "^(STATS|RESULT)" $$<
endef
$(foreach build,p e,$(eval $(call GATE_RULES,$(build))))
