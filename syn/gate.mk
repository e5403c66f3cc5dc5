# Gate-level check of the synthesized top (make synth) at the layout size, outside CI

IVERILOG    ?= iverilog
VVP         ?= vvp
GATE_DIR    := $(BUILD)/gate
GATE_SYNTH  := $(SYNTH_DIR)/otoe_top
GATE_CELLS  := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_RAMS   := rtl/otoe_ram_sp.v rtl/otoe_ram_1r1w.v

.PHONY: gate-reset

# RAM black boxes as behavioural RAM wrappers
$(GATE_DIR)/rams.v: $(GATE_SYNTH)/timing.txt syn/gate/gate_models.py
	@mkdir -p $(GATE_DIR)
	@$(PYTHON) syn/gate/gate_models.py $(GATE_SYNTH)/rams_bb.v $@

# Icarus from unknown flops, with the ASAP7 cell models
gate-reset: $(GATE_DIR)/rams.v
	@mkdir -p $(GATE_DIR)/reset
	@$(IVERILOG) -g2005 -o $(GATE_DIR)/reset/tb.vvp -s otoe_gate_reset_tb \
	  dv/gate/otoe_gate_reset_tb.v $(GATE_SYNTH)/netlist.v $(GATE_DIR)/rams.v $(GATE_RAMS) \
	  $(wildcard $(GATE_CELLS)/*RVT*.v) $(GATE_CELLS)/empty.v > $(GATE_DIR)/reset/build.log 2>&1 \
	  || { tail -20 $(GATE_DIR)/reset/build.log; echo "FAIL gate_reset: build failed"; exit 1; }
	@$(VVP) -n $(GATE_DIR)/reset/tb.vvp > $(GATE_DIR)/reset/run.log 2>&1; \
	grep -E "^(cycle|PASS|FAIL)" $(GATE_DIR)/reset/run.log; \
	grep -q "^PASS gate_reset" $(GATE_DIR)/reset/run.log || { \
	  grep -q "^FAIL gate_reset" $(GATE_DIR)/reset/run.log || echo "FAIL gate_reset: no result, see $(GATE_DIR)/reset/run.log"; \
	  exit 1; }

# e2e_basic on the netlist, in the top-level testbench
# A Verilator build of the flat top passed 6.5 GB, so this check uses the same
# synthesis with each unit kept as its own module, and Verilator builds one unit
# at a time (hierarchical blocks).
GATE_UNITS_DIR := $(GATE_DIR)/synth
GATE_UNITS     := $(GATE_UNITS_DIR)/otoe_top
GATE_E2E       := $(GATE_DIR)/e2e
GATE_E2E_BIN   := $(GATE_E2E)/obj/otoe_tb
GATE_VLT_CELLS := $(patsubst %,$(GATE_CELLS)/asap7sc7p5t_%_RVT_TT_201020.v,AO OA SIMPLE INVBUF) \
                  $(GATE_CELLS)/dff.v $(GATE_CELLS)/empty.v syn/gate/otoe_gate_cells.v
GATE_JOBS      ?= 2
GATE_CC_JOBS   ?= 4
GATE_OPT       := OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O1
GATE_SEED      ?= 1
GATE_CYCLES    ?= 200000
GATE_TIMEOUT   ?= 14400

.PHONY: gate-units gate-e2e

gate-units:
	@SYNTH_KEEP_UNITS=1 $(MAKE) --no-print-directory SYNTH_DIR=$(GATE_UNITS_DIR) $(GATE_UNITS)/timing.txt

$(GATE_E2E)/rams.v: $(GATE_UNITS)/timing.txt syn/gate/gate_models.py
	@mkdir -p $(@D)
	@$(PYTHON) syn/gate/gate_models.py $(GATE_UNITS)/rams_bb.v $@

# The testbench at the layout size, without the checker binds. The netlist has
# no parameters, so the testbench's parameter overrides are dropped (PINNOTFOUND).
# Everything is compiled at -O0, because at -O1 the 1,400 C++ files of the units
# went at 14 a minute with two jobs on a loaded machine.
# The model schedules its blocks on --hierarchical-threads threads, but the main
# that Verilator writes makes a context of one thread and the model then stops
# at start, so the main is set to the same count.
GATE_VFLAGS := --cc --exe --main --timing --assert --x-assign unique --x-initial unique \
               -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN -Wno-PINNOTFOUND --timescale 1ps/1ps \
               -GSESSIONS=8 -GCELLS=256 -GTEMPLATES=256

$(GATE_E2E_BIN): $(GATE_UNITS)/timing.txt $(GATE_E2E)/rams.v syn/gate/otoe_gate.vlt $(GATE_VLT_CELLS) $(GATE_RAMS) \
                 $(TOP_TB) $(wildcard dv/tb/*.svh)
	@rm -rf $(GATE_E2E)/obj
	@mkdir -p $(GATE_E2E)/obj
	@( $(VERILATOR) $(GATE_VFLAGS) --hierarchical --hierarchical-threads $(GATE_JOBS) syn/gate/otoe_gate.vlt \
	    -Idv/tb $(GATE_UNITS)/netlist.v $(GATE_E2E)/rams.v $(GATE_RAMS) $(GATE_VLT_CELLS) $(TOP_TB) \
	    --top-module otoe_tb -Mdir $(GATE_E2E)/obj -o otoe_tb $(TOP_SPLIT) -j $(GATE_JOBS) || exit; \
	  sed -i 's/contextp->threads(1);/contextp->threads($(GATE_JOBS));/' $(GATE_E2E)/obj/Votoe_tb__main.cpp; \
	  grep -q 'contextp->threads($(GATE_JOBS));' $(GATE_E2E)/obj/Votoe_tb__main.cpp \
	    || { echo "no context thread count in Votoe_tb__main.cpp"; exit 1; }; \
	  libs=$$(sed -n 's|^  \(V[A-Za-z0-9_]*/lib[A-Za-z0-9_]*\.a\) \\$$|\1|p' $(GATE_E2E)/obj/Votoe_tb_hier.mk); \
	  [ -n "$$libs" ] || { echo "no hierarchical block in Votoe_tb_hier.mk"; exit 1; }; \
	  $(MAKE) --no-print-directory -C $(GATE_E2E)/obj -f Votoe_tb_hier.mk -j $(GATE_CC_JOBS) \
	    $(GATE_OPT) $$libs || exit; \
	  $(MAKE) --no-print-directory -C $(GATE_E2E)/obj -f Votoe_tb.mk -j $(GATE_CC_JOBS) $(GATE_OPT) otoe_tb; \
	) > $(GATE_E2E)/build.log 2>&1 \
	  || { tail -30 $(GATE_E2E)/build.log; echo "FAIL gate_e2e: testbench build failed"; exit 1; }

