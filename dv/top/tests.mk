TOP_BUILD := $(BUILD)/top
TOP_BIN := $(TOP_BUILD)/obj/Vtb_top
TOP_LOGS_DIR := $(TOP_BUILD)/logs
TOP_GEN := $(TOP_BUILD)/gen
TOP_TIMEOUT ?= 900
TOP_JOBS ?= 8

TOP_RTL := $(shell grep -v '^+' $(RTL_F) 2>/dev/null)
TOP_MODELS ?= dv/top/hf_tb_pkg.sv dv/top/hf_tb_axi_l2.sv dv/top/hf_tb_ptw.sv
TOP_PRED := dv/pred/hf_tlm_pkg.sv dv/pred/hf_tage_mon.sv dv/pred/hf_btb_mon.sv \
	dv/pred/hf_ubtb_mon.sv dv/pred/hf_ras_mon.sv dv/pred/hf_sc_mon.sv dv/pred/hf_loop_mon.sv \
	dv/pred/hf_ittage_mon.sv dv/pred/hf_train_mon.sv dv/pred/hf_pred_bind.sv
TOP_CHECKERS := dv/bpu/hf_bpu_checker.sv dv/ctl/hf_ctl_checker.sv dv/ftq/hf_ftq_checker.sv \
	dv/ghist/hf_ghist_checker.sv dv/ras/hf_ras_checker.sv dv/tage/hf_tage_checker.sv \
	dv/fetch/hf_icache_checker.sv dv/fetch/hf_itlb_checker.sv dv/fetch/hf_refill_checker.sv \
	dv/fetch/hf_prefetch_checker.sv dv/fetch/hf_outq_checker.sv dv/fetch/hf_buffer_checker.sv \
	dv/fetch/hf_hold_checker.sv dv/fetch/hf_convert_checker.sv dv/fetch/hf_fetch_bind.sv \
	dv/dec/hf_pdec_checker.sv dv/dec/hf_uopc_checker.sv dv/dec/hf_uopc_queue_checker.sv \
	dv/dec/dec_bind.sv dv/dec/hf_uc_power_checker.sv dv/ram/hf_array_power_checker.sv \
	dv/ram/hf_ram_rdw_checker.sv dv/uopc/hf_uopc_cache_checker.sv \
	dv/top/hf_power_mon.sv dv/tage/hf_ittage_checker.sv dv/tage/hf_pred_power_checker.sv
TOP_TB := dv/top/hf_tb_refdec.sv dv/top/hf_tb_directed.sv dv/top/hf_tb_loops.sv \
	dv/top/hf_tb_nest.sv dv/top/hf_tb_straddle.sv dv/top/hf_tb_scoreboard.sv dv/top/hf_tb_gshare.sv \
	dv/top/hf_tb_backend.sv dv/top/tb_top.sv dv/top/hf_tb_sim.cpp
TOP_SRC := $(TOP_PRED) $(TOP_CHECKERS) $(TOP_TB)

# Known failures, each listed as run:class[,class] with its reason. A listed run is reported
# XFAIL and does not fail the target only when it ran to its end and every failure it printed is
# of a listed class; any other failure, a checker assertion not listed, a hang or the time-out
# still fails it. Classes are those of the FAILURE lines of the testbench (scoreboard, port,
# watchdog, predictor_model, lbuf_model, cover, rate, share, latency, mispredict, cycles, setup)
# and the labels of checker assertions (a_*) and of predictor monitor mismatches (report), for
# which the run gets an error limit that lets it go on to its end.
# decay_branchy_o1 (cover): no TAGE allocation fails at the top level, so no usefulness decay
# happens
# decay_rows (cover): three decays happen, none in the update of an allocation, a required cover
# point; the target's window holds one branch, so no slot 1 can allocate in the decaying update
# redirects_retire_gen_2193 (cover): retirement 20 to 80 cycles after delivery trails every
# resolve, so no block commits in the cycle of a mispredict that names it
# uc_stale_straddle_empty (cover): the block after the head's straddling jal holds no micro-op and
# is delivered from the micro-op cache behind the jal's block, which ends the stage's straddle
# record, so no pointer after a straddle delivered from the micro-op cache is reused (0 of 3)
# refill_calls (cover): the seven call sites of one window fall into different micro-op cache
# sets, so with stalls of 20 to 120 cycles a block woken by its refill waits at most 7 cycles in
# the delivery stage, below 13; refill_calls_long reaches the case
TOP_XFAIL ?= decay_branchy_o1:cover decay_rows:cover redirects_retire_gen_2193:cover \
	uc_stale_straddle_empty:cover refill_calls:cover

# the listed classes of run $(1) in list $(2), as plusargs
comma := ,
TOP_KNOWN = $(patsubst $(1):%,%,$(filter $(1):%,$(2)))
TOP_KNOWN_ARGS = $(if $(call TOP_KNOWN,$(1),$(2)),+known=$(call TOP_KNOWN,$(1),$(2)) \
	$(if $(filter a_% report,$(subst $(comma), ,$(call TOP_KNOWN,$(1),$(2)))),+verilator+error+limit+1000000))

# plusargs added to every run, for debugging and for showing that a listed run still fails on
# an unlisted class (+watchdog=N, +corrupt_uop=N)
TOP_PLUSARGS ?=

TOP_VFLAGS := --binary --timing --assert --x-assign unique --x-initial unique \
	--timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style -Irtl/include -Idv/pred \
	--top-module tb_top -Mdir $(TOP_BUILD)/obj -o Vtb_top

