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
