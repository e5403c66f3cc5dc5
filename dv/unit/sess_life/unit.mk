# Connection lifecycle unit tests of the execute stages
SESS_LIFE_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
SESS_LIFE_BUILD := $(SESS_LIFE_ROOT)/build/unit/sess_life
SESS_LIFE_TB := $(SESS_LIFE_ROOT)/dv/unit/sess_life
SESS_LIFE_VFLAGS := --binary --timing --assert -Wall -Wno-fatal -j 2 \
	--x-assign unique --x-initial unique -I$(SESS_LIFE_ROOT)/rtl $(COV_FLAGS)
SESS_LIFE_SRC := $(SESS_LIFE_ROOT)/rtl/otoe_exec_rx.v $(SESS_LIFE_ROOT)/rtl/otoe_exec_cc.v \
	$(SESS_LIFE_ROOT)/rtl/otoe_exec_rtt.v $(SESS_LIFE_ROOT)/rtl/otoe_exec_conn.v \
	$(SESS_LIFE_ROOT)/rtl/otoe_sess_exec.v $(SESS_LIFE_ROOT)/rtl/otoe_sess_exec_chk.sv \
	$(SESS_LIFE_ROOT)/dv/cover/otoe_sess_exec_cover.sv $(SESS_LIFE_ROOT)/dv/binds/otoe_sess_exec_binds.sv $(SESS_LIFE_TB)/tb_sess_life.sv

.PHONY: unit-sess_life
unit-sess_life:
	mkdir -p $(SESS_LIFE_BUILD)
	verilator $(SESS_LIFE_VFLAGS) --top-module tb_sess_life --Mdir $(SESS_LIFE_BUILD)/obj -o tb \
		$(SESS_LIFE_SRC) > $(SESS_LIFE_BUILD)/build.log 2>&1 || \
		(cat $(SESS_LIFE_BUILD)/build.log; echo "FAIL sess_life: build"; exit 1)
	$(SESS_LIFE_BUILD)/obj/tb $(call cov_file,sess_life)