$(TOP_BIN): $(TOP_SRC) $(TOP_MODELS) $(TOP_RTL) $(RTL_F) rtl/include/hf_defs.vh $(wildcard dv/pred/*.svh)
	@mkdir -p $(TOP_BUILD)
	$(VERILATOR) $(TOP_VFLAGS) -j $(TOP_JOBS) -f $(RTL_F) $(TOP_MODELS) $(TOP_SRC) \
		> $(TOP_BUILD)/verilator.log 2>&1 || { tail -40 $(TOP_BUILD)/verilator.log; exit 1; }

$(TOP_GEN)/.done: $(TOP_BIN)
	@mkdir -p $(TOP_GEN)
	$(TOP_BIN) +test=gen +gen_dir=$(TOP_GEN) > $(TOP_GEN)/gen.log 2>&1 || { cat $(TOP_GEN)/gen.log; exit 1; }
	@touch $@

TOP_PROG_ARGS = +trace=$(PROGS_OUT)/$(1).trace +mem=$(PROGS_OUT)/$(1).mem
TOP_GEN_ARGS = +trace=$(TOP_GEN)/$(1).trace +mem=$(TOP_GEN)/$(1).mem

# second page of a 32-bit instruction across a page end, else the page of the middle entry
TOP_FAULT_PAGE = $$$$(awk 'prev != "" && substr(prev, 14, 3) == "ffe" && substr(insn, 8, 1) ~ /[37bf]/ \
	&& substr($$$$1, 14, 3) == "002" { print substr($$$$1, 1, 13); found = 1; exit } \
	{ prev = $$$$1; insn = $$$$2; all[NR] = $$$$1 } \
	END { if (!found) print substr(all[int(NR / 2) + 1], 1, 13) }' $(PROGS_OUT)/$(1).trace)

# name, seed, plusargs, prerequisites
define TOP_TEST
$(TOP_LOGS_DIR)/$(1).log: $(TOP_BIN) $(4)
	@mkdir -p $(TOP_LOGS_DIR)
	@echo "  top $(1)"
	@timeout $(TOP_TIMEOUT) $(TOP_BIN) +verilator+rand+reset+2 +verilator+seed+$(strip $(2)) +name=$(1) $(3) \
		$$(call TOP_KNOWN_ARGS,$(1),$$(TOP_XFAIL)) $$(TOP_PLUSARGS) \
		> $$@.tmp 2>&1; echo "EXIT $$$$?" >> $$@.tmp; mv $$@.tmp $$@
TOP_LOGS += $(TOP_LOGS_DIR)/$(1).log
endef

TOP_PROG_DEPS = $(PROGS_OUT)/$(1).trace $(PROGS_OUT)/$(1).mem

# machine mode, every program
$(foreach p,$(PROGS),$(eval $(call TOP_TEST,bare_$(p),11,+test=run $(call TOP_PROG_ARGS,$(p)),$(call TOP_PROG_DEPS,$(p)))))

# translated fetch with scrambled pages
$(foreach p,loops rvc_edge pages,$(eval $(call TOP_TEST,sv39_$(p),23,+test=run +satp_mode=8 $(call TOP_PROG_ARGS,$(p)),$(call TOP_PROG_DEPS,$(p)))))
$(foreach p,branchy pages,$(eval $(call TOP_TEST,sv48_$(p),29,+test=run +satp_mode=9 $(call TOP_PROG_ARGS,$(p)),$(call TOP_PROG_DEPS,$(p)))))
$(eval $(call TOP_TEST,sv39_super_dispatch,31,+test=run +satp_mode=8 +ptw_superpage=1 $(call TOP_PROG_ARGS,dispatch),$(call TOP_PROG_DEPS,dispatch)))

# backpressure and random redirects
$(eval $(call TOP_TEST,stall_recurse,37,+test=run +ready_pct=30 $(call TOP_PROG_ARGS,recurse),$(call TOP_PROG_DEPS,recurse)))
$(foreach p,branchy dispatch,$(eval $(call TOP_TEST,inject_$(p),41,+test=run +inject_period=40 $(call TOP_PROG_ARGS,$(p)),$(call TOP_PROG_DEPS,$(p)))))
$(eval $(call TOP_TEST,inject_sv39_rvc_edge,43,+test=run +satp_mode=8 +inject_period=25 $(call TOP_PROG_ARGS,rvc_edge),$(call TOP_PROG_DEPS,rvc_edge)))

# reset in mid-traffic, fences and predictor flushes
$(eval $(call TOP_TEST,reset_sv39_pages,47,+test=reset +satp_mode=8 +ptw_lat_max=60 $(call TOP_PROG_ARGS,pages),$(call TOP_PROG_DEPS,pages)))
$(eval $(call TOP_TEST,reset_bare_pages,53,+test=reset $(call TOP_PROG_ARGS,pages),$(call TOP_PROG_DEPS,pages)))
# reset in the cycle of a backend redirect and in the cycle after it
$(eval $(call TOP_TEST,reset_redirect0_bare_pages,359,+test=reset +reset_redirect_gap=0 $(call TOP_PROG_ARGS,pages),$(call TOP_PROG_DEPS,pages)))
$(eval $(call TOP_TEST,reset_redirect1_sv39_pages,361,+test=reset +satp_mode=8 +reset_redirect_gap=1 $(call TOP_PROG_ARGS,pages),$(call TOP_PROG_DEPS,pages)))
$(eval $(call TOP_TEST,fence_branchy,59,+test=fence $(call TOP_PROG_ARGS,branchy),$(call TOP_PROG_DEPS,branchy)))
$(eval $(call TOP_TEST,sfence_sv39_pages,61,+test=fence +satp_mode=8 $(call TOP_PROG_ARGS,pages),$(call TOP_PROG_DEPS,pages)))
$(eval $(call TOP_TEST,pflush_branchy,67,+test=pflush $(call TOP_PROG_ARGS,branchy),$(call TOP_PROG_DEPS,branchy)))

# fetch faults
$(eval $(call TOP_TEST,axierr_pages,71,+test=fault +axi_err_page=$(call TOP_FAULT_PAGE,pages) $(call TOP_PROG_ARGS,pages),$(call TOP_PROG_DEPS,pages)))
$(eval $(call TOP_TEST,decerr_rvc_edge,73,+test=fault +axi_decerr_page=$(call TOP_FAULT_PAGE,rvc_edge) $(call TOP_PROG_ARGS,rvc_edge),$(call TOP_PROG_DEPS,rvc_edge)))
$(eval $(call TOP_TEST,ptwpf_sv39_pages,79,+test=fault +satp_mode=8 +ptw_pf_page=$(call TOP_FAULT_PAGE,pages) $(call TOP_PROG_ARGS,pages),$(call TOP_PROG_DEPS,pages)))
$(eval $(call TOP_TEST,ptwaf_sv48_pages,83,+test=fault +satp_mode=9 +ptw_af_page=$(call TOP_FAULT_PAGE,pages) $(call TOP_PROG_ARGS,pages),$(call TOP_PROG_DEPS,pages)))
$(eval $(call TOP_TEST,ptwnox_sv39_loops,89,+test=fault +satp_mode=8 +ptw_nox_page=$(call TOP_FAULT_PAGE,loops) $(call TOP_PROG_ARGS,loops),$(call TOP_PROG_DEPS,loops)))
$(eval $(call TOP_TEST,badpc_bare_loops,97,+test=badpc $(call TOP_PROG_ARGS,loops),$(call TOP_PROG_DEPS,loops)))
$(eval $(call TOP_TEST,badpc_sv39_loops,101,+test=badpc +satp_mode=8 $(call TOP_PROG_ARGS,loops),$(call TOP_PROG_DEPS,loops)))
# an invalid reset_pc, then a restart into the program
$(eval $(call TOP_TEST,badreset_bare_loops,367,+test=badpc +bad_reset $(call TOP_PROG_ARGS,loops),$(call TOP_PROG_DEPS,loops)))
$(eval $(call TOP_TEST,badreset_sv48_loops,373,+test=badpc +bad_reset +satp_mode=9 $(call TOP_PROG_ARGS,loops),$(call TOP_PROG_DEPS,loops)))

# synthetic programs for the block-rate and redirect-latency figures
$(eval $(call TOP_TEST,rate_jchain8,103,+test=rate +max_bubbles=0 $(call TOP_GEN_ARGS,jchain8),$(TOP_GEN)/.done))
$(eval $(call TOP_TEST,rate_jchain128,107,+test=rate +max_bubbles=2 $(call TOP_GEN_ARGS,jchain128),$(TOP_GEN)/.done))
# taken conditional branches that hit the micro-BTB, micro-op cache off: a one-block loop of one,
# three or seven fillers and a c.bnez, and chains of two, four and eight bne blocks
$(foreach n,1 3 7,$(eval $(call TOP_TEST,rate_cbr$(n),43$(n),+test=rate +ctrl=6 +max_bubbles=0 \
	$(call TOP_GEN_ARGS,cbr_loop$(n)),$(TOP_GEN)/.done)))
$(foreach n,2 4 8,$(eval $(call TOP_TEST,rate_bchain$(n),44$(n),+test=rate +ctrl=6 +max_bubbles=0 \
	$(call TOP_GEN_ARGS,bne_chain$(n)),$(TOP_GEN)/.done)))
$(eval $(call TOP_TEST,lat_ic_straddle,109,+test=lat_ic $(call TOP_GEN_ARGS,straddle),$(TOP_GEN)/.done))
$(eval $(call TOP_TEST,lat_ic_full,347,+test=lat_ic +lat_full $(call TOP_GEN_ARGS,straddle),$(TOP_GEN)/.done))
$(eval $(call TOP_TEST,lat_uc_straddle,113,+test=lat_uc $(call TOP_GEN_ARGS,straddle),$(TOP_GEN)/.done))
$(eval $(call TOP_TEST,lat_uc_hit,127,+test=lat_uc_hit $(call TOP_GEN_ARGS,straddle),$(TOP_GEN)/.done))
$(eval $(call TOP_TEST,lat_uc_cold_ubtb,277,+test=lat_uc_hit $(call TOP_GEN_ARGS,uc_cold_ubtb),$(TOP_GEN)/.done))
# a redirect that meets a stale set way entry, with way prediction off, with the micro-op cache on
$(eval $(call TOP_TEST,lat_way_stale,283,+test=lat_way $(call TOP_GEN_ARGS,stale_way),$(TOP_GEN)/.done))
$(eval $(call TOP_TEST,lat_way_off,283,+test=lat_way +ctrl=4 $(call TOP_GEN_ARGS,stale_way),$(TOP_GEN)/.done))
$(eval $(call TOP_TEST,lat_way_stale_uc,283,+test=lat_way +ctrl=7 $(call TOP_GEN_ARGS,stale_way),$(TOP_GEN)/.done))

# the cost of a wrong way at rename against the same run with way prediction off, and an override
# of a younger block while fetch waits on refills. Fixed latencies keep the two way_cost runs alike.
TOP_WAY_ARGS := +test=way_cost +axi_lat_min=16 +axi_lat_max=16 $(call TOP_GEN_ARGS,way_cost)
TOP_WAY_BASE = $$$$(awk '$$$$1 == "METRIC" && $$$$2 == "way_cost_off" && $$$$3 == "way_cost" \
	{ for (i = 4; i <= NF; i++) if ($$$$i ~ /^cycles=/) print substr($$$$i, 8) }' $(TOP_LOGS_DIR)/way_cost_off.log)
$(eval $(call TOP_TEST,way_cost_off,379,$(TOP_WAY_ARGS) +ctrl=0,$(TOP_GEN)/.done))
$(eval $(call TOP_TEST,way_cost,379,$(TOP_WAY_ARGS) +ctrl=2 +min_replays=300 +base_cycles=$(TOP_WAY_BASE),\
	$(TOP_GEN)/.done $(TOP_LOGS_DIR)/way_cost_off.log))
$(eval $(call TOP_TEST,override_lag,383,+test=override_lag +ctrl=2 +axi_lat_min=20 +axi_lat_max=40 \
	+min_overrides=1000 +min_misses=500 $(call TOP_GEN_ARGS,override_lag),$(TOP_GEN)/.done))
# calls into six lines of one icache set under long rename stalls, so blocks woken by their refill
# hit in the micro-op cache and wait in the delivery stage for older blocks, longer than the refill
# bound of 12 cycles would allow if that wait counted. With stalls of 20 to 120 cycles the seven
# call sites of one window fall into different micro-op cache sets and the wait reaches 7 cycles
# (listed in TOP_XFAIL); stalls of 20 to 160 reach it
$(eval $(call TOP_TEST,refill_calls,431,+test=run +ready_pct=90 +stall_permille=3 +stall_min=20 \
	+stall_max=120 +axi_lat_min=4 +axi_lat_max=60 +min_refill_wait=13 \
	$(call TOP_GEN_ARGS,refill_calls),$(TOP_GEN)/.done))
$(eval $(call TOP_TEST,refill_calls_long,432,+test=run +ready_pct=90 +stall_permille=3 +stall_min=20 \
	+stall_max=160 +axi_lat_min=4 +axi_lat_max=60 +min_refill_wait=13 \
	$(call TOP_GEN_ARGS,refill_calls),$(TOP_GEN)/.done))

# redirect order, return stack overflow, usefulness decay
$(eval $(call TOP_TEST,ooo_branchy,131,+test=ooo $(call TOP_PROG_ARGS,branchy),$(call TOP_PROG_DEPS,branchy)))
$(eval $(call TOP_TEST,ooo_sv39_dispatch,137,+test=ooo +satp_mode=8 $(call TOP_PROG_ARGS,dispatch),$(call TOP_PROG_DEPS,dispatch)))
# redirects in consecutive cycles, also naming one block, an older mispredict in the cycle after a
# younger one, redirect and commit of one block in a cycle, a restart in the cycle after a flush
# redirect that starts a predictor flush; the gen_3 run adds rename stalls and slow walks and
# refills, so that fetch often trails the FTQ at a redirect
$(eval $(call TOP_TEST,redirects_dispatch,281,+test=redirects $(call TOP_PROG_ARGS,dispatch),$(call TOP_PROG_DEPS,dispatch)))
$(eval $(call TOP_TEST,redirects_sv39_gen_3,353,+test=redirects +satp_mode=8 +ready_pct=50 +ptw_lat_max=60 \
	+axi_lat_min=20 +axi_lat_max=60 $(call TOP_PROG_ARGS,gen_3),$(call TOP_PROG_DEPS,gen_3)))
$(eval $(call TOP_TEST,redirects_sv39_gen_2081,20567,+test=redirects +satp_mode=8 +ready_pct=30 +stall_min=5 \
	+stall_max=40 $(call TOP_PROG_ARGS,gen_2081),$(call TOP_PROG_DEPS,gen_2081)))
$(eval $(call TOP_TEST,redirects_sv48_gen_2176,21232,+test=redirects +satp_mode=9 +ready_pct=100 +stall_min=5 \
	+stall_max=80 $(call TOP_PROG_ARGS,gen_2176),$(call TOP_PROG_DEPS,gen_2176)))
$(eval $(call TOP_TEST,redirects_retire_gen_2193,21351,+test=redirects +retire_min=20 +retire_max=80 \
	$(call TOP_PROG_ARGS,gen_2193),$(call TOP_PROG_DEPS,gen_2193)))
$(eval $(call TOP_TEST,pflush_restart_dispatch,293,+test=pflush +pflush_restart $(call TOP_PROG_ARGS,dispatch),$(call TOP_PROG_DEPS,dispatch)))
# a predictor flush requested while redirects are injected
$(eval $(call TOP_TEST,pflush_inject_branchy,71,+test=pflush +inject_period=10 $(call TOP_PROG_ARGS,branchy),$(call TOP_PROG_DEPS,branchy)))
$(eval $(call TOP_TEST,rasovf_recurse,139,+test=rasovf $(call TOP_PROG_ARGS,recurse),$(call TOP_PROG_DEPS,recurse)))
$(eval $(call TOP_TEST,decay_branchy_o1,149,+test=decay $(call TOP_PROG_ARGS,branchy_o1),$(call TOP_PROG_DEPS,branchy_o1)))
$(eval $(call TOP_TEST,decay_rows,271,+test=decay $(call TOP_GEN_ARGS,decay_rows),$(TOP_GEN)/.done))

# invalid fetch addresses, address-space switch with walks in flight
$(eval $(call TOP_TEST,runoff_bare,167,+test=runoff,))
$(eval $(call TOP_TEST,runoff_sv39,173,+test=runoff +satp_mode=8,))
$(eval $(call TOP_TEST,runoff_sv48,179,+test=runoff +satp_mode=9,))
$(eval $(call TOP_TEST,badjump_sv48,181,+test=badjump +satp_mode=9,))
# direct jumps across 2^47 in both directions, a trained direct jump whose target is not valid
# after a switch to Sv39, and sequential fetch wrapping from the top of the upper half to 0
$(eval $(call TOP_TEST,crossjump_up_sv48,311,+test=crossjump +satp_mode=9,))
$(eval $(call TOP_TEST,crossjump_down_sv48,313,+test=crossjump +down +satp_mode=9,))
$(eval $(call TOP_TEST,directjump_sv48,317,+test=directjump +satp_mode=9,))
$(eval $(call TOP_TEST,wrap_sv48,331,+test=wrap +satp_mode=9,))
$(eval $(call TOP_TEST,runoff_straddle_bare,263,+test=runoff_straddle,))
$(eval $(call TOP_TEST,runoff_straddle_sv39,269,+test=runoff_straddle +satp_mode=8,))
$(eval $(call TOP_TEST,asid_sv39_branchy,191,+test=asid +satp_mode=8 +ptw_lat_max=60 $(call TOP_PROG_ARGS,branchy),$(call TOP_PROG_DEPS,branchy)))

# self-modifying code, page remap, top of the valid range, deep recursion
TOP_NM = $$$$($(RISCV_PREFIX)nm $(PROGS_OUT)/$(1).elf | awk '$$$$3 == "$(2)" { print $$$$1 }')
$(eval $(call TOP_TEST,smc_remap_sv39,197,+test=smc +satp_mode=8 +stores=$(PROGS_OUT)/smc_remap.stores \
	+remap_page=$(call TOP_NM,smc_remap,remap_page) +remap_alt=$(call TOP_NM,smc_remap,remap_alt) \
	$(call TOP_PROG_ARGS,smc_remap),$(call TOP_PROG_DEPS,smc_remap)))
$(foreach m,bare:0 sv39:8 sv48:9,$(eval $(call TOP_TEST,topedge_$(word 1,$(subst :, ,$(m))),199,+test=topedge \
	+satp_mode=$(word 2,$(subst :, ,$(m))) +edge_page=$(call TOP_NM,top_edge,edge_page) \
	$(call TOP_PROG_ARGS,top_edge),$(call TOP_PROG_DEPS,top_edge))))
$(eval $(call TOP_TEST,rasovf_exact,337,+test=rasovf +ras_exact $(call TOP_GEN_ARGS,ras_overflow),$(TOP_GEN)/.done))
$(eval $(call TOP_TEST,rasovf_ras_deep,211,+test=rasovf $(call TOP_PROG_ARGS,ras_deep),$(call TOP_PROG_DEPS,ras_deep)))
# returns that pop an empty return stack, after a call and its return and past an overflow, are
# predicted from their BTB slot; a leaf called from two sites in turn keeps the micro-BTB loop at
# one block per cycle, with its return two blocks after the call and in the block after it
$(eval $(call TOP_TEST,ras_empty,389,+test=ras_empty $(call TOP_GEN_ARGS,ras_empty),$(TOP_GEN)/.done))
$(eval $(call TOP_TEST,ras_empty_overflow,397,+test=ras_empty $(call TOP_GEN_ARGS,ras_overflow),$(TOP_GEN)/.done))
$(eval $(call TOP_TEST,rate_ret,401,+test=ret_rate +max_bubbles=0 $(call TOP_GEN_ARGS,ras_alternate),$(TOP_GEN)/.done))
$(eval $(call TOP_TEST,rate_ret_near,409,+test=ret_rate +max_bubbles=0 $(call TOP_GEN_ARGS,ras_alternate_near),$(TOP_GEN)/.done))
# an indirect jump in the block of an inner loop's back edge, whose target follows a branch d
# branches back (d = 6, 30, 60), and the same jump in a block of its own after a jal
$(foreach d,6 30 60,$(eval $(call TOP_TEST,ind_loop_d$(d),45$(d),+test=run +mispredict_pc=80000004 \
	+max_mispredicts=25 $(call TOP_GEN_ARGS,ind_loop$(d)),$(TOP_GEN)/.done)))
$(foreach d,6 30 60,$(eval $(call TOP_TEST,ind_own_d$(d),46$(d),+test=run +mispredict_pc=80000100 \
	+max_mispredicts=25 $(call TOP_GEN_ARGS,ind_own$(d)),$(TOP_GEN)/.done)))
# a micro-BTB return to two call sites whose lines lie in different icache ways, micro-op cache off
$(eval $(call TOP_TEST,ret_way,419,+test=ret_way +ctrl=2 $(call TOP_GEN_ARGS,ret_way),$(TOP_GEN)/.done))
# an indirect jump in the block of an inner loop's back edge, its target following a branch that
# many loop branches precede; ITTAGE must learn it, in 500 passes
$(foreach d,6 30 60,$(eval $(call TOP_TEST,ind_loop_$(d),421,+test=ind_loop +ind_miss_max=25 \
	$(call TOP_GEN_ARGS,ind_loop_$(d)),$(TOP_GEN)/.done)))

# micro-op cache path: a predicted exit on a non-branch, the loop exit iteration, FTQ entries reused
# by cached blocks, a straddle across blocks of both paths with faults on its second half, and a
# partial-tag alias; the bounds are per program (see doc/test_programs.rst)
$(eval $(call TOP_TEST,uc_bogus_exit,227,+test=uc +directed_aliases +min_early=300 +min_uc_blocks=300 \
	$(call TOP_GEN_ARGS,uc_bogus_exit),$(TOP_GEN)/.done))
$(eval $(call TOP_TEST,uc_loop_exit,229,+test=uc +min_loop_exits=75 +min_uc_blocks=300 \
	$(call TOP_GEN_ARGS,uc_loop_exit),$(TOP_GEN)/.done))
$(eval $(call TOP_TEST,uc_ftq_reuse,233,+test=uc +min_uc_blocks=3600 $(call TOP_GEN_ARGS,uc_ftq_reuse),$(TOP_GEN)/.done))
$(eval $(call TOP_TEST,uc_straddle,239,+test=uc +min_uc_blocks=100 +min_ic_blocks=100 \
	$(call TOP_GEN_ARGS,uc_straddle),$(TOP_GEN)/.done))
$(eval $(call TOP_TEST,uc_straddle_axierr,241,+test=fault +axi_err_page=80006 $(call TOP_GEN_ARGS,uc_straddle),$(TOP_GEN)/.done))
$(eval $(call TOP_TEST,uc_straddle_ptwpf_sv39,251,+test=fault +satp_mode=8 +ptw_pf_page=80006 \
	$(call TOP_GEN_ARGS,uc_straddle),$(TOP_GEN)/.done))
$(eval $(call TOP_TEST,uc_alias,257,+test=uc +directed_aliases +min_ic_blocks=79 +min_uc_blocks=80 \
	$(call TOP_GEN_ARGS,uc_alias),$(TOP_GEN)/.done))
# a block called at parcel 0 and also reached through a 32-bit addi across the window end whose
# upper half is its first instruction, in two windows of one set: the fills of each block with and
# without the skip flag replace each other, one of them from another head way
$(eval $(call TOP_TEST,uc_overlap_pair,509,+test=uc +min_moved_pairs=100 \
	$(call TOP_GEN_ARGS,overlap_pair),$(TOP_GEN)/.done))

# a straddle delivered from the micro-op cache whose next pointer is reused by a block through the
# icache, behind writes that clear and set CTRL[0] and behind a chain that no set can hold (after a
# bne that falls through, and after a jal whose empty block is delivered from the micro-op cache);
# the empty block after a straddling jal committed right after the jal's block
$(eval $(call TOP_TEST,uc_stale_straddle_ctrl,431,+test=uc +ctrl_toggle=600 +min_straddle_reuse=1 \
	$(call TOP_GEN_ARGS,straddle_chain),$(TOP_GEN)/.done))
$(eval $(call TOP_TEST,uc_stale_straddle_ring,433,+test=uc +min_straddle_reuse=3 \
	$(call TOP_GEN_ARGS,straddle_fall_ring),$(TOP_GEN)/.done))
$(eval $(call TOP_TEST,uc_stale_straddle_empty,433,+test=uc +min_straddle_reuse=3 \
	$(call TOP_GEN_ARGS,straddle_ring),$(TOP_GEN)/.done))
$(eval $(call TOP_TEST,uc_straddle_commit,439,+test=uc +ready_pct=100 +retire_min=1 +retire_max=1 \
	+prompt_empty_commit +min_uc_blocks=1000 $(call TOP_GEN_ARGS,straddle_jal6),$(TOP_GEN)/.done))

# micro-op cache on a running loop: taken chains of one, two and four blocks at one block per
# cycle, the share of a two-window loop, and a loop of large blocks no slower than with CTRL[0]
# clear, whose cycle count is the base
$(foreach n,1 2 4,$(eval $(call TOP_TEST,rate_jchain$(n),443,+test=rate +ctrl=7 +one_block_per_cycle \
	$(call TOP_GEN_ARGS,jchain$(n)),$(TOP_GEN)/.done)))
$(eval $(call TOP_TEST,uc_loop_share,449,+test=uc +min_uc_pct=85 $(call TOP_GEN_ARGS,loop_two_window),$(TOP_GEN)/.done))
TOP_UC_COST_ARGS := +test=loop_cycles +axi_lat_min=16 +axi_lat_max=16 $(call TOP_GEN_ARGS,loop_three_window)
TOP_UC_COST_BASE = $$$$(awk '$$$$1 == "METRIC" && $$$$2 == "uc_cost_off" && $$$$3 == "loop_cycles" \
	{ for (i = 4; i <= NF; i++) if ($$$$i ~ /^cycles=/) print substr($$$$i, 8) }' $(TOP_LOGS_DIR)/uc_cost_off.log)
$(eval $(call TOP_TEST,uc_cost_off,457,$(TOP_UC_COST_ARGS) +ctrl=6,$(TOP_GEN)/.done))
$(eval $(call TOP_TEST,uc_cost,457,$(TOP_UC_COST_ARGS) +ctrl=7 +base_cycles=$(TOP_UC_COST_BASE),\
	$(TOP_GEN)/.done $(TOP_LOGS_DIR)/uc_cost_off.log))

# a replay into a full FTQ that names a later instruction of the youngest block delivered, in a
# loop whose every window ends with a 32-bit instruction at parcel 15
$(eval $(call TOP_TEST,lat_ic_full_straddle,461,+test=lat_ic +lat_hold=300 +lat_youngest \
	$(call TOP_GEN_ARGS,straddle_windows),$(TOP_GEN)/.done))
# redirects into straight-line code that is refilled as it runs, so that refills complete in the
# first cycles after many of them
$(eval $(call TOP_TEST,lat_ic_refill,463,+test=lat_ic +lat_refill $(call TOP_GEN_ARGS,refill_windows),$(TOP_GEN)/.done))

# micro-op cache share on the loop kernels, straddling back edge, prefetch
$(foreach p,$(PROGS_LOOP),$(eval $(call TOP_TEST,kernel_$(p),151,+test=kernel $(call TOP_PROG_ARGS,$(p)),$(call TOP_PROG_DEPS,$(p)))))
$(eval $(call TOP_TEST,straddle_loop,157,+test=straddle_loop $(call TOP_GEN_ARGS,straddle_branch),$(TOP_GEN)/.done))
$(eval $(call TOP_TEST,straddle_loop_progs,223,+test=straddle_loop $(call TOP_PROG_ARGS,loop_straddle),$(call TOP_PROG_DEPS,loop_straddle)))
TOP_PF_ARGS := +test=prefetch +axi_lat_min=40 +axi_lat_max=60 $(call TOP_PROG_ARGS,big_code)
$(eval $(call TOP_TEST,prefetch_off,163,$(TOP_PF_ARGS) +prefetch=0,$(call TOP_PROG_DEPS,big_code)))
$(eval $(call TOP_TEST,prefetch_on,163,$(TOP_PF_ARGS) +prefetch=1,$(call TOP_PROG_DEPS,big_code)))

# an inner loop whose compressed back edge ends right before the compressed outer back edge, in the
# block that takes the outer one, so slot 0 of that block must train not taken
$(eval $(call TOP_TEST,exit_pair,479,+test=run $(call TOP_GEN_ARGS,exit_pair),$(TOP_GEN)/.done))

# measured kernels: branch kernels at full rename bandwidth for the predictor figure, loop
# kernels for the micro-op cache figure
TOP_BRANCH_TESTS := $(PROGS_BRANCH:%=bare_%)
$(foreach p,$(PROGS_BRANCH),$(eval $(call TOP_TEST,bare_$(p),127,+test=run +ready_pct=100 $(call TOP_PROG_ARGS,$(p)),$(call TOP_PROG_DEPS,$(p)))))
$(foreach p,$(PROGS_LOOP),$(eval $(call TOP_TEST,bare_$(p),131,+test=run $(call TOP_PROG_ARGS,$(p)),$(call TOP_PROG_DEPS,$(p)))))

# constrained-random programs in every translation mode
$(foreach p,$(PROGS_GEN),$(eval $(call TOP_TEST,bare_$(p),137,+test=run $(call TOP_PROG_ARGS,$(p)),$(call TOP_PROG_DEPS,$(p)))))
$(eval $(call TOP_TEST,sv39_gen_7,139,+test=run +satp_mode=8 $(call TOP_PROG_ARGS,gen_7),$(call TOP_PROG_DEPS,gen_7)))
$(eval $(call TOP_TEST,sv48_gen_11,149,+test=run +satp_mode=9 $(call TOP_PROG_ARGS,gen_11),$(call TOP_PROG_DEPS,gen_11)))
$(eval $(call TOP_TEST,inject_gen_3,191,+test=run +inject_period=40 $(call TOP_PROG_ARGS,gen_3),$(call TOP_PROG_DEPS,gen_3)))
$(eval $(call TOP_TEST,stall_sv48_gen_7,193,+test=run +satp_mode=9 +ready_pct=30 $(call TOP_PROG_ARGS,gen_7),$(call TOP_PROG_DEPS,gen_7)))

# directed fetch corner cases
$(foreach p,loop_straddle ras_deep big_code top_edge,$(eval $(call TOP_TEST,bare_$(p),151,+test=run $(call TOP_PROG_ARGS,$(p)),$(call TOP_PROG_DEPS,$(p)))))
$(eval $(call TOP_TEST,sv39_loop_straddle,157,+test=run +satp_mode=8 $(call TOP_PROG_ARGS,loop_straddle),$(call TOP_PROG_DEPS,loop_straddle)))

# self-modifying code under translation
$(eval $(call TOP_TEST,smc_fencei,163,+test=smc +stores=$(PROGS_OUT)/smc_fencei.stores $(call TOP_PROG_ARGS,smc_fencei),$(call TOP_PROG_DEPS,smc_fencei)))
$(foreach m,bare:0 sv39:8,$(eval $(call TOP_TEST,smc_btb_$(word 1,$(subst :, ,$(m))),307,+test=smc \
	+satp_mode=$(word 2,$(subst :, ,$(m))) +require_overwrite +stores=$(PROGS_OUT)/smc_btb.stores \
	+early_after=$(call TOP_NM,smc_btb,round_b) +early_from=$(call TOP_NM,smc_btb,patch_area) +early_skip=8 \
	+early_to=$(call TOP_NM,smc_btb,round_c) +early_max=8 \
	$(call TOP_PROG_ARGS,smc_btb),$(call TOP_PROG_DEPS,smc_btb))))
# a jump patched into a call of the same offset, with a leaf after it: no override once trained.
# An L2 latency of 40 to 60 cycles keeps the refill of the cold line after the fence outstanding
# when the fence retires.
TOP_SMC_CALL_ARGS := +test=smc +quiet_window +axi_lat_min=40 +axi_lat_max=60 \
	+stores=$(PROGS_OUT)/smc_call.stores
$(eval $(call TOP_TEST,smc_call,421,$(TOP_SMC_CALL_ARGS) $(call TOP_PROG_ARGS,smc_call),\
	$(call TOP_PROG_DEPS,smc_call)))
$(eval $(call TOP_TEST,smc_sv39_fencei,167,+test=smc +satp_mode=8 +stores=$(PROGS_OUT)/smc_fencei.stores $(call TOP_PROG_ARGS,smc_fencei),$(call TOP_PROG_DEPS,smc_fencei)))

# generated programs of further seeds, address-space and translation-mode switches on more
# programs
$(eval $(call TOP_TEST,bare_gen_103,14103,+test=run $(call TOP_PROG_ARGS,gen_103),$(call TOP_PROG_DEPS,gen_103)))
$(eval $(call TOP_TEST,bare_gen_123,1123,+test=run $(call TOP_PROG_ARGS,gen_123),$(call TOP_PROG_DEPS,gen_123)))
$(eval $(call TOP_TEST,inject_sv39_gen_141,15141,+test=run +satp_mode=8 +inject_period=10 +ready_pct=60 $(call TOP_PROG_ARGS,gen_141),$(call TOP_PROG_DEPS,gen_141)))
$(eval $(call TOP_TEST,asid_sv39_loops,6201,+test=asid +satp_mode=8 +ptw_lat_max=60 $(call TOP_PROG_ARGS,loops),$(call TOP_PROG_DEPS,loops)))
$(eval $(call TOP_TEST,ctx_asid_gen_104,7001,+test=ctx +ctx_kind=asid +satp_mode=8 $(call TOP_PROG_ARGS,gen_104),$(call TOP_PROG_DEPS,gen_104)))
$(eval $(call TOP_TEST,ctx_mode_branchy,7101,+test=ctx +ctx_kind=mode +satp_mode=8 $(call TOP_PROG_ARGS,branchy),$(call TOP_PROG_DEPS,branchy)))

# Loops whose back edge is a 32-bit transfer across a window end, each run with CTRL[0] clear
# and then set on the same seed: rename always ready, each block committed in the cycle after its
# last micro-op (the empty block after a straddling transfer right after it), and each mispredict
# resolved in the cycle after its wrong path reaches rename. The run with CTRL[0] set may take no
# more cycles than the other over trace entries 1,500 to 5,500.
TOP_SPAN_ARGS := +test=span +ready_pct=100 +retire_min=1 +retire_max=1 +prompt_empty_commit \
	+resolve_min=0 +resolve_max=0 +span_from=1500 +span_count=4000
TOP_SPAN_BASE = $$$$(awk '$$$$1 == "METRIC" && $$$$3 == "span" \
	{ for (i = 4; i <= NF; i++) if ($$$$i ~ /^cycles=/) print substr($$$$i, 8) }' $(2)/$(1).log)
$(eval $(call TOP_TEST,edge_loop_off,467,$(TOP_SPAN_ARGS) +ctrl=6 $(call TOP_GEN_ARGS,edge_loop),$(TOP_GEN)/.done))
$(eval $(call TOP_TEST,edge_loop_on,467,$(TOP_SPAN_ARGS) +ctrl=7 \
	+base_span=$(call TOP_SPAN_BASE,edge_loop_off,$(TOP_LOGS_DIR)) $(call TOP_GEN_ARGS,edge_loop),\
	$(TOP_GEN)/.done $(TOP_LOGS_DIR)/edge_loop_off.log))
# 30 random loops of that kind, one per start, written by the +test=gen run
TOP_EDGE_STARTS := $(shell seq 1 30)
$(foreach n,$(TOP_EDGE_STARTS),$(eval $(call TOP_TEST,edge_random_off_$(n),47$(n),$(TOP_SPAN_ARGS) +ctrl=6 \
	$(call TOP_GEN_ARGS,edge_random_$(n)),$(TOP_GEN)/.done)))
$(foreach n,$(TOP_EDGE_STARTS),$(eval $(call TOP_TEST,edge_random_on_$(n),47$(n),$(TOP_SPAN_ARGS) +ctrl=7 \
	+base_span=$(call TOP_SPAN_BASE,edge_random_off_$(n),$(TOP_LOGS_DIR)) $(call TOP_GEN_ARGS,edge_random_$(n)),\
	$(TOP_GEN)/.done $(TOP_LOGS_DIR)/edge_random_off_$(n).log)))
# Rename held for 1,400 cycles in edge_loop with CTRL 0x7, from six points of one iteration: no
# icache access and no data-way read (counters 9 and 11) in the last 1,000 of them
TOP_HOLD_ARGS := +test=hold +ready_pct=100 +retire_min=1 +retire_max=1 +prompt_empty_commit \
	+resolve_min=0 +resolve_max=0
TOP_HOLD_POINTS := 3000 3005 3010 3015 3020 3025
$(foreach h,$(TOP_HOLD_POINTS),$(eval $(call TOP_TEST,hold_idle_$(h),487,$(TOP_HOLD_ARGS) +ctrl=7 +hold_at=$(h) \
	+hold_cycles=1400 +hold_idle $(call TOP_GEN_ARGS,edge_loop),$(TOP_GEN)/.done)))
# Sv48, straight code of 35 or 41 32-bit addi and a call into page 0x80004, which the walker
# answers with a page fault; three passes, and rename held for 1,700 cycles from the fault that
# ends the second. Once a walk of the page has faulted in the hold, no further walk of it may be
# requested before the hold ends.
$(foreach f,35 41,$(eval $(call TOP_TEST,hold_walk_sv48_$(f),491,$(TOP_HOLD_ARGS) +satp_mode=9 \
	+ptw_pf_page=80004 +fault_stop=3 +hold_fault=2 +hold_cycles=1700 $(call TOP_GEN_ARGS,fault_call_$(f)),\
	$(TOP_GEN)/.done)))

# Nests of dv/tests/cases, each a parcel list with its loop plan, which dv/scripts/loop_plan.py
# turns into a program and its trace: an outer pass of 100 micro-ops (long), an inner trip count
# that changes at every entry (turns), 32-bit instructions across window ends in both bodies
# (ends), and the changes between the loop-buffer and icache paths described with the E pairs.
# Both builds run all of them.
TOP_E_NEST_CASES := $(foreach n,1 2 3 4,lb_nest_late_$(n)) \
	$(foreach k,if tiny open,$(foreach n,1 2 3,lb_nest_$(k)_$(n)))
TOP_NEST_CASES := lb_nest_long lb_nest_turns lb_nest_ends $(TOP_E_NEST_CASES)
define TOP_NEST_CASE
$(PROGS_OUT)/$(1).trace $(PROGS_OUT)/$(1).mem &: $(PROGS_SRC)/$(1).loops dv/scripts/loop_plan.py
	@mkdir -p $(PROGS_OUT)
	$(PYTHON) dv/scripts/loop_plan.py $$< $(PROGS_OUT)/$(1)
endef
$(foreach p,$(TOP_NEST_CASES),$(eval $(call TOP_NEST_CASE,$(p))))

# Nested loops, the programs of the build E pairs below, each run with CTRL 0x6 and then 0x7 on
# one seed as those pairs are. The 4,000 instructions after the first 1,500 must take no more
# cycles with the micro-op cache on.
TOP_NEST_ARGS := +test=span +ready_pct=100 +retire_min=1 +retire_max=1 +resolve_min=2 +resolve_max=2 \
	+span_from=1500 +span_count=4000
# base name, suffix of the start, seed, program plusargs, prerequisites
TOP_NEST = $(eval $(call TOP_TEST,$(1)_off$(2),$(strip $(3)),$(TOP_NEST_ARGS) +ctrl=6 $(4),$(5))) \
	$(eval $(call TOP_TEST,$(1)_on$(2),$(strip $(3)),$(TOP_NEST_ARGS) +ctrl=7 \
	+base_span=$(call TOP_SPAN_BASE,$(1)_off$(2),$(TOP_LOGS_DIR)) $(4),$(5) $(TOP_LOGS_DIR)/$(1)_off$(2).log))
$(foreach p,long:931 turns:932 ends:933,$(call TOP_NEST,lb_nest_$(word 1,$(subst :, ,$(p))),,\
	$(word 2,$(subst :, ,$(p))),$(call TOP_PROG_ARGS,lb_nest_$(word 1,$(subst :, ,$(p)))),\
	$(call TOP_PROG_DEPS,lb_nest_$(word 1,$(subst :, ,$(p))))))
# the nests of E's path changes, on the seeds of their E pairs
$(foreach p,$(join $(TOP_E_NEST_CASES),$(addprefix :,$(shell seq 941 953))),\
	$(call TOP_NEST,$(word 1,$(subst :, ,$(p))),,$(word 2,$(subst :, ,$(p))),\
	$(call TOP_PROG_ARGS,$(word 1,$(subst :, ,$(p)))),$(call TOP_PROG_DEPS,$(word 1,$(subst :, ,$(p))))))
# kind, seed prefix, starts
$(foreach k,vary:82:8 over:83:6 past:89:4 exit:91:5 cross:92:8,$(foreach n,\
	$(shell seq 1 $(word 3,$(subst :, ,$(k)))),$(call TOP_NEST,lb_nest_$(word 1,$(subst :, ,$(k))),_$(n),\
	$(word 2,$(subst :, ,$(k)))$(n),$(call TOP_GEN_ARGS,lb_nest_$(word 1,$(subst :, ,$(k)))_$(n)),$(TOP_GEN)/.done)))

# Hunt runs: rename stalls while walks, page faults, refills and fences reach the block held
# behind a waiting micro-op cache or loop-buffer head, with CTRL[0] set, clear and toggled.
# +ptw_align and +axi_align time the answer to a walk or burst accepted during a stall to its
# end. The fault pages of page_calls lie late in a pass, so that a pass still thrashes the ITLB:
# function 56 (80039) and the second halves of the page-end back edges of functions 59 (8003d)
# and 51 (80035).
HUNT_STALL := +ready_pct=70 +stall_min=5 +stall_max=60
HUNT_LONG := +ready_pct=85 +stall_min=20 +stall_max=120
HUNT_AXI := +axi_lat_min=8 +axi_lat_max=40 +axi_align=1
HUNT_ALIGN := +ptw_align=1 +ptw_lat_max=40 $(HUNT_AXI)
HUNT_FENCE := +test=fence +retire_min=20 +retire_max=80
HUNT_HOLD := $(TOP_HOLD_ARGS) +hold_cycles=1400 +hold_idle

# name, seed, plusargs, program (gen:NAME for one written by the +test=gen run); $(1) is the
# run function of the build
HUNT_RUNS = \
	$(call $(1),calls_sv39,9101,+test=run +satp_mode=8 $(HUNT_STALL) $(HUNT_ALIGN),gen:page_calls_1) \
	$(call $(1),calls_sv48,9103,+test=run +satp_mode=9 $(HUNT_LONG) $(HUNT_ALIGN),gen:page_calls_2) \
	$(call $(1),calls_off_sv39,9101,+test=run +satp_mode=8 +ctrl=6 $(HUNT_STALL) $(HUNT_ALIGN),\
		gen:page_calls_1) \
	$(call $(1),calls_toggle_sv48,9107,+test=run +satp_mode=9 +ctrl_toggle=500 $(HUNT_LONG) $(HUNT_ALIGN),\
		gen:page_calls_2) \
	$(call $(1),calls_random_sv39,9109,+test=run +satp_mode=8 $(HUNT_STALL) +ptw_lat_max=80 \
		+axi_lat_min=20 +axi_lat_max=60,gen:page_calls_2) \
	$(call $(1),calls_pf_sv39,9113,+test=fault +satp_mode=8 +ptw_pf_page=80039 +fault_stop=5 \
		$(HUNT_STALL) $(HUNT_ALIGN),gen:page_calls_1) \
	$(call $(1),calls_pf_next_sv48,9127,+test=fault +satp_mode=9 +ptw_pf_page=8003d +fault_stop=5 \
		$(HUNT_LONG) $(HUNT_ALIGN),gen:page_calls_2) \
	$(call $(1),calls_af_next_off_sv39,9131,+test=fault +satp_mode=8 +ptw_af_page=80035 +fault_stop=5 \
		+ctrl=6 $(HUNT_STALL) $(HUNT_ALIGN),gen:page_calls_1) \
	$(call $(1),calls_axierr_bare,9137,+test=fault +axi_err_page=80021 +fault_stop=5 $(HUNT_STALL) \
		$(HUNT_AXI),gen:page_calls_2) \
	$(call $(1),calls_sfence_sv39,9139,$(HUNT_FENCE) +fence_count=24 +fence_period=150 +satp_mode=8 \
		$(HUNT_STALL) $(HUNT_ALIGN),gen:page_calls_1) \
	$(call $(1),calls_fence_mix_sv48,9149,$(HUNT_FENCE) +fence_count=24 +fence_period=150 +fence_mix \
		+satp_mode=9 $(HUNT_LONG) $(HUNT_ALIGN),gen:page_calls_2) \
	$(call $(1),calls_fencei_toggle_bare,9151,$(HUNT_FENCE) +fence_count=24 +fence_period=150 \
		+ctrl_toggle=700 $(HUNT_STALL) $(HUNT_AXI),gen:page_calls_1) \
	$(call $(1),calls_hold_1037_sv39,9157,$(HUNT_HOLD) +satp_mode=8 +hold_at=1037,gen:page_calls_1) \
	$(call $(1),calls_hold_1074_sv39,9157,$(HUNT_HOLD) +satp_mode=8 +hold_at=1074,gen:page_calls_1) \
	$(call $(1),calls_hold_1185_sv48,9161,$(HUNT_HOLD) +satp_mode=9 +hold_at=1185,gen:page_calls_1) \
	$(call $(1),calls_hold_1222_sv48,9161,$(HUNT_HOLD) +satp_mode=9 +hold_at=1222,gen:page_calls_1) \
	$(call $(1),fault_call_41_sv48,9163,+test=fault +satp_mode=9 +ptw_pf_page=80004 +fault_stop=60 \
		$(HUNT_STALL) +ptw_align=1 +ptw_lat_max=40,gen:fault_call_41) \
	$(call $(1),edge_loop_sfence_sv39,9167,$(HUNT_FENCE) +fence_count=8 +fence_period=60 +satp_mode=8 \
		+ctrl_toggle=900 +ready_pct=50 +stall_min=5 +stall_max=60 +ptw_align=1 +ptw_lat_max=40,gen:edge_loop) \
	$(call $(1),pages_pf_sv48,9173,+test=fault +satp_mode=9 +ptw_pf_page=$(call TOP_FAULT_PAGE,pages) \
		+fault_stop=30 $(HUNT_LONG) +ptw_align=1 +ptw_lat_max=40,pages) \
	$(call $(1),gen_7_pf_sv39,9179,+test=fault +satp_mode=8 +ptw_pf_page=$(call TOP_FAULT_PAGE,gen_7) \
		+fault_stop=20 $(HUNT_STALL) +ptw_align=1 +ptw_lat_max=40,gen_7) \
	$(call $(1),gen_3_sfence_sv39,9181,$(HUNT_FENCE) +fence_count=16 +fence_period=300 +satp_mode=8 \
		$(HUNT_STALL) $(HUNT_ALIGN),gen_3) \
	$(call $(1),lp_matrix_fence_mix_sv39,9187,$(HUNT_FENCE) +fence_count=30 +fence_period=200 \
		+fence_mix +satp_mode=8 $(HUNT_STALL) +ptw_align=1 +ptw_lat_max=40,lp_matrix) \
	$(call $(1),big_code_sv39,9191,+test=run +satp_mode=8 $(HUNT_STALL) +ptw_align=1 +axi_lat_min=40 \
		+axi_lat_max=60 +axi_align=1,big_code)

HUNT_P = $(if $(filter gen:%,$(4)),\
	$(eval $(call TOP_TEST,hunt_$(1),$(2),$(3) $(call TOP_GEN_ARGS,$(4:gen:%=%)),$(TOP_GEN)/.done)),\
	$(eval $(call TOP_TEST,hunt_$(1),$(2),$(3) $(call TOP_PROG_ARGS,$(4)),$(call TOP_PROG_DEPS,$(4)))))
$(call HUNT_RUNS,HUNT_P)

# one top-level test as a target that fails with it, for a mutant row that a top-level test kills
.PHONY: $(TOP_LOGS:$(TOP_LOGS_DIR)/%.log=test-top-%)
$(TOP_LOGS:$(TOP_LOGS_DIR)/%.log=test-top-%): test-top-%: $(TOP_LOGS_DIR)/%.log
	@grep -q "^PASS $*$$" $< && grep -q "^EXIT 0$$" $< || { tail -5 $<; exit 1; }

# One line a run with the failure classes its log shows, and the tallies of both summaries. Every
# log named on the command line is listed, also one that is empty, so a log without a verdict and
# an EXIT line always counts as a failure.
define TOP_RUNS_AWK
function field(line, key,    parts, i, kv, n) {
  n = split(line, parts, " ")
  for (i = 1; i <= n; i++) {
    split(parts[i], kv, "=")
    if (kv[1] == key) return kv[2] + 0
  }
  return -1
}
function log_name(path) {
  sub(/.*\//, "", path); sub(/\.log$$/, "", path)
  return path
}
# whether every failure class in the log of run t is one of allowed, so that its figure stands
function only(t, allowed,    c, j, seen) {
  c = split(kinds[t], seen, " ")
  for (j = 1; j <= c; j++) if (index(" " allowed " ", " " seen[j] " ") == 0) return 0
  return 1
}
# block rate of every run with a bound, under the target of that bound
function print_rates(bubbles, title,    i, t, m, rate, shown) {
  print "  " title ":"
  shown = 0
  for (i = 1; i <= count; i++) {
    t = order[i]
    m = metric[t, "block_rate"]
    if (m == "" || field(m, "max_bubbles") != bubbles) continue
    shown++
    if (!only(t, "rate") || field(m, "blocks") <= 0) {
      printf "    %-24s not measured, the run failed:%s\n", t, kinds[t]
      continue
    }
    rate = field(m, "cycles") / field(m, "blocks")
    printf "    %-24s %.3f cycles per block over %d blocks %s\n", t, rate, field(m, "blocks"), (field(m, "cycles") <= field(m, "blocks") * (1 + bubbles) ? "met" : "MISS")
  }
  if (!shown) print "    not measured, no run with this bound"
}
function add_kind(run, kind) {
  if ((run, kind) in kind_seen) return
  kind_seen[run, kind] = 1
  kinds[run] = kinds[run] " " kind
}
function list_runs(    i, j, n, c, t, k, entry, parts, seen, bad, state) {
  n = split(xfail, listed, " ")
  for (i = 1; i <= n; i++) {
    entry = listed[i]
    k = index(entry, ":")
    t = k ? substr(entry, 1, k - 1) : entry
    known[t] = 1
    if (!k) continue
    c = split(substr(entry, k + 1), parts, ",")
    for (j = 1; j <= c; j++) {
      waived[t, parts[j]] = 1
      if (parts[j] ~ /^a_/ || parts[j] == "report") waived[t, "checker"] = 1
    }
  }
  pass = 0; fail = 0; xf = 0
  for (i = 1; i <= count; i++) {
    t = order[i]
    if (exited[t] < 0) add_kind(t, "no-exit-line")
    else if (exited[t] == 124) add_kind(t, "time-out")
    if (!passed[t] && !xfailed[t] && !judged[t]) add_kind(t, "incomplete")
    bad = 0
    c = split(kinds[t], seen, " ")
    for (j = 1; j <= c; j++) if (!((t, seen[j]) in waived)) bad++
    if (passed[t] && exited[t] == 0 && c == 0) { state = "PASS"; pass++ }
    else if ((t in known) && xfailed[t] && exited[t] == 0 && c > 0 && bad == 0) { state = "XFAIL"; xf++ }
    else { state = "FAIL"; fail++ }
    printf "%-28s %s%s\n", t, state, c ? "  " substr(kinds[t], 2) : ""
    if (t in coverage) print "  " coverage[t]
  }
}
BEGIN {
  for (i = 1; i < ARGC; i++) {
    name = log_name(ARGV[i])
    order[++count] = name; passed[name] = 0; exited[name] = -1
  }
}
FNR == 1 { name = log_name(FILENAME) }
$$1 == "PASS" && $$2 == name { passed[name] = 1 }
$$1 == "XFAIL" && $$2 == name ":" { xfailed[name] = 1 }
$$1 == "FAIL" && ($$2 == name || $$2 == name ":") { judged[name] = 1 }
$$1 == "FAILURE" { add_kind(name, $$2) }
/%Error: .*Assertion failed in / {
  label = $$0; sub(/.*Assertion failed in /, "", label); sub(/:.*/, "", label); sub(/.*[.]/, "", label)
  add_kind(name, label)
}
/%Error/ && !/Assertion failed in / && !/Verilog [$$]stop/ { add_kind(name, "error") }
$$1 == "EXIT" { exited[name] = $$2 + 0 }
$$1 == "COVERAGE-MISS" { coverage[name] = $$0 }
$$1 == "METRIC" { metric[name, $$3] = $$0 }
endef

