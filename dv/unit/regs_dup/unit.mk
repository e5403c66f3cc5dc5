# Four-tuple check of session commits in the registers
REGS_DUP_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
REGS_DUP_BUILD := $(REGS_DUP_ROOT)/build/unit/regs_dup
REGS_DUP_TB := $(REGS_DUP_ROOT)/dv/unit/regs_dup
REGS_DUP_VFLAGS := --binary --timing --assert -Wall -Wno-fatal -j 2 \
	--x-assign unique --x-initial unique -I$(REGS_DUP_ROOT)/rtl $(COV_FLAGS)
REGS_DUP_SRC := $(REGS_DUP_ROOT)/rtl/otoe_rx_cam.v $(REGS_DUP_ROOT)/rtl/otoe_regs.v \
	$(patsubst %,$(REGS_DUP_ROOT)/rtl/otoe_regs_%.v,cfg cnt irq sess tpl) \
	$(REGS_DUP_TB)/tb_regs_dup.sv

.PHONY: unit-regs_dup
unit-regs_dup:
	mkdir -p $(REGS_DUP_BUILD)
	verilator $(REGS_DUP_VFLAGS) --top-module tb_regs_dup --Mdir $(REGS_DUP_BUILD)/obj -o tb \
		$(REGS_DUP_SRC) > $(REGS_DUP_BUILD)/build.log 2>&1 || \
		(cat $(REGS_DUP_BUILD)/build.log; echo "FAIL regs_dup: build"; exit 1)
	$(REGS_DUP_BUILD)/obj/tb +verilator+rand+reset+2 $(call cov_file,regs_dup)
