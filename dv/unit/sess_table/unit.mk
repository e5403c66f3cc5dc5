# Session table and timer wheel unit tests
SESS_TABLE_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
SESS_TABLE_BUILD := $(SESS_TABLE_ROOT)/build/unit/sess_table
SESS_TABLE_TB := $(SESS_TABLE_ROOT)/dv/unit/sess_table
SESS_TABLE_VFLAGS := --binary --timing --assert -Wall -Wno-fatal -j 2 \
	--x-assign unique --x-initial unique -I$(SESS_TABLE_ROOT)/rtl $(COV_FLAGS)
SESS_TABLE_RUN := +verilator+rand+reset+2
SESS_TABLE_RTL := $(SESS_TABLE_ROOT)/rtl/otoe_ram_1r1w.v $(SESS_TABLE_ROOT)/rtl/otoe_sess_table.v \
	$(SESS_TABLE_ROOT)/rtl/otoe_sess_table_chk.sv $(SESS_TABLE_ROOT)/dv/binds/otoe_sess_table_binds.sv
TIMER_WHEEL_RTL := $(SESS_TABLE_ROOT)/rtl/otoe_ram_1r1w.v $(SESS_TABLE_ROOT)/rtl/otoe_timer_wheel.v \
	$(SESS_TABLE_ROOT)/rtl/otoe_timer_wheel_chk.sv $(SESS_TABLE_ROOT)/dv/binds/otoe_timer_wheel_binds.sv

# Build one testbench: name, top, session count, sources
define sess_table_build
	$(or $(VERILATOR),verilator) $(SESS_TABLE_VFLAGS) --top-module $(2) -GSESSIONS=$(3) \
		--Mdir $(SESS_TABLE_BUILD)/$(1) -o tb $(4) > $(SESS_TABLE_BUILD)/$(1).log 2>&1 \
		|| (cat $(SESS_TABLE_BUILD)/$(1).log; echo "FAIL $(1): build"; exit 1)
endef

.PHONY: unit-sess_table
unit-sess_table:
	mkdir -p $(SESS_TABLE_BUILD)
	$(call sess_table_build,sess_table_s8,tb_sess_table,8,$(SESS_TABLE_RTL) $(SESS_TABLE_TB)/tb_sess_table.sv)
	$(call sess_table_build,sess_table_s4,tb_sess_table,4,$(SESS_TABLE_RTL) $(SESS_TABLE_TB)/tb_sess_table.sv)
	$(call sess_table_build,sess_table_s64,tb_sess_table,64,$(SESS_TABLE_RTL) $(SESS_TABLE_TB)/tb_sess_table.sv)
	$(call sess_table_build,timer_wheel_s8,tb_timer_wheel,8,$(TIMER_WHEEL_RTL) $(SESS_TABLE_TB)/tb_timer_wheel.sv)
	$(call sess_table_build,timer_wheel_s4,tb_timer_wheel,4,$(TIMER_WHEEL_RTL) $(SESS_TABLE_TB)/tb_timer_wheel.sv)
	$(call sess_table_build,timer_wheel_s64,tb_timer_wheel,64,$(TIMER_WHEEL_RTL) $(SESS_TABLE_TB)/tb_timer_wheel.sv)
	$(SESS_TABLE_BUILD)/sess_table_s8/tb $(SESS_TABLE_RUN) +verilator+seed+11 $(call cov_file,sess_table_s8_seed11)
	$(SESS_TABLE_BUILD)/sess_table_s4/tb $(SESS_TABLE_RUN) +verilator+seed+12 $(call cov_file,sess_table_s4_seed12)
	$(SESS_TABLE_BUILD)/sess_table_s64/tb $(SESS_TABLE_RUN) +verilator+seed+13 $(call cov_file,sess_table_s64_seed13)
	$(SESS_TABLE_BUILD)/timer_wheel_s8/tb $(SESS_TABLE_RUN) +verilator+seed+21 $(call cov_file,timer_wheel_s8_seed21)
	$(SESS_TABLE_BUILD)/timer_wheel_s4/tb $(SESS_TABLE_RUN) +verilator+seed+23 $(call cov_file,timer_wheel_s4_seed23)
	$(SESS_TABLE_BUILD)/timer_wheel_s64/tb $(SESS_TABLE_RUN) +verilator+seed+22 $(call cov_file,timer_wheel_s64_seed22)