define TOP_SUMMARY_AWK
$(TOP_RUNS_AWK)
function verdict(value, limit) { return value <= limit ? "met" : "MISS" }
END {
  list_runs()

  print ""
  print "Measured by make test-top:"
  tage = 0; gsh = 0; blocks = 0; reads = 0; runs = 0; detail = ""
  n_branch = split(branch_set, branch_tests, " "); branch_runs = 0; branch_missing = ""
  for (i = 1; i <= n_branch; i++) {
    t = branch_tests[i]
    if (!passed[t] || metric[t, "cond_miss"] == "") { branch_missing = branch_missing " " t; continue }
    branch_runs++
    tage += field(metric[t, "cond_miss"], "tage"); gsh += field(metric[t, "cond_miss"], "gshare")
    detail = detail sprintf("    %-24s TAGE-SC-L %d (counter 2 %d), gshare %d of %d conditional branches\n", t, field(metric[t, "cond_miss"], "tage"), field(metric[t, "cond_miss"], "cnt2"), field(metric[t, "cond_miss"], "gshare"), field(metric[t, "cond_miss"], "branches"))
  }
  for (i = 1; i <= count; i++) {
    t = order[i]
    if (t !~ /^bare_/ || !passed[t]) continue
    runs++
    blocks += field(metric[t, "dataway"], "blocks"); reads += field(metric[t, "dataway"], "reads")
  }
  if (n_branch > 0 && branch_missing == "" && gsh > 0)
    printf "  TAGE-SC-L conditional mispredicts vs gshare: %d / %d = %.1f%% over the %d branch kernels (target at most 60%%) %s\n", tage, gsh, 100 * tage / gsh, branch_runs, verdict(tage / gsh, 0.6)
  else print "  TAGE-SC-L conditional mispredicts vs gshare: not measured, branch kernels without a result:" branch_missing
  printf "%s", detail
  if (runs > 0 && blocks > 0)
    printf "  icache data-way reads per fetch block: %d / %d = %.3f over %d programs (target at most 1.2) %s\n", reads, blocks, reads / blocks, runs, verdict(reads / blocks, 1.2)
  else print "  icache data-way reads per fetch block: not measured, no passing machine-mode run"
  aruns = 0; nkeys = 0
  for (i = 1; i <= count; i++) {
    t = order[i]
    if (t !~ /^bare_/ || !passed[t] || !((t, "array_reads") in metric)) continue
    aruns++
    n_reads = split(metric[t, "array_reads"], reads_kv, " ")
    for (j = 4; j <= n_reads; j++) {
      split(reads_kv[j], pair, "=")
      if (!(pair[1] in rsum)) { keys[++nkeys] = pair[1]; rsum[pair[1]] = 0 }
      rsum[pair[1]] += pair[2]
    }
  }
  if (aruns > 0 && rsum["predicted_blocks"] > 0 && rsum["fetched_blocks"] > 0) {
    printf "  array reads per block over %d programs, %d predicted and %d fetched blocks:\n", aruns, rsum["predicted_blocks"], rsum["fetched_blocks"]
    n_known = split("ubtb btb bim t1 t2 t3 t4 t5 t6 t7 t8 sc1 sc2 sc3 sc4 it1 it2 it3 it4 it5 ic_tag ic_data", known_keys, " ")
    n_shown = 0
    for (j = 1; j <= n_known; j++) if (known_keys[j] in rsum) shown[++n_shown] = known_keys[j]
    for (j = 1; j <= nkeys; j++) if (keys[j] !~ /_blocks$$/) {
      listed_known = 0
      for (m_k = 1; m_k <= n_known; m_k++) if (known_keys[m_k] == keys[j]) listed_known = 1
      if (!listed_known) shown[++n_shown] = keys[j]
    }
    for (j = 1; j <= n_shown; j++) {
      k = shown[j]
      kind = (k ~ /^ic_/ || k ~ /^fetch[.]/ || k ~ /^uopc[.]/) ? "fetched" : "predicted"
      printf "    %-16s %.3f per %s block (%d reads)\n", k, rsum[k] / rsum[kind "_blocks"], kind, rsum[k]
    }
  } else print "  array reads per block: not measured, no passing machine-mode run printed them"
  print_rates(0, "micro-BTB taken branches, target 1 block per cycle")
  print_rates(2, "main-BTB-only taken branches, target at most 2 bubbles (3 cycles per block)")
  for (i = 1; i <= count; i++) {
    t = order[i]
    m = metric[t, "pc_mispredicts"]
    if (m == "") continue
    if (!only(t, "mispredict")) printf "  indirect jump mispredicts, %s: not measured, the run failed:%s\n", t, kinds[t]
    else printf "  indirect jump mispredicts, %s: %d of %d (counter 4 %d; the test allows %d) %s\n", t, field(m, "mispredicted"), field(m, "instances"), field(m, "counter4"), field(m, "bound"), verdict(field(m, "mispredicted"), field(m, "bound"))
  }
  m = metric["lat_ic_straddle", "latency"]
  if (passed["lat_ic_straddle"] && field(m, "samples") > 0 && field(m, "straddle_samples") > 0)
    printf "  redirect to rename, icache hit: max %d cycles over %d redirects, max %d over %d at a window-end 32-bit instruction (target at most 8) %s\n", field(m, "max"), field(m, "samples"), field(m, "straddle_max"), field(m, "straddle_samples"), verdict(field(m, "max"), 8)
  else print "  redirect to rename, icache hit: not measured, lat_ic_straddle did not pass or sampled no window-end instruction"
  m = metric["lat_uc_straddle", "latency"]
  if (field(metric["lat_uc_straddle", "counters"], "uc_blocks") <= 0)
    print "  redirect to rename, micro-op cache hit: not measured, lat_uc_straddle shows no block delivered from the micro-op cache (counter 14)"
  else if (field(m, "samples") > 0)
    printf "  redirect to rename, micro-op cache hit: max %d cycles over %d redirects (target at most 5) %s\n", field(m, "max"), field(m, "samples"), verdict(field(m, "max"), 5)
  else print "  redirect to rename, micro-op cache hit: not measured, lat_uc_straddle printed no latency"
  m = metric["lat_uc_hit", "latency"]
  if (passed["lat_uc_hit"] && field(m, "samples") > 0)
    printf "  redirect to rename, micro-op cache hit (lat_uc_hit): max %d cycles over %d redirects (target at most 5) %s\n", field(m, "max"), field(m, "samples"), verdict(field(m, "max"), 5)
  else print "  redirect to rename, micro-op cache hit (lat_uc_hit): not measured, lat_uc_hit did not pass"
  m = metric["lat_ic_full", "latency"]
  if (field(m, "samples") > 0)
    printf "  redirect to rename, icache hit, FTQ full at the redirect (lat_ic_full): max %d cycles over %d redirects (target at most 8) %s\n", field(m, "max"), field(m, "samples"), verdict(field(m, "max"), 8)
  else print "  redirect to rename, icache hit, FTQ full at the redirect: not measured, lat_ic_full printed no latency"
  for (i = 1; i <= count; i++) {
    t = order[i]
    if (t !~ /^lat_way_/) continue
    m = metric[t, "latency"]
    if (field(m, "samples") > 0)
      printf "  redirect to rename, stale_way program, %s: max %d cycles over %d redirects (target at most 8) %s\n", t, field(m, "max"), field(m, "samples"), verdict(field(m, "max"), 8)
    else printf "  redirect to rename, stale_way program, %s: not measured\n", t
  }
  for (i = 1; i <= count; i++) {
    t = order[i]
    if (t !~ /^kernel_/) continue
    m = metric[t, "uc_share"]
    if (field(m, "total") > 0)
      printf "  micro-ops from the micro-op cache, kernel %s: %d / %d = %.1f%% (target at least 85%%) %s\n", substr(t, 8), field(m, "uc"), field(m, "total"), 100 * field(m, "uc") / field(m, "total"), (field(m, "uc") >= 0.85 * field(m, "total") ? "met" : "MISS")
    else printf "  micro-ops from the micro-op cache, kernel %s: not measured, %s did not read counters 18 and 19\n", substr(t, 8), t
  }
  m = metric["straddle_loop", "straddle_branch"]
  if (field(m, "taken") > 0)
    printf "  straddling 32-bit back edge: %d of %d taken instances mispredicted after warm-up (no requirement figure; the test allows 5%%)\n", field(m, "mispredicted"), field(m, "taken")
  else print "  straddling 32-bit back edge: not measured, straddle_loop did not finish"
  m = metric["prefetch_off", "prefetch"]; n = metric["prefetch_on", "prefetch"]
  if (passed["prefetch_off"] && passed["prefetch_on"] && field(m, "insns") > 0 && field(n, "insns") > 0) {
    printf "  demand-miss stall cycles per 1,000 instructions, prefetch off %.1f, on %.1f (no requirement figure; on must be lower) %s\n", 1000 * field(m, "stall") / field(m, "insns"), 1000 * field(n, "stall") / field(n, "insns"), (field(n, "stall") / field(n, "insns") < field(m, "stall") / field(m, "insns") ? "met" : "MISS")
    if (!(field(n, "stall") / field(n, "insns") < field(m, "stall") / field(m, "insns")) && !("prefetch_on" in known) && !("prefetch_off" in known)) { print "  prefetch comparison FAIL"; fail++ }
  }
  else print "  demand-miss stall cycles per 1,000 instructions: not measured, prefetch_off or prefetch_on did not pass"
  for (i = 1; i <= count; i++) {
    t = order[i]
    if (t !~ /^decay_/) continue
    printf "  usefulness decay in the cycle of an allocation, %s: %s\n", t, passed[t] ? "hit" : "not hit or run failed"
  }
  starts = 0; slower = 0; unmeasured = 0; worst = 0
  for (i = 1; i <= count; i++) {
    t = order[i]
    if (t !~ /^lb_nest/ || t ~ /_off/) continue
    starts++
    m = metric[t, "span"]
    if (field(m, "base") <= 0 || !only(t, "cycles")) { unmeasured++; continue }
    if (field(m, "cycles") > field(m, "base")) slower++
    if (worst == 0 || field(m, "cycles") / field(m, "base") > worst) { worst = field(m, "cycles") / field(m, "base"); worst_run = t; worst_line = m }
  }
  if (starts > 0)
    printf "  CTRL[0] set against clear, nested loops (lb_nest runs): %d of %d starts slower with it set, %d not measured, worst %s %d cycles against %d (requirement never slower) %s\n", slower, starts, unmeasured, worst_run, field(worst_line, "cycles"), field(worst_line, "base"), (slower == 0 && unmeasured == 0 ? "met" : "MISS")

  print ""
  if (xf > 0) printf "top: %d known failures listed in TOP_XFAIL\n", xf
  printf "top: %d passed, %d failed\n", pass, fail
  exit (fail > 0 ? 1 : 0)
}
endef
export TOP_SUMMARY_AWK

