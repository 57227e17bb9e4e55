ENV_OUT := $(BUILD)/envA
ENV_PROG := rvc_edge
ENV_SOURCES := dv/top/hf_tb_pkg.sv dv/top/hf_tb_axi_l2.sv dv/top/hf_tb_ptw.sv dv/env/tb_env.sv
ENV_ARGS := +verilator+seed+7 +verilator+quiet +mem=$(PROGS_OUT)/$(ENV_PROG).mem +trace=$(PROGS_OUT)/$(ENV_PROG).trace \
	+axi_lat_max=12 +axi_arready_pct=60 +axi_err_page=80002 +axi_decerr_page=80005 \
	+ptw_lat_max=10 +ptw_ready_pct=70 +ptw_pf_page=80007 +ptw_af_page=80009

.PHONY: test-env
TESTS += test-env

$(ENV_OUT)/obj/Vtb_env: $(ENV_SOURCES) rtl/include/hf_defs.vh
	@mkdir -p $(ENV_OUT)
	$(VERILATOR) $(UNIT_VFLAGS) --binary --timing --assert -Wall -Wno-fatal -Irtl/include \
		--top-module tb_env -Mdir $(ENV_OUT)/obj $(ENV_SOURCES) > $(ENV_OUT)/verilator.log 2>&1 \
		|| { cat $(ENV_OUT)/verilator.log; exit 1; }

# every program is built first, so that a broken trace flow fails here too;
# the bad_arlen run breaks a protocol rule on purpose and passes only if the assertion stops it
test-env: $(ENV_OUT)/obj/Vtb_env progs
	@if $(ENV_OUT)/obj/Vtb_env $(ENV_ARGS) +env_test=bad_arlen > $(ENV_OUT)/bad_arlen.log 2>&1; then \
		echo "FAIL: env_bad_arlen (run did not stop)"; exit 1; \
	elif grep -q "bad AR fields" $(ENV_OUT)/bad_arlen.log; then \
		echo "PASS: env_bad_arlen"; \
	else \
		cat $(ENV_OUT)/bad_arlen.log; echo "FAIL: env_bad_arlen (no assertion message)"; exit 1; \
	fi
	$(ENV_OUT)/obj/Vtb_env $(ENV_ARGS)
