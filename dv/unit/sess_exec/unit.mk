# Execute stage unit tests
SESS_EXEC_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
SESS_EXEC_BUILD := $(SESS_EXEC_ROOT)/build/unit/sess_exec
SESS_EXEC_TB := $(SESS_EXEC_ROOT)/dv/unit/sess_exec
SESS_EXEC_VFLAGS := --binary --timing --assert -Wall -Wno-fatal -j 2 \
	--x-assign unique --x-initial unique -I$(SESS_EXEC_ROOT)/rtl $(COV_FLAGS) \
	-MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"
SESS_EXEC_RUN := +verilator+rand+reset+2
SESS_EXEC_SRC := $(SESS_EXEC_ROOT)/rtl/otoe_exec_rx.v $(SESS_EXEC_ROOT)/rtl/otoe_exec_cc.v \
	$(SESS_EXEC_ROOT)/rtl/otoe_exec_rtt.v $(SESS_EXEC_ROOT)/rtl/otoe_exec_conn.v \
	$(SESS_EXEC_ROOT)/rtl/otoe_exec_sack.v \
	$(SESS_EXEC_ROOT)/rtl/otoe_sess_exec.v $(SESS_EXEC_ROOT)/rtl/otoe_sess_exec_chk.sv \
	$(SESS_EXEC_ROOT)/dv/cover/otoe_sess_exec_cover.sv $(SESS_EXEC_ROOT)/dv/binds/otoe_sess_exec_binds.sv $(SESS_EXEC_TB)/tb_sess_exec.sv

.PHONY: unit-sess_exec
unit-sess_exec:
	mkdir -p $(SESS_EXEC_BUILD)
	verilator $(SESS_EXEC_VFLAGS) --top-module tb_sess_exec --Mdir $(SESS_EXEC_BUILD)/obj -o tb \
		$(SESS_EXEC_SRC) > $(SESS_EXEC_BUILD)/build.log 2>&1 || \
		(cat $(SESS_EXEC_BUILD)/build.log; echo "FAIL sess_exec: build"; exit 1)
	$(SESS_EXEC_BUILD)/obj/tb $(SESS_EXEC_RUN) +verilator+seed+7 $(call cov_file,sess_exec_seed7)
	$(SESS_EXEC_BUILD)/obj/tb $(SESS_EXEC_RUN) +verilator+seed+1234 $(call cov_file,sess_exec_seed1234)