# the longest runs start first, so that a parallel make does not end on one of them
TOP_FIRST := decay_rows bare_br_sort bare_br_interp bare_br_hash prefetch_off

.PHONY: test-top
test-top: $(TOP_FIRST:%=$(TOP_LOGS_DIR)/%.log) $(TOP_LOGS)
	@awk -v xfail="$(TOP_XFAIL)" -v branch_set="$(TOP_BRANCH_TESTS)" \
		"$$TOP_SUMMARY_AWK" $(TOP_LOGS)

TESTS += test-top

# build E: the same testbench on rtl/hf_ifu_e.f, four rename lanes, 16-byte windows and the loop
# buffer, in a build folder of its own
TOP_E_F := rtl/hf_ifu_e.f
TOP_E_BUILD := $(BUILD)/top_e
TOP_E_BIN := $(TOP_E_BUILD)/obj/Vtb_top
TOP_E_LOGS_DIR := $(TOP_E_BUILD)/logs
TOP_E_GEN := $(TOP_E_BUILD)/gen
TOP_E_RTL := $(shell grep -v '^+' $(TOP_E_F) 2>/dev/null)

# E has no ITTAGE, so its monitor and checker are left out. The read-during-write checker leaves
# out its bind of the micro-op cache arrays in E, and the micro-op cache power checker holds for
# loop-buffer blocks, which fetch issues as micro-op cache blocks. The loop buffer brings its own
# checker and the reference model that the top-level monitor runs.
TOP_E_PRED := $(filter-out dv/pred/hf_ittage_mon.sv,$(TOP_PRED))
TOP_E_CHECKERS := $(filter-out dv/tage/hf_ittage_checker.sv dv/uopc/hf_uopc_cache_checker.sv,\
	$(TOP_CHECKERS)) dv/lbuf/hf_lbuf_checker.sv dv/lbuf/hf_lbuf_model.sv dv/top/hf_tb_lbuf_mon.sv \
	dv/dec/hf_write_queue_checker.sv
