# Peer-closed records of rx deliver
RX_FIN_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
RX_FIN_BUILD := $(RX_FIN_ROOT)/build/unit/rx_fin
RX_FIN_TB := $(RX_FIN_ROOT)/dv/unit/rx_fin
RX_FIN_VFLAGS := --binary --timing --assert -Wall -Wno-fatal -j 2 \
	--x-assign unique --x-initial unique -I$(RX_FIN_ROOT)/rtl $(COV_FLAGS)
RX_FIN_SRC := $(RX_FIN_ROOT)/rtl/otoe_ram_sp.v $(RX_FIN_ROOT)/rtl/otoe_ram_1r1w.v \
	$(RX_FIN_ROOT)/rtl/otoe_rx_deliver.v $(RX_FIN_TB)/tb_rx_fin.sv

.PHONY: unit-rx_fin
unit-rx_fin:
	mkdir -p $(RX_FIN_BUILD)
	verilator $(RX_FIN_VFLAGS) --top-module tb_rx_fin --Mdir $(RX_FIN_BUILD)/obj -o tb \
		$(RX_FIN_SRC) > $(RX_FIN_BUILD)/build.log 2>&1 || \
		(cat $(RX_FIN_BUILD)/build.log; echo "FAIL rx_fin: build"; exit 1)
	$(RX_FIN_BUILD)/obj/tb +verilator+rand+reset+2 $(call cov_file,rx_fin)