# The same test on the RTL at the layout size, for the comparison below
GATE_RTL     := $(GATE_DIR)/rtl
GATE_RTL_BIN := $(GATE_RTL)/obj/otoe_tb

ifneq ($(TOP_BUILD),$(GATE_RTL))
$(GATE_RTL_BIN): $(TOP_DEPS)
	@$(MAKE) --no-print-directory TOP_BUILD=$(GATE_RTL) TOP_JOBS=$(GATE_JOBS) \
	  VERILATOR="$(VERILATOR) -GSESSIONS=8 -GCELLS=256 -GTEMPLATES=256" $@
endif

# A run is compared with the RTL run of the same seed through their pcap files,
# which hold every frame on both ports with its cycle
gate-e2e: gate-units
	@$(MAKE) --no-print-directory $(GATE_E2E_BIN) $(GATE_RTL_BIN)
	@echo "e2e_basic $(GATE_SEED) $(GATE_CYCLES)" > $(GATE_DIR)/e2e_list.txt
	@TOP_LIST=$(GATE_DIR)/e2e_list.txt TOP_JOBS=1 TOP_TIMEOUT=$(GATE_TIMEOUT) \
	  bash dv/scripts/run_top $(GATE_RTL_BIN) $(GATE_RTL)/run > $(GATE_RTL)/run.txt 2>&1; \
	TOP_LIST=$(GATE_DIR)/e2e_list.txt TOP_JOBS=1 TOP_TIMEOUT=$(GATE_TIMEOUT) \
	  bash dv/scripts/run_top $(GATE_E2E_BIN) $(GATE_E2E)/run; gate=$$?; \
	name=e2e_basic_seed$(GATE_SEED); \
	if ! grep -q "^PASS $$name" $(GATE_RTL)/run.txt; then \
	  echo "FAIL gate_e2e_rtl: the RTL run at the layout size did not pass, see $(GATE_RTL)/run.txt"; exit 1; \
	elif ! cmp -s $(GATE_RTL)/run/$$name.pcap $(GATE_E2E)/run/$$name.pcap; then \
	  echo "FAIL gate_e2e_rtl: the netlist's pcap differs from the RTL run's"; exit 1; \
	else \
	  echo "PASS gate_e2e_rtl: the netlist's pcap equals the RTL run's"; \
	fi; \
	exit $$gate