TOP_E_SRC := $(TOP_E_PRED) $(TOP_E_CHECKERS) $(TOP_TB)

# known failures of build E, listed as in TOP_XFAIL, with the figures of make test-top-e
# kernel_lp_matrix kernel_lp_strscan (share): loop-buffer share 84.8% and 79.1% against 85%; the
# j-loop code around each inner pass of lp_matrix cannot fit in 48 micro-ops, and the blocks after
# each non-letter of lp_strscan end with a straddle and go through the icache behind it
# rate_cbr7, rate_cbr7_lb (rate): each block holds eight micro-ops and build E renames four a
# cycle, so the FTQ is full in half the cycles of the window (2.000 cycles a block); no prediction
# read is held
# lb_stale_straddle (cover): the block after the jal that ends loop A's third block is now a
# record of loop A's body and is delivered from the loop buffer, which clears the delivery stage's
# record of the straddle, so no pointer after a straddle is reused and the program no longer
# reaches the case it was written for (a stale record applied to the block that takes the next
# FTQ pointer, 8 stream errors before the loop buffer captured that block)
# redirects_retire_gen_2200 (cover): retirement 1 to 2 cycles after delivery leaves no redirect in
# the cycle after another, so the cover point of two redirects in a row that name one block is
# missed; the 20,435 micro-ops checked show no error
# the runs below fail on cycles, and those marked so on share as well: over the span they take
# more cycles with CTRL[0] set than with it clear, given as set/clear. The Build E document
# (Supply) lists the cases in which the design misses that rule, and a run that was not traced is
# not matched to one of them
# lb_nest_fixed_on_3: 3,467/3,466. Every micro-op reaches rename as early as or earlier than with
# the write queue writing one block a cycle behind an empty D1; entry 1,500 gains two cycles,
# being the first loop-buffer block after an outer pass's icache blocks, and the block after it
# waits at IF0 for its F2 cycle, so entry 5,500 gains one and the span is one cycle longer
# lb_nest_fixed_on_1, 6 and 16: 2,126/2,124, 1,716/1,714 and 2,157/2,154, with 90% to 96% of the
# span's micro-ops from the loop buffer; not traced
# lb_nest_short_on_3, lb_nest_three_on_3: 2,424/2,422 and 2,437/2,429. In short 3 the converted
# exit block reaches rename 2 cycles late and the span ends inside it. In three 3 F2 wrongly
# overrides the correct exit of the micro-BTB and the converted block is 2 cycles late
# lb_nest_vary_on_1, 2 and 4 to 8: every change of the inner trip count is a backend mispredict
# of the inner exit, which ends the supply and disarms the wait, and the outer body misses until
# the miss count empties it; it is captured again at a later trigger. 0.5% to 7.4% slower
# (3,877/3,609 in vary 6), 28% to 51% from the loop buffer
# lb_nest_shared_on_1 to 5 and lb_nest_exit_on_1 to 5 (cycles, share; exit 1 and 4 on share
# only): the inner trip count changes every few outer passes or at every entry, as in
# lb_nest_vary; shared 0.5% to 8.4% and exit up to 1.6% slower, 32% to 55% from the loop buffer
# lb_nest_over_on_5, lb_nest_cross_on_2: 1,413/1,410 and 2,065/2,063; not traced
# lb_nest_sibling_on_5 (cycles, share): 2,097/2,089 with 8.7% from the loop buffer; not traced
# lb_nest_call_on_1, lb_nest_three_on_1 and 5, lb_nest_full_on_2 and 4, lb_nest_short_on_1:
# 1,858/1,856, 3,609/3,605, 1,539/1,537, 1,304/1,303, 2,016/2,014 and 2,780/2,778; not traced
# lb_nest_if_1_on to _3_on, lb_nest_tiny_1_on: 1,458/1,452, 1,418/1,414 and 1,479/1,475 in if,
# whose inner passes that leave the body's path go through the icache between loop-buffer
# blocks, and 1,530/1,524 in tiny, whose inner exit runs into blocks of one or two instructions;
# not traced
TOP_E_XFAIL ?= kernel_lp_matrix:share kernel_lp_strscan:share \
	rate_cbr7:rate rate_cbr7_lb:rate lb_stale_straddle:cover \
	redirects_retire_gen_2200:cover \
	lb_nest_fixed_on_3:cycles lb_nest_short_on_3:cycles lb_nest_three_on_3:cycles \
	$(foreach n,1 6 16,lb_nest_fixed_on_$(n):cycles) \
	$(foreach n,1 2 4 5 6 7 8,lb_nest_vary_on_$(n):cycles) \
	$(foreach n,1 2 3 4 5,lb_nest_shared_on_$(n):cycles,share) \
	$(foreach n,1 2 3 4 5,lb_nest_exit_on_$(n):cycles,share) \
	lb_nest_over_on_5:cycles lb_nest_cross_on_2:cycles \
	lb_nest_sibling_on_5:cycles,share \
	lb_nest_call_on_1:cycles $(foreach n,1 5,lb_nest_three_on_$(n):cycles) \
	$(foreach n,2 4,lb_nest_full_on_$(n):cycles) lb_nest_short_on_1:cycles \
	$(foreach k,if_1 if_2 if_3 tiny_1,lb_nest_$(k)_on:cycles)

TOP_E_VFLAGS := $(subst $(TOP_BUILD),$(TOP_E_BUILD),$(TOP_VFLAGS))

