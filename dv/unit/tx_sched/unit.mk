# Transmit scheduler unit tests
TX_SCHED_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
TX_SCHED_BUILD := $(TX_SCHED_ROOT)/build/unit/tx_sched
TX_SCHED_TB := $(TX_SCHED_ROOT)/dv/unit/tx_sched
TX_SCHED_SRC := $(TX_SCHED_ROOT)/rtl/otoe_ram_1r1w.v $(TX_SCHED_ROOT)/rtl/otoe_tx_tbucket.v \
	$(TX_SCHED_ROOT)/rtl/otoe_tx_stream.v $(TX_SCHED_ROOT)/rtl/otoe_tx_builder.v \
	$(TX_SCHED_ROOT)/rtl/otoe_tx_bld_hdr.v $(TX_SCHED_ROOT)/rtl/otoe_tx_bld_words.v \
	$(TX_SCHED_ROOT)/rtl/otoe_tx_bld_hbuf.v \
	$(TX_SCHED_ROOT)/rtl/otoe_tx_sched.v $(TX_SCHED_ROOT)/rtl/otoe_tx_hold.v \
	$(TX_SCHED_ROOT)/rtl/otoe_tx_sched_chk.sv \
	$(TX_SCHED_ROOT)/rtl/otoe_tx_builder_chk.sv $(TX_SCHED_ROOT)/rtl/otoe_tx_bld_hbuf_chk.sv \
	$(TX_SCHED_ROOT)/rtl/otoe_tx_stream_chk.sv $(TX_SCHED_ROOT)/rtl/otoe_tx_tbucket_chk.sv \
	$(TX_SCHED_ROOT)/dv/binds/otoe_tx_sched_binds.sv $(TX_SCHED_TB)/tb_tx_sched.sv
TX_SCHED_VFLAGS := --binary --timing --assert -Wall -Wno-fatal -j 2 \
	--x-assign unique --x-initial unique -I$(TX_SCHED_ROOT)/rtl $(COV_FLAGS)
TX_SCHED_RUN := +verilator+rand+reset+2

.PHONY: unit-tx_sched
unit-tx_sched:
	mkdir -p $(TX_SCHED_BUILD)
	verilator $(TX_SCHED_VFLAGS) --top-module tb_tx_sched -GSESSIONS=8 \
		--Mdir $(TX_SCHED_BUILD)/s8 -o tb $(TX_SCHED_SRC) \
		> $(TX_SCHED_BUILD)/s8.log 2>&1 || (cat $(TX_SCHED_BUILD)/s8.log; echo "FAIL tx_sched_s8: build"; exit 1)
	$(TX_SCHED_BUILD)/s8/tb $(TX_SCHED_RUN) +verilator+seed+7 $(call cov_file,tx_sched_s8_seed7)
	$(TX_SCHED_BUILD)/s8/tb $(TX_SCHED_RUN) +verilator+seed+23 +vlan=1 $(call cov_file,tx_sched_s8_seed23)
	$(TX_SCHED_BUILD)/s8/tb $(TX_SCHED_RUN) +verilator+seed+11 +hold=1 $(call cov_file,tx_sched_s8_seed11_hold)
	verilator $(TX_SCHED_VFLAGS) --top-module tb_tx_sched -GSESSIONS=64 -GCYCLES=30000 \
		--Mdir $(TX_SCHED_BUILD)/s64 -o tb $(TX_SCHED_SRC) \
		> $(TX_SCHED_BUILD)/s64.log 2>&1 || (cat $(TX_SCHED_BUILD)/s64.log; echo "FAIL tx_sched_s64: build"; exit 1)
	$(TX_SCHED_BUILD)/s64/tb $(TX_SCHED_RUN) +verilator+seed+5 $(call cov_file,tx_sched_s64_seed5)