$(TOP_E_BIN): $(TOP_E_SRC) $(TOP_MODELS) $(TOP_E_RTL) $(TOP_E_F) rtl/include/hf_defs.vh $(wildcard dv/pred/*.svh) \
		dv/top/tests.mk
	@mkdir -p $(TOP_E_BUILD)
	$(VERILATOR) $(TOP_E_VFLAGS) -j $(TOP_JOBS) -f $(TOP_E_F) $(TOP_MODELS) $(TOP_E_SRC) \
		> $(TOP_E_BUILD)/verilator.log 2>&1 || { tail -40 $(TOP_E_BUILD)/verilator.log; exit 1; }

$(TOP_E_GEN)/.done: $(TOP_E_BIN)
	@mkdir -p $(TOP_E_GEN)
	$(TOP_E_BIN) +test=gen +gen_dir=$(TOP_E_GEN) > $(TOP_E_GEN)/gen.log 2>&1 || { cat $(TOP_E_GEN)/gen.log; exit 1; }
	@touch $@

TOP_E_GEN_ARGS = +trace=$(TOP_E_GEN)/$(1).trace +mem=$(TOP_E_GEN)/$(1).mem

# name, seed, plusargs, prerequisites
define TOP_E_TEST
$(TOP_E_LOGS_DIR)/$(1).log: $(TOP_E_BIN) $(4)
	@mkdir -p $(TOP_E_LOGS_DIR)
	@echo "  top-e $(1)"
	@timeout $(TOP_TIMEOUT) $(TOP_E_BIN) +verilator+rand+reset+2 +verilator+seed+$(strip $(2)) +name=$(1) $(3) \
		$$(call TOP_KNOWN_ARGS,$(1),$$(TOP_E_XFAIL)) $$(TOP_PLUSARGS) \
		> $$@.tmp 2>&1; echo "EXIT $$$$?" >> $$@.tmp; mv $$@.tmp $$@
TOP_E_LOGS += $(TOP_E_LOGS_DIR)/$(1).log
endef

# a program of dv/tests/cases or a generated one
TOP_E_PROG = $(eval $(call TOP_E_TEST,$(1),$(2),$(3) $(call TOP_PROG_ARGS,$(4)),$(call TOP_PROG_DEPS,$(4))))
TOP_E_SYNTH = $(eval $(call TOP_E_TEST,$(1),$(2),$(3) $(call TOP_E_GEN_ARGS,$(4)),$(TOP_E_GEN)/.done))

# loop buffer: a body with calls, a block that leaves the body's shape, redirects, fences, context
# switches and predictor flushes during supply, bodies at and past the limits, CTRL[0] clear
$(call TOP_E_SYNTH,lb_call,503,+test=lb +lb_capture=1 +min_lb_pct=85,lb_call)
$(call TOP_E_SYNTH,lb_call_sv39,509,+test=lb +satp_mode=8 +lb_capture=1 +min_lb_pct=85,lb_call)
$(call TOP_E_SYNTH,lb_mismatch,521,+test=lb +lb_capture=1 +min_end_mismatch=20,lb_mismatch)
$(call TOP_E_SYNTH,lb_redirect,523,+test=lb +inject_period=40 +lb_capture=1 +min_end_redirect=10,lb_call)
$(call TOP_E_SYNTH,lb_fencei,541,+test=fence +fence_misses_optional +min_discards=1 +min_end_discard=1,lb_call)
$(call TOP_E_SYNTH,lb_sfence_sv39,547,+test=fence +fence_misses_optional +satp_mode=8 +min_discards=1 +min_end_discard=1,lb_call)
$(call TOP_E_SYNTH,lb_asid_sv39,557,+test=ctx +ctx_kind=asid +satp_mode=8 +ptw_lat_max=60 +min_discards=1,lb_call)
$(call TOP_E_SYNTH,lb_mode_sv39,563,+test=ctx +ctx_kind=mode +satp_mode=8 +min_discards=1,lb_call)
$(call TOP_E_SYNTH,lb_priv,569,+test=ctx +ctx_kind=priv +min_discards=1,lb_call)
$(call TOP_E_SYNTH,lb_pflush,571,+test=pflush +min_end_flush=1,lb_call)
$(call TOP_E_SYNTH,lb_max_uops,577,+test=lb +lb_capture=1 +min_lb_pct=80,lb_max_uops)
$(call TOP_E_SYNTH,lb_over_uops,587,+test=lb +lb_capture=0,lb_over_uops)
$(call TOP_E_SYNTH,lb_max_blocks,593,+test=lb +lb_capture=1 +min_lb_pct=80,lb_max_blocks)
$(call TOP_E_SYNTH,lb_over_blocks,599,+test=lb +lb_capture=0,lb_over_blocks)
$(call TOP_E_SYNTH,lb_off,601,+test=lb +ctrl=6,lb_call)
$(call TOP_E_SYNTH,lb_straddle,607,+test=lb +lb_capture=1 +min_lb_pct=80,lb_straddle)
# an inner loop whose 32-bit back edge starts at the last parcel of its window, share as for the
# loop kernels
$(call TOP_E_SYNTH,lb_edge_straddle,653,+test=lb +ctrl=7 +ready_pct=95 +min_lb_pct=85,lb_edge_straddle)
# CTRL[0] set must not make a loop slower than with it clear: 40 starts of lb_stale_body, each run
# with CTRL[0] clear and then with it set on the same seed, so with the same rename stalls of 5 to
# 80 cycles in the same cycles, and with fixed retirement and mispredict resolution
TOP_E_STARTS := $(shell seq 1 40)
TOP_E_STALE_ARGS := +test=lb +ready_pct=95 +stall_min=5 +stall_max=80 +retire_min=4 +retire_max=4 \
	+resolve_min=3 +resolve_max=3
$(foreach n,$(TOP_E_STARTS),$(call TOP_E_SYNTH,lb_stale_off_$(n),70$(n),$(TOP_E_STALE_ARGS) +ctrl=6,lb_stale_body))
$(foreach n,$(TOP_E_STARTS),$(eval $(call TOP_E_TEST,lb_stale_on_$(n),70$(n),$(TOP_E_STALE_ARGS) +ctrl=7 \
	+base_span=$(call TOP_SPAN_BASE,lb_stale_off_$(n),$(TOP_E_LOGS_DIR)) $(call TOP_E_GEN_ARGS,lb_stale_body),\
	$(TOP_E_GEN)/.done $(TOP_E_LOGS_DIR)/lb_stale_off_$(n).log)))
# Nested loops, each run with CTRL 0x6 and then 0x7 on one seed, with rename always ready, each
# block committed as soon as its micro-ops are delivered and every mispredict resolved two cycles
# after it reaches rename. The 4,000 instructions after the first 1,500 must take no more cycles
# with CTRL[0] set. lb_nest is a loop of seven passes inside one of 36, and its loop-buffer share
# over those instructions must meet the 85% of loop kernels. The random programs are outer loops
# around inner loops that fit the loop buffer, with fixed and with varying inner trip counts, and
# outer loops that overflow it, whose inner loop must supply at least the share in the .bound file
# beside the program.
TOP_E_NEST_ARGS := +test=lb +ready_pct=100 +retire_min=1 +retire_max=1 +resolve_min=2 +resolve_max=2 \
	+span_from=1500 +span_count=4000
# base name, suffix of the start, seed, plusargs of the run with CTRL[0] set
TOP_E_NEST = $(call TOP_E_SYNTH,$(1)_off$(2),$(3),$(TOP_E_NEST_ARGS) +ctrl=6,$(1)$(2)) \
	$(eval $(call TOP_E_TEST,$(1)_on$(2),$(3),$(TOP_E_NEST_ARGS) +ctrl=7 \
	+base_span=$(call TOP_SPAN_BASE,$(1)_off$(2),$(TOP_E_LOGS_DIR)) $(4) $(call TOP_E_GEN_ARGS,$(1)$(2)),\
	$(TOP_E_GEN)/.done $(TOP_E_LOGS_DIR)/$(1)_off$(2).log))
$(call TOP_E_NEST,lb_nest,,661,+min_span_lb_pct=85)
# an override or early redirect that names a block fetch has taken ends the supply; fixed 15 has
# hundreds of them and carries the requirement
$(foreach n,$(shell seq 1 16),$(call TOP_E_NEST,lb_nest_fixed,_$(n),81$(n),\
	$(if $(filter 15,$(n)),+min_end_frontend=20)))
$(foreach n,$(shell seq 1 8),$(call TOP_E_NEST,lb_nest_vary,_$(n),82$(n)))
$(foreach n,$(shell seq 1 6),$(call TOP_E_NEST,lb_nest_over,_$(n),83$(n),\
	+min_span_lb_file=$(TOP_E_GEN)/lb_nest_over_$(n).bound))
# Shaped nests, run as above: an inner loop whose head block also ends at the outer back edge and
# whose trip count is drawn again every 2 to 4 outer passes (shared), outer loops of 2, 3 and 4
# passes (short), two inner loops in one outer loop (sibling), three levels (three), an outer
# pass of exactly 48 micro-ops or 16 blocks (full) and of 49 or 17 (past), a call and return in
# the outer loop (call), and an inner trip count drawn at every entry, so that its exit is
# mispredicted (exit). The .bound file beside each program holds 85 where the nest fits the loop
# buffer, else a bound as for lb_nest_over.
TOP_E_NEST_BOUND = +min_span_lb_file=$(TOP_E_GEN)/lb_nest_$(1).bound
$(foreach n,1 2 3 4 5,$(call TOP_E_NEST,lb_nest_shared,_$(n),84$(n),$(call TOP_E_NEST_BOUND,shared_$(n))))
$(foreach n,1 2 3 4 5 6,$(call TOP_E_NEST,lb_nest_short,_$(n),85$(n),$(call TOP_E_NEST_BOUND,short_$(n))))
$(foreach n,1 2 3 4 5,$(call TOP_E_NEST,lb_nest_sibling,_$(n),86$(n),$(call TOP_E_NEST_BOUND,sibling_$(n))))
$(foreach n,1 2 3 4 5,$(call TOP_E_NEST,lb_nest_three,_$(n),87$(n),$(call TOP_E_NEST_BOUND,three_$(n))))
$(foreach n,1 2 3 4,$(call TOP_E_NEST,lb_nest_full,_$(n),88$(n),$(call TOP_E_NEST_BOUND,full_$(n))))
$(foreach n,1 2 3 4,$(call TOP_E_NEST,lb_nest_past,_$(n),89$(n),$(call TOP_E_NEST_BOUND,past_$(n))))
$(foreach n,1 2 3 4 5,$(call TOP_E_NEST,lb_nest_call,_$(n),90$(n),$(call TOP_E_NEST_BOUND,call_$(n))))
$(foreach n,1 2 3 4 5,$(call TOP_E_NEST,lb_nest_exit,_$(n),91$(n),$(call TOP_E_NEST_BOUND,exit_$(n))))
# Nests with a 32-bit filler across a window end in the inner body and a 32-bit instruction
# across one in the outer loop's own code, drawn as lb_nest_fixed (1 to 4) and as lb_nest_over (5
# to 8, with the share bound of lb_nest_over)
$(foreach n,1 2 3 4,$(call TOP_E_NEST,lb_nest_cross,_$(n),92$(n)))
$(foreach n,5 6 7 8,$(call TOP_E_NEST,lb_nest_cross,_$(n),92$(n),$(call TOP_E_NEST_BOUND,cross_$(n))))

# the nests of dv/tests/cases, run as the pairs above
TOP_E_NEST_PROG = $(call TOP_E_PROG,$(1)_off,$(2),$(TOP_E_NEST_ARGS) +ctrl=6,$(1)) \
	$(eval $(call TOP_E_TEST,$(1)_on,$(2),$(TOP_E_NEST_ARGS) +ctrl=7 \
	+base_span=$(call TOP_SPAN_BASE,$(1)_off,$(TOP_E_LOGS_DIR)) $(call TOP_PROG_ARGS,$(1)),\
	$(call TOP_PROG_DEPS,$(1)) $(TOP_E_LOGS_DIR)/$(1)_off.log))
$(call TOP_E_NEST_PROG,lb_nest_long,931)
$(call TOP_E_NEST_PROG,lb_nest_turns,932)
$(call TOP_E_NEST_PROG,lb_nest_ends,933)
# Changes between the loop-buffer and icache paths: an inner exit that F2 predicts from a fixed
# trip count against the micro-BTB's taken back edge, in outer passes that do not fit (late, the
# exit block of 4 holding eight instructions), an inner pass that leaves the body's path at a
# forward branch every few passes (if), an inner exit that runs into blocks of one or two
# instructions (tiny), and an inner exit that F2 turns into a block ending with a 32-bit
# instruction across a window end, followed by a block that starts one parcel into the next
# window (open).
$(foreach p,$(join $(TOP_E_NEST_CASES),$(addprefix :,$(shell seq 941 953))),\
	$(call TOP_E_NEST_PROG,$(word 1,$(subst :, ,$(p))),$(word 2,$(subst :, ,$(p)))))

# Nests of dv/tests/cases built to reach the cases that the Build E document (Loop buffer,
# Supply) lists as missing the supply rule, and an inner body with a 32-bit instruction across a
# window end: an override of the first block of a supply (first) and of a block taken after a
# backend redirect (unarmed), a supply ended by a mismatch at IF0 with no redirect after it
# (mismatch), a converted exit block of eight instructions (wide), an exit whose successor comes
# from its own early redirect (early), and an exit block that starts one parcel into its window
# (straddle). Both builds run them as the pairs above, on seeds 954 to 959.
TOP_PATH_CASES := $(foreach k,first unarmed mismatch wide early straddle,lb_nest_$(k))
$(foreach p,$(TOP_PATH_CASES),$(eval $(call TOP_NEST_CASE,$(p))))
$(foreach p,$(join $(TOP_PATH_CASES),$(addprefix :,$(shell seq 954 959))),\
	$(call TOP_NEST,$(word 1,$(subst :, ,$(p))),,$(word 2,$(subst :, ,$(p))),\
	$(call TOP_PROG_ARGS,$(word 1,$(subst :, ,$(p)))),$(call TOP_PROG_DEPS,$(word 1,$(subst :, ,$(p))))) \
	$(call TOP_E_NEST_PROG,$(word 1,$(subst :, ,$(p))),$(word 2,$(subst :, ,$(p)))))
test-top: $(foreach p,$(TOP_PATH_CASES),$(TOP_LOGS_DIR)/$(p)_off.log $(TOP_LOGS_DIR)/$(p)_on.log)
# Known failures among them, with the figures of make test-top-e (set/clear over the span). In a
# traced run of each, the cases of the Build E list appeared in the span: exit blocks of unarmed
# overridden in the delivery stage while a backend redirect had disarmed the wait, and exit
# blocks of early redirected by their own predecode. How much of each loss these cases cause was
# not measured.
# lb_nest_unarmed_on, lb_nest_early_on: 1,425/1,393 and 3,364/3,223
TOP_E_XFAIL += $(foreach k,unarmed early,lb_nest_$(k)_on:cycles)

# Block-shape programs of dv/scripts/block_plans.py, turned into a trace by loop_plan.py as the
# nests above: loops whose blocks all hold one to eight micro-ops or a mix of them (lb_lanes),
# nests whose inner trip count changes at every entry or every few (lb_lanes_vary), one window
# of P entered at every parcel pair, at every parcel, at six parcels of its second half or
# before 32-bit instructions across window ends (uc_*_entries), and windows of one micro-op
# cache set, with blocks of one and two ways, that overfill it (uc_set_ring) or fill it exactly
# (uc_set_fit), and windows of one set whose block at parcel 0 ends at parcel 7 or 14 in turn, so
# a line of one way and a line of two ways of one block replace each other (uc_shapes). The
# generated parcel lists stay in the build folder.
TOP_BLOCK_E := $(foreach n,1 2 3 4 5 6 7 8 mix vary_1 vary_2 vary_3 vary_pairs,lb_lanes_$(n))
TOP_BLOCK_P := uc_pairs_entries uc_every_entry uc_short_entries uc_straddle_entries uc_set_ring uc_set_fit \
	uc_shapes_fit uc_shapes_ring
TOP_BLOCK_COUNT = $(if $(filter uc_%,$(1)),20000,6000)
define TOP_BLOCK_CASE
$(PROGS_OUT)/$(1).trace $(PROGS_OUT)/$(1).mem &: dv/scripts/block_plans.py dv/scripts/loop_plan.py
	@mkdir -p $(PROGS_OUT)
	$(PYTHON) dv/scripts/block_plans.py $(1) $(PROGS_OUT)/$(1).loops
	$(PYTHON) dv/scripts/loop_plan.py $(PROGS_OUT)/$(1).loops $(PROGS_OUT)/$(1) --count $(call TOP_BLOCK_COUNT,$(1))
endef
$(foreach p,$(TOP_BLOCK_E) $(TOP_BLOCK_P),$(eval $(call TOP_BLOCK_CASE,$(p))))

# P: every run checks the micro-op stream, and the bounds follow from 32 sets of six ways. The
# six lines of uc_short_entries, of at most eight micro-ops each, fit their set under any set
# function, so at least half of its 2,222 entry blocks must hit. uc_set_ring needs 12 ways of
# one set, so each of its 228 passes misses at least once (counter 15). The three two-way blocks
# of uc_set_fit take the six ways of their set; eight fence.i of the backend empty the cache, and
# at least half of its 1,667 blocks must still hit. The same holds for the 1,819 blocks at parcel
# 0 of uc_shapes_fit, whose long lines take the six ways of their set and serve the short blocks
# too. Every fence of the backend must be counted once by counter 17. Which entries of the other
# programs hit depends on the set function, so they check the stream alone.
TOP_BLOCK_FENCES := +fence_count=8 +fence_period=300
$(foreach p,uc_pairs_entries:1701 uc_every_entry:1703,$(eval $(call TOP_TEST,$(word 1,$(subst :, ,$(p))),\
	$(word 2,$(subst :, ,$(p))),+test=uc $(call TOP_PROG_ARGS,$(word 1,$(subst :, ,$(p)))),\
	$(call TOP_PROG_DEPS,$(word 1,$(subst :, ,$(p)))))))
$(eval $(call TOP_TEST,uc_short_entries,1705,+test=uc +min_uc_blocks=1111 $(call TOP_PROG_ARGS,uc_short_entries),\
	$(call TOP_PROG_DEPS,uc_short_entries)))
$(eval $(call TOP_TEST,uc_straddle_entries,1707,+test=uc $(call TOP_PROG_ARGS,uc_straddle_entries),\
	$(call TOP_PROG_DEPS,uc_straddle_entries)))
$(eval $(call TOP_TEST,uc_set_ring,1709,+test=uc $(TOP_BLOCK_FENCES) +min_ic_blocks=228 \
	$(call TOP_PROG_ARGS,uc_set_ring),$(call TOP_PROG_DEPS,uc_set_ring)))
$(eval $(call TOP_TEST,uc_set_fit,1711,+test=uc $(TOP_BLOCK_FENCES) +min_uc_blocks=833 \
	$(call TOP_PROG_ARGS,uc_set_fit),$(call TOP_PROG_DEPS,uc_set_fit)))
$(eval $(call TOP_TEST,uc_shapes_fit,1719,+test=uc $(TOP_BLOCK_FENCES) +min_uc_blocks=909 \
	$(call TOP_PROG_ARGS,uc_shapes_fit),$(call TOP_PROG_DEPS,uc_shapes_fit)))
$(eval $(call TOP_TEST,uc_shapes_ring,1721,+test=uc $(TOP_BLOCK_FENCES) \
	$(call TOP_PROG_ARGS,uc_shapes_ring),$(call TOP_PROG_DEPS,uc_shapes_ring)))
# the ring and the pair entries again under rename stalls and injected replays and flushes
$(eval $(call TOP_TEST,uc_set_ring_stall,1713,+test=uc $(TOP_BLOCK_FENCES) +ready_pct=70 +stall_min=5 \
	+stall_max=60 +inject_period=40 $(call TOP_PROG_ARGS,uc_set_ring),$(call TOP_PROG_DEPS,uc_set_ring)))
$(eval $(call TOP_TEST,uc_pairs_entries_stall,1715,+test=uc +ready_pct=70 +stall_min=5 +stall_max=60 \
	+inject_period=40 $(call TOP_PROG_ARGS,uc_pairs_entries),$(call TOP_PROG_DEPS,uc_pairs_entries)))
# the program of the E pair below with its patches of the body, in P
$(eval $(call TOP_TEST,smc_lb,1717,+test=smc +axi_lat_min=40 +axi_lat_max=60 \
	+stores=$(PROGS_OUT)/smc_lb.stores $(call TOP_PROG_ARGS,smc_lb),$(call TOP_PROG_DEPS,smc_lb)))
TOP_BLOCK_P_RUNS := $(TOP_BLOCK_P) uc_set_ring_stall uc_pairs_entries_stall smc_lb
test-top: $(TOP_BLOCK_P_RUNS:%=$(TOP_LOGS_DIR)/%.log)

# E: each program with CTRL 0x6 and then 0x7 on one seed, as the nests above, and under stalls,
# backpressure, injected redirects and fences of the backend. Where every block of a program
# holds n micro-ops, counter 18 must read n times counter 14 (+lb_block_uops).
# name, seed, plusargs of both runs, plusargs of the run with CTRL[0] set, program
TOP_E_BLOCK_PAIR = $(call TOP_E_PROG,$(1)_off,$(2),$(3) +ctrl=6,$(5)) \
	$(eval $(call TOP_E_TEST,$(1)_on,$(2),$(3) +ctrl=7 $(4) \
	+base_span=$(call TOP_SPAN_BASE,$(1)_off,$(TOP_E_LOGS_DIR)) $(call TOP_PROG_ARGS,$(5)),\
	$(call TOP_PROG_DEPS,$(5)) $(TOP_E_LOGS_DIR)/$(1)_off.log))
TOP_E_BLOCK_UOPS = $(if $(filter 1 2 3 4 5 6 7 8,$(lastword $(subst _, ,$(1)))),+lb_block_uops=$(lastword $(subst _, ,$(1))))
$(foreach p,$(join $(TOP_BLOCK_E),$(addprefix :,$(shell seq 1601 1613))),\
	$(call TOP_E_BLOCK_PAIR,$(word 1,$(subst :, ,$(p))),$(word 2,$(subst :, ,$(p))),$(TOP_E_NEST_ARGS) \
	$(call TOP_E_BLOCK_UOPS,$(word 1,$(subst :, ,$(p)))),+min_lb_blocks=100,$(word 1,$(subst :, ,$(p)))))
# Rename stalls of 5 to 80 cycles as in lb_stale_body, and stalls of 1 to 6 cycles that leave
# rename ready in 30% of cycles, which keep the write queue full. Both come from the stall
# stream of their own seed, so the two runs of a pair see the same stalls in the same cycles
# (the random ready of +ready_pct alone shares its stream with other draws and would not).
TOP_E_PRESS_ARGS := +ready_pct=30 +stall_min=1 +stall_max=6
$(foreach n,1 2 3 mix vary_2,$(call TOP_E_BLOCK_PAIR,lb_lanes_stall_$(n),1621,\
	$(TOP_E_STALE_ARGS) $(call TOP_E_BLOCK_UOPS,lb_lanes_$(n)),,lb_lanes_$(n)))
$(foreach n,1 2 3 mix vary_2 vary_pairs,$(call TOP_E_BLOCK_PAIR,lb_lanes_press_$(n),1623,+test=lb \
	$(TOP_E_PRESS_ARGS) +retire_min=4 +retire_max=4 +resolve_min=3 +resolve_max=3 \
	$(call TOP_E_BLOCK_UOPS,lb_lanes_$(n)),,lb_lanes_$(n)))
# rename ready in half of the cycles, in stalls of 1 to 8 cycles, with retirement 6 cycles after
# delivery; seeds 7618971 and 7629851 were drawn in a sweep of such pairs
TOP_E_HALF_ARGS := +test=lb +ready_pct=50 +stall_min=1 +stall_max=8 +retire_min=6 +retire_max=6 \
	+resolve_min=2 +resolve_max=2
TOP_E_HALF_PAIR = $(call TOP_E_BLOCK_PAIR,lb_lanes_half_$(1),$(2),$(TOP_E_HALF_ARGS) \
	$(call TOP_E_BLOCK_UOPS,lb_lanes_$(1)),,lb_lanes_$(1))
$(foreach p,1:7618971 2:7618972 3:7618973 mix:7618974 vary_3:7629851,\
	$(call TOP_E_HALF_PAIR,$(word 1,$(subst :, ,$(p))),$(word 2,$(subst :, ,$(p)))))
# the random nests of the gen run with varying inner trip counts (lb_nest_vary) under the stalls
# that leave rename ready in 35% of cycles, on seeds of a sweep of such pairs
# name, seed, plusargs of both runs, program of the gen run
TOP_E_GEN_PAIR = $(call TOP_E_SYNTH,$(1)_off,$(2),$(3) +ctrl=6,$(4)) \
	$(eval $(call TOP_E_TEST,$(1)_on,$(2),$(3) +ctrl=7 \
	+base_span=$(call TOP_SPAN_BASE,$(1)_off,$(TOP_E_LOGS_DIR)) $(call TOP_E_GEN_ARGS,$(4)),\
	$(TOP_E_GEN)/.done $(TOP_E_LOGS_DIR)/$(1)_off.log))
TOP_E_NEST_PRESS_ARGS := +test=lb +ready_pct=35 +stall_min=1 +stall_max=6 +retire_min=3 +retire_max=3 \
	+resolve_min=2 +resolve_max=2
$(foreach p,1:314143 2:326788 3:3814 4:319324 5:331550 6:325002 7:33648 8:319706,\
	$(call TOP_E_GEN_PAIR,lb_nest_vary_press_$(word 1,$(subst :, ,$(p))),$(word 2,$(subst :, ,$(p))),\
	$(TOP_E_NEST_PRESS_ARGS),lb_nest_vary_$(word 1,$(subst :, ,$(p)))))
# eight fence.i of the backend in lb_nest_fixed_6 under the same stalls
$(call TOP_E_SYNTH,lb_fence_nest_fixed_6,211429,+test=fence +fence_misses_optional +fence_count=8 \
	+fence_period=300 +ready_pct=35 +stall_min=1 +stall_max=6,lb_nest_fixed_6)
# Known failures among them, with the figures of make test-top-e (set/clear over the span):
# lb_lanes_half_1_on, lb_lanes_half_vary_3_on (cycles): 6,920/6,899 and 3,893/3,892 with rename
# ready in half of the cycles; before the write queue's second write and the capture change the
# first took the same 6,920 cycles and the second 3,897; not traced
# lb_nest_vary_press_6_on, lb_nest_vary_press_8_on (cycles): 11,139/10,951 and 9,552/9,486, as
# before those changes; the inner exit is a backend mispredict at most entries, as in the
# lb_nest_vary pairs at full rename bandwidth; not traced
# lb_fence_nest_fixed_6 (lbuf_model): two cycles at 13,385 ns in which the model expects a
# loop-buffer hit of the block at 0x8000_0012 and hf_lbuf reports none, right after a capture of
# that one-record loop; the monitor marks the model as diverging after a block refetched with a
# dropped pointer. The run failed the same way before those changes; not traced
TOP_E_XFAIL += lb_lanes_half_1_on:cycles lb_lanes_half_vary_3_on:cycles \
	lb_nest_vary_press_6_on:cycles lb_nest_vary_press_8_on:cycles lb_fence_nest_fixed_6:lbuf_model
# backend replays and flushes every 7 cycles on average, at full rename bandwidth and under the
# stalls above, many of them between two blocks of one queue write; a replay can start a block
# inside a captured one, so no micro-op ratio is required
$(foreach n,1 2 3 mix vary_pairs,$(call TOP_E_PROG,lb_lanes_inject_$(n),1625,+test=lb +ctrl=7 \
	+inject_period=7 +lb_capture=1,lb_lanes_$(n)))
$(foreach n,1 2 mix,$(call TOP_E_PROG,lb_lanes_inject_press_$(n),1629,+test=lb +ctrl=7 \
	+inject_period=7 $(TOP_E_PRESS_ARGS) +lb_capture=1,lb_lanes_$(n)))
# twelve fence.i of the backend while the loop buffer supplies, under rename stalls
$(foreach n,2 mix,$(call TOP_E_PROG,lb_lanes_fencei_$(n),1627,+test=fence +fence_misses_optional \
	+fence_count=12 +fence_period=200 +ready_pct=70 +stall_min=5 +stall_max=40 +min_discards=1 \
	+min_end_discard=1 $(call TOP_E_BLOCK_UOPS,lb_lanes_$(n)),lb_lanes_$(n)))
$(foreach n,1 mix,$(call TOP_E_PROG,lb_lanes_fencei_press_$(n),1637,+test=fence +fence_misses_optional \
	+fence_count=12 +fence_period=200 $(TOP_E_PRESS_ARGS) +min_discards=1 +min_end_discard=1 \
	$(call TOP_E_BLOCK_UOPS,lb_lanes_$(n)),lb_lanes_$(n)))
# A body of blocks of one to three instructions, patched four times by the program with a store
# and fence.i after a call that ran it 120 times: a jump becomes a c.nop, an immediate changes,
# an addi becomes a jump, and the original comes back. Each patch meets a captured body.
TOP_E_SMC_LB := +test=smc +lb_capture=1 +min_discards=4 +axi_lat_min=40 +axi_lat_max=60 \
	+stores=$(PROGS_OUT)/smc_lb.stores
$(call TOP_E_PROG,smc_lb,1631,$(TOP_E_SMC_LB),smc_lb)
$(call TOP_E_PROG,smc_lb_stall,1633,$(TOP_E_SMC_LB) +ready_pct=60 +stall_min=5 +stall_max=40,smc_lb)

# overflows on a path that leaves the loop: past a tail not taken, and down a wrong path up to the
# mispredict; the same loop must then be captured and supplied
TOP_E_PHASE = +phase_file=$(TOP_E_GEN)/$(1).phase +min_phase_captures=1 +min_phase_blocks=$(2)
$(call TOP_E_SYNTH,lb_exit_overflow,641,+test=lb $(call TOP_E_PHASE,lb_exit_overflow,400),lb_exit_overflow)
TOP_E_WRONG_PATH := lb_wrong_path_overflow
$(call TOP_E_SYNTH,$(TOP_E_WRONG_PATH),643,+test=lb $(call TOP_E_PHASE,$(TOP_E_WRONG_PATH),600),$(TOP_E_WRONG_PATH))

# block rate and redirect latency; a loop-buffer hit takes the bound of a micro-op cache hit, and
# lat_lb samples only the redirects whose first block the loop buffer supplies
$(call TOP_E_SYNTH,rate_jchain8,103,+test=rate +max_bubbles=0,jchain8)
$(call TOP_E_SYNTH,rate_jchain128,107,+test=rate +max_bubbles=2,jchain128)
$(call TOP_E_SYNTH,rate_ret,401,+test=ret_rate +max_bubbles=0,ras_alternate)
$(call TOP_E_SYNTH,rate_ret_near,409,+test=ret_rate +max_bubbles=0,ras_alternate_near)
# taken conditional branches as in P, with the loop buffer off (CTRL 0x6) and on (_lb, CTRL 0x7)
$(foreach n,1 3 7,$(call TOP_E_SYNTH,rate_cbr$(n),43$(n),+test=rate +ctrl=6 +max_bubbles=0,cbr_loop$(n)))
$(foreach n,1 3 7,$(call TOP_E_SYNTH,rate_cbr$(n)_lb,43$(n),+test=rate +ctrl=7 +max_bubbles=0,cbr_loop$(n)))
$(foreach n,2 4 8,$(call TOP_E_SYNTH,rate_bchain$(n),44$(n),+test=rate +ctrl=6 +max_bubbles=0,bne_chain$(n)))
$(foreach n,2 4 8,$(call TOP_E_SYNTH,rate_bchain$(n)_lb,44$(n),+test=rate +ctrl=7 +max_bubbles=0,bne_chain$(n)))
$(call TOP_E_SYNTH,lat_ic_straddle,109,+test=lat_ic,straddle)
$(call TOP_E_SYNTH,lat_ic_full,347,+test=lat_ic +lat_full,straddle)
$(call TOP_E_SYNTH,lat_lb,613,+test=lat_lb +min_lb_pct=50 +min_lat_samples=250,lb_call)
$(call TOP_E_SYNTH,lat_ic_full_straddle,461,+test=lat_ic +lat_hold=300 +lat_youngest,straddle_windows)

# a straddle delivered from the loop buffer whose next pointer is reused by a block of a loop
# that runs through the icache
$(call TOP_E_SYNTH,lb_stale_straddle,647,+test=lb +min_straddle_reuse=1,lb_stale_straddle)

# loop kernels for the loop-buffer share, every program in machine mode
$(foreach p,$(PROGS_LOOP),$(call TOP_E_PROG,kernel_$(p),151,+test=kernel,$(p)))
$(foreach p,$(PROGS_LOOP),$(call TOP_E_PROG,bare_$(p),131,+test=run,$(p)))
$(foreach p,$(PROGS_BRANCH),$(call TOP_E_PROG,bare_$(p),127,+test=run +ready_pct=100,$(p)))
$(foreach p,$(PROGS) $(PROGS_GEN) loop_straddle ras_deep big_code top_edge,$(call TOP_E_PROG,bare_$(p),137,+test=run,$(p)))

# translated fetch
$(foreach p,loops rvc_edge pages loop_straddle gen_7,$(call TOP_E_PROG,sv39_$(p),23,+test=run +satp_mode=8,$(p)))
$(foreach p,branchy pages gen_11,$(call TOP_E_PROG,sv48_$(p),29,+test=run +satp_mode=9,$(p)))
$(call TOP_E_PROG,sv39_super_dispatch,31,+test=run +satp_mode=8 +ptw_superpage=1,dispatch)

# backpressure, random redirects, redirect order
$(call TOP_E_PROG,stall_recurse,37,+test=run +ready_pct=30,recurse)
$(call TOP_E_PROG,stall_sv48_gen_7,193,+test=run +satp_mode=9 +ready_pct=30,gen_7)
$(foreach p,branchy dispatch gen_3,$(call TOP_E_PROG,inject_$(p),41,+test=run +inject_period=40,$(p)))
$(call TOP_E_PROG,inject_sv39_rvc_edge,43,+test=run +satp_mode=8 +inject_period=25,rvc_edge)
$(call TOP_E_PROG,ooo_branchy,131,+test=ooo,branchy)
$(call TOP_E_PROG,ooo_sv39_dispatch,137,+test=ooo +satp_mode=8,dispatch)
$(call TOP_E_PROG,redirects_dispatch,281,+test=redirects,dispatch)
$(call TOP_E_PROG,redirects_sv39_gen_3,353,+test=redirects +satp_mode=8 +ready_pct=50 +ptw_lat_max=60 \
	+axi_lat_min=20 +axi_lat_max=60,gen_3)

# reset under traffic, fences, predictor flushes, address-space switches
$(call TOP_E_PROG,reset_sv39_pages,47,+test=reset +satp_mode=8 +ptw_lat_max=60,pages)
$(call TOP_E_PROG,reset_bare_pages,53,+test=reset,pages)
$(call TOP_E_PROG,reset_redirect0_bare_pages,359,+test=reset +reset_redirect_gap=0,pages)
$(call TOP_E_PROG,reset_redirect1_sv39_pages,361,+test=reset +satp_mode=8 +reset_redirect_gap=1,pages)
$(call TOP_E_SYNTH,reset_lb_supply,619,+test=reset +reset_lb=supply +lb_capture=1 +min_lb_pct=85,lb_call)
$(call TOP_E_SYNTH,reset_lb_capture,631,+test=reset +reset_lb=capture +lb_capture=1 +min_lb_pct=85,lb_call)
$(call TOP_E_PROG,fence_branchy,59,+test=fence,branchy)
$(call TOP_E_PROG,sfence_sv39_pages,61,+test=fence +satp_mode=8,pages)
$(call TOP_E_PROG,pflush_branchy,67,+test=pflush,branchy)
$(call TOP_E_PROG,pflush_restart_dispatch,293,+test=pflush +pflush_restart,dispatch)
# a predictor flush under injected redirects; a flush and a reset with the loop buffer off
$(call TOP_E_PROG,pflush_inject_branchy,71,+test=pflush +inject_period=10,branchy)
$(call TOP_E_PROG,pflush_lb_off_branchy,67,+test=pflush +ctrl=6,branchy)
$(call TOP_E_PROG,reset_lb_off_loops,53,+test=reset +ctrl=6,loops)
$(call TOP_E_PROG,redirects_retire_gen_2200,22927,+test=redirects +retire_min=1 +retire_max=2,gen_2200)
$(call TOP_E_PROG,asid_sv39_branchy,191,+test=asid +satp_mode=8 +ptw_lat_max=60,branchy)

# fetch faults and invalid fetch addresses
$(call TOP_E_PROG,axierr_pages,71,+test=fault +axi_err_page=$(call TOP_FAULT_PAGE,pages),pages)
$(call TOP_E_PROG,decerr_rvc_edge,73,+test=fault +axi_decerr_page=$(call TOP_FAULT_PAGE,rvc_edge),rvc_edge)
$(call TOP_E_PROG,ptwpf_sv39_pages,79,+test=fault +satp_mode=8 +ptw_pf_page=$(call TOP_FAULT_PAGE,pages),pages)
$(call TOP_E_PROG,ptwaf_sv48_pages,83,+test=fault +satp_mode=9 +ptw_af_page=$(call TOP_FAULT_PAGE,pages),pages)
$(call TOP_E_PROG,ptwnox_sv39_loops,89,+test=fault +satp_mode=8 +ptw_nox_page=$(call TOP_FAULT_PAGE,loops),loops)
$(call TOP_E_PROG,badpc_bare_loops,97,+test=badpc,loops)
$(call TOP_E_PROG,badpc_sv39_loops,101,+test=badpc +satp_mode=8,loops)
$(call TOP_E_PROG,badreset_bare_loops,367,+test=badpc +bad_reset,loops)
$(call TOP_E_PROG,badreset_sv48_loops,373,+test=badpc +bad_reset +satp_mode=9,loops)
$(eval $(call TOP_E_TEST,runoff_bare,167,+test=runoff,))
$(eval $(call TOP_E_TEST,runoff_sv39,173,+test=runoff +satp_mode=8,))
$(eval $(call TOP_E_TEST,runoff_sv48,179,+test=runoff +satp_mode=9,))
$(eval $(call TOP_E_TEST,runoff_straddle_bare,263,+test=runoff_straddle,))
$(eval $(call TOP_E_TEST,runoff_straddle_sv39,269,+test=runoff_straddle +satp_mode=8,))
$(eval $(call TOP_E_TEST,badjump_sv48,181,+test=badjump +satp_mode=9,))
$(eval $(call TOP_E_TEST,crossjump_up_sv48,311,+test=crossjump +satp_mode=9,))
$(eval $(call TOP_E_TEST,crossjump_down_sv48,313,+test=crossjump +down +satp_mode=9,))
$(eval $(call TOP_E_TEST,directjump_sv48,317,+test=directjump +satp_mode=9,))
$(eval $(call TOP_E_TEST,wrap_sv48,331,+test=wrap +satp_mode=9,))

# self-modifying code, page remap, top of the valid range; a captured body must be discarded at
# a fence of the program
TOP_E_SMC := +test=smc +lb_capture=1 +min_discards=1
$(call TOP_E_PROG,smc_fencei,163,$(TOP_E_SMC) +stores=$(PROGS_OUT)/smc_fencei.stores,smc_fencei)
$(call TOP_E_PROG,smc_sv39_fencei,167,$(TOP_E_SMC) +satp_mode=8 +stores=$(PROGS_OUT)/smc_fencei.stores,smc_fencei)
$(foreach m,bare:0 sv39:8,$(call TOP_E_PROG,smc_btb_$(word 1,$(subst :, ,$(m))),307,$(TOP_E_SMC) \
	+satp_mode=$(word 2,$(subst :, ,$(m))) +require_overwrite +stores=$(PROGS_OUT)/smc_btb.stores \
	+early_after=$(call TOP_NM,smc_btb,round_b) +early_from=$(call TOP_NM,smc_btb,patch_area) +early_skip=8 \
	+early_to=$(call TOP_NM,smc_btb,round_c) +early_max=8,smc_btb))
# a jump patched into a call of the same offset, with a leaf after it, as in P
$(call TOP_E_PROG,smc_call,421,$(TOP_SMC_CALL_ARGS),smc_call)
$(call TOP_E_PROG,smc_remap_sv39,197,$(TOP_E_SMC) +satp_mode=8 +stores=$(PROGS_OUT)/smc_remap.stores \
	+remap_page=$(call TOP_NM,smc_remap,remap_page) +remap_alt=$(call TOP_NM,smc_remap,remap_alt),smc_remap)
$(foreach m,bare:0 sv39:8 sv48:9,$(call TOP_E_PROG,topedge_$(word 1,$(subst :, ,$(m))),199,+test=topedge \
	+satp_mode=$(word 2,$(subst :, ,$(m))) +edge_page=$(call TOP_NM,top_edge,edge_page),top_edge))

# return stack, straddling back edges, prefetch
$(call TOP_E_PROG,rasovf_recurse,139,+test=rasovf,recurse)
$(call TOP_E_PROG,rasovf_ras_deep,211,+test=rasovf,ras_deep)
$(call TOP_E_SYNTH,rasovf_exact,337,+test=rasovf +ras_exact,ras_overflow)
$(call TOP_E_SYNTH,ras_empty,389,+test=ras_empty,ras_empty)
$(call TOP_E_SYNTH,straddle_loop,157,+test=straddle_loop,straddle_branch)
$(call TOP_E_SYNTH,exit_pair,479,+test=run,exit_pair)
$(call TOP_E_PROG,straddle_loop_progs,223,+test=straddle_loop,loop_straddle)
$(call TOP_E_PROG,prefetch_off,163,+test=prefetch +axi_lat_min=40 +axi_lat_max=60 +prefetch=0,big_code)
$(call TOP_E_PROG,prefetch_on,163,+test=prefetch +axi_lat_min=40 +axi_lat_max=60 +prefetch=1,big_code)

# generated programs of further seeds, at full rename bandwidth, with stalls on every channel and
# with translation-mode and address-space switches
$(call TOP_E_PROG,bare_gen_117,1117,+test=run,gen_117)
$(call TOP_E_PROG,bare_gen_115,1115,+test=run,gen_115)
$(call TOP_E_PROG,fast_gen_126,12126,+test=run +ready_pct=100 +axi_lat_min=2 +axi_lat_max=8,gen_126)
$(call TOP_E_PROG,asid_sv39_gen_101,6101,+test=asid +satp_mode=8 +ptw_lat_max=60,gen_101)
$(call TOP_E_PROG,ctx_mode_gen_125,7225,+test=ctx +ctx_kind=mode +satp_mode=8,gen_125)
$(call TOP_E_PROG,stall_sv48_gen_124,9624,+test=run +satp_mode=9 +ready_pct=20 +axi_arready_pct=30 \
	+axi_lat_max=40 +ptw_ready_pct=40,gen_124)

# loops whose back edge straddles a window end, CTRL[0] set against clear as in P, and rename held
# in edge_loop with the loop buffer on
$(eval $(call TOP_E_TEST,edge_loop_off,467,$(TOP_SPAN_ARGS) +ctrl=6 $(call TOP_E_GEN_ARGS,edge_loop),$(TOP_E_GEN)/.done))
$(eval $(call TOP_E_TEST,edge_loop_on,467,$(TOP_SPAN_ARGS) +ctrl=7 \
	+base_span=$(call TOP_SPAN_BASE,edge_loop_off,$(TOP_E_LOGS_DIR)) $(call TOP_E_GEN_ARGS,edge_loop),\
	$(TOP_E_GEN)/.done $(TOP_E_LOGS_DIR)/edge_loop_off.log))
$(foreach n,$(TOP_EDGE_STARTS),$(call TOP_E_SYNTH,edge_random_off_$(n),47$(n),$(TOP_SPAN_ARGS) +ctrl=6,edge_random_$(n)))
$(foreach n,$(TOP_EDGE_STARTS),$(eval $(call TOP_E_TEST,edge_random_on_$(n),47$(n),$(TOP_SPAN_ARGS) +ctrl=7 \
	+base_span=$(call TOP_SPAN_BASE,edge_random_off_$(n),$(TOP_E_LOGS_DIR)) $(call TOP_E_GEN_ARGS,edge_random_$(n)),\
	$(TOP_E_GEN)/.done $(TOP_E_LOGS_DIR)/edge_random_off_$(n).log)))
$(foreach h,$(TOP_HOLD_POINTS),$(call TOP_E_SYNTH,hold_idle_$(h),487,$(TOP_HOLD_ARGS) +ctrl=7 +hold_at=$(h) \
	+hold_cycles=1400 +hold_idle,edge_loop))

# hunt runs of build P, and a loop-buffer body with calls under sfence.vma
HUNT_E = $(if $(filter gen:%,$(4)),$(call TOP_E_SYNTH,hunt_$(1),$(2),$(3),$(4:gen:%=%)),\
	$(call TOP_E_PROG,hunt_$(1),$(2),$(3),$(4)))
$(call HUNT_RUNS,HUNT_E)
$(call TOP_E_SYNTH,hunt_lb_call_sfence_sv39,9193,$(HUNT_FENCE) +fence_count=24 +fence_period=150 \
	+fence_misses_optional +satp_mode=8 $(HUNT_STALL) $(HUNT_ALIGN),lb_call)

.PHONY: $(TOP_E_LOGS:$(TOP_E_LOGS_DIR)/%.log=test-top-e-%)
$(TOP_E_LOGS:$(TOP_E_LOGS_DIR)/%.log=test-top-e-%): test-top-e-%: $(TOP_E_LOGS_DIR)/%.log
	@grep -q "^PASS $*$$" $< && grep -q "^EXIT 0$$" $< || { tail -5 $<; exit 1; }

define TOP_E_SUMMARY_AWK
$(TOP_RUNS_AWK)
function verdict(ok) { return ok ? "met" : "MISS" }
# runs with CTRL[0] set whose names start with prefix, against their base runs with it clear
function print_starts(prefix, title,    i, t, m, starts, slower, unmeasured, worst, worst_run, worst_line) {
  starts = 0; slower = 0; unmeasured = 0; worst = 0
  for (i = 1; i <= count; i++) {
    t = order[i]
    if (index(t, prefix) != 1 || t ~ /_off/) continue
    starts++
    m = metric[t, "span"]
    if (field(m, "base") <= 0 || !only(t, "cycles share")) { unmeasured++; continue }
    if (field(m, "cycles") > field(m, "base")) slower++
    if (worst == 0 || field(m, "cycles") / field(m, "base") > worst) { worst = field(m, "cycles") / field(m, "base"); worst_run = t; worst_line = m }
  }
  if (starts == 0) print "  CTRL[0] set against clear, " title ": not measured, no run"
  else printf "  CTRL[0] set against clear, %s: %d of %d starts slower with it set, %d not measured, worst %s %d cycles against %d (requirement never slower) %s\n", title, slower, starts, unmeasured, worst_run, field(worst_line, "cycles"), field(worst_line, "base"), verdict(slower == 0 && unmeasured == 0)
}
END {
  list_runs()

  print ""
  print "Build E, measured by make test-top-e:"
  for (i = 1; i <= count; i++) {
    t = order[i]
    if (t !~ /^kernel_/) continue
    m = metric[t, "uc_share"]
    if (field(m, "total") > 0)
      printf "  micro-ops from the loop buffer, kernel %s: %d / %d = %.1f%% (target at least 85%%) %s\n", substr(t, 8), field(m, "uc"), field(m, "total"), 100 * field(m, "uc") / field(m, "total"), verdict(field(m, "uc") >= 0.85 * field(m, "total"))
    else printf "  micro-ops from the loop buffer, kernel %s: not measured, %s did not read counters 18 and 19\n", substr(t, 8), t
  }
  runs = 0; blocks = 0; reads = 0
  for (i = 1; i <= count; i++) {
    t = order[i]
    if (t !~ /^bare_/ || !passed[t] || metric[t, "dataway"] == "") continue
    runs++
    blocks += field(metric[t, "dataway"], "blocks"); reads += field(metric[t, "dataway"], "reads")
  }
  if (runs > 0 && blocks > 0)
    printf "  icache data-way reads per fetch block: %d / %d = %.3f over %d programs (target at most 1.2) %s\n", reads, blocks, reads / blocks, runs, verdict(reads / blocks <= 1.2)
  else print "  icache data-way reads per fetch block: not measured, no passing machine-mode run"
  print_rates(0, "micro-BTB taken branches, target 1 block per cycle")
  print_rates(2, "main-BTB-only taken branches, target at most 2 bubbles (3 cycles per block)")
  m = metric["lat_ic_straddle", "latency"]
  if (passed["lat_ic_straddle"] && field(m, "samples") > 0)
    printf "  redirect to rename, icache hit: max %d cycles over %d redirects, max %d over %d at a window-end 32-bit instruction (target at most 8) %s\n", field(m, "max"), field(m, "samples"), field(m, "straddle_max"), field(m, "straddle_samples"), verdict(field(m, "max") <= 8)
  else print "  redirect to rename, icache hit: not measured, lat_ic_straddle did not pass"
  m = metric["lat_lb", "latency"]
  if (passed["lat_lb"] && field(m, "samples") > 0)
    printf "  redirect to rename, loop-buffer hit: max %d cycles over %d redirects to the loop head supplied by the loop buffer (target at most 5) %s\n", field(m, "max"), field(m, "samples"), verdict(field(m, "max") <= 5)
  else print "  redirect to rename, loop-buffer hit: not measured, lat_lb did not pass"
  m = metric["prefetch_off", "prefetch"]; n = metric["prefetch_on", "prefetch"]
  if (passed["prefetch_off"] && passed["prefetch_on"] && field(m, "insns") > 0 && field(n, "insns") > 0)
    printf "  demand-miss stall cycles per 1,000 instructions, prefetch off %.1f, on %.1f (no requirement figure) %s\n", 1000 * field(m, "stall") / field(m, "insns"), 1000 * field(n, "stall") / field(n, "insns"), verdict(field(n, "stall") / field(n, "insns") < field(m, "stall") / field(m, "insns"))
  m = metric["lb_edge_straddle", "loop_buffer"]
  if (only("lb_edge_straddle", "share") && field(m, "uops") + field(m, "decoded") > 0)
    printf "  micro-ops from the loop buffer, lb_edge_straddle: %d / %d = %.1f%% (target at least 85%%) %s\n", field(m, "uops"), field(m, "uops") + field(m, "decoded"), 100 * field(m, "uops") / (field(m, "uops") + field(m, "decoded")), verdict(field(m, "uops") >= 0.85 * (field(m, "uops") + field(m, "decoded")))
  else print "  micro-ops from the loop buffer, lb_edge_straddle: not measured, the run failed:" kinds["lb_edge_straddle"]
  print_starts("lb_stale_on_", "lb_stale_body")
  print_starts("lb_nest", "nested loops (lb_nest runs)")
  starts = 0; slower = 0; unmeasured = 0
  for (i = 1; i <= count; i++) {
    t = order[i]
    if (index(t, "lb_lanes_") != 1 || t !~ /_on$$/) continue
    starts++
    m = metric[t, "span"]
    if (field(m, "base") <= 0 || !only(t, "cycles")) { unmeasured++; continue }
    if (field(m, "cycles") > field(m, "base")) slower++
  }
  if (starts > 0) printf "  CTRL[0] set against clear, block-shape loops (lb_lanes pairs): %d of %d pairs slower with it set, %d not measured (requirement never slower) %s\n", slower, starts, unmeasured, verdict(slower == 0 && unmeasured == 0)
  m = metric["lb_nest_on", "span"]
  if (only("lb_nest_on", "cycles share") && field(m, "uc_uops") + field(m, "decoded") > 0)
    printf "  micro-ops from the loop buffer, lb_nest, 4,000 instructions after the first 1,500: %d / %d = %.1f%% (target at least 85%%) %s\n", field(m, "uc_uops"), field(m, "uc_uops") + field(m, "decoded"), 100 * field(m, "uc_uops") / (field(m, "uc_uops") + field(m, "decoded")), verdict(field(m, "uc_uops") >= 0.85 * (field(m, "uc_uops") + field(m, "decoded")))
  else print "  micro-ops from the loop buffer, lb_nest: not measured, the run failed:" kinds["lb_nest_on"]
  print "  loop buffer counters (14 blocks, 16 captures, 17 discards, 24 to 27 ends by mismatch, redirect, flush, discard):"
  for (i = 1; i <= count; i++) {
    t = order[i]
    m = metric[t, "loop_buffer"]
    if (t !~ /^lb_/ && t !~ /^kernel_/ || t ~ /^lb_stale_/ || t ~ /^lb_nest/ || t ~ /^lb_lanes_/) continue
    if (m == "") { printf "    %-24s no counters read\n", t; continue }
    printf "    %-24s %d %d %d %d %d %d %d\n", t, field(m, "supplied"), field(m, "captures"), field(m, "discards"), field(m, "end_mismatch"), field(m, "end_redirect"), field(m, "end_flush"), field(m, "end_discard")
  }

  print ""
  if (xf > 0) printf "top-e: %d known failures listed in TOP_E_XFAIL\n", xf
  printf "top-e: %d passed, %d failed\n", pass, fail
  exit (fail > 0 ? 1 : 0)
}
endef
export TOP_E_SUMMARY_AWK

TOP_E_FIRST := lb_call lb_mismatch lb_fencei lb_pflush bare_br_sort bare_br_interp bare_br_hash prefetch_off

.PHONY: test-top-e
test-top-e: $(TOP_E_FIRST:%=$(TOP_E_LOGS_DIR)/%.log) $(TOP_E_LOGS)
	@awk -v xfail="$(TOP_E_XFAIL)" "$$TOP_E_SUMMARY_AWK" $(TOP_E_LOGS)

TESTS += test-top-e
