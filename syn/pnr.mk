# Layout of the units in the OpenROAD flow (ASAP7), outside CI

PNR_DIR     := $(BUILD)/pnr
PNR_CORES   ?= 3
PNR_CONFIG  := $(abspath syn/pnr/config.mk)
PNR_SDC     := syn/pnr/otoe_pnr.sdc
PYTHON      ?= python3

# Smallest first
PNR_UNITS ?= otoe_regs otoe_sess_table otoe_timer_wheel otoe_rx_deliver \
             otoe_host_dma otoe_tx_sched otoe_rtx_buf otoe_rx_parse \
             otoe_sess_exec otoe_fast_path

# Core utilisation in percent
PNR_UTIL ?= 40
PNR_UTIL_otoe_sess_table := 30

# Settings of single units, handed to the flow after the common ones
# - Hold repair with the platform's hold cells and a buffer allowance of
#   PNR_HOLD_BUFFER_PERCENT of the instances (syn/pnr/hold_repair.tcl), for
#   the units whose hold repair stopped at the flow's 20% with hold unmet.
# - The session table has 6,541 pins. On M4 and M5 alone they need a die
#   edge of about 170 um at 20% utilisation, whose clock tree reached 527 ps
#   at the slow corner. On M4 to M7 they fit the 123 um edge of 40%, where
#   global routing overflowed at the pin edges, so the unit takes 30%.
# - The retransmission buffer's 27 macros left a 1.1 um channel that the
#   power grid could not fill with a 2 um halo; a 5 um halo leaves none.
PNR_HOLD_BUFFER_PERCENT ?= 50
PNR_HOLD_ARGS := PRE_CTS_TCL=$(abspath syn/pnr/hold_repair.tcl) \
                 PRE_GLOBAL_ROUTE_TCL=$(abspath syn/pnr/hold_repair.tcl) \
                 PNR_HOLD_BUFFER_PERCENT=$(PNR_HOLD_BUFFER_PERCENT)
PNR_ARGS_otoe_sess_table := $(PNR_HOLD_ARGS) IO_PLACER_H="M4 M6" IO_PLACER_V="M5 M7"
PNR_ARGS_otoe_sess_exec  := $(PNR_HOLD_ARGS)
PNR_ARGS_otoe_tx_sched   := $(PNR_HOLD_ARGS)
PNR_ARGS_otoe_rtx_buf    := $(PNR_HOLD_ARGS) MACRO_PLACE_HALO="5 5"
PNR_ARGS_otoe_fast_path  := $(PNR_HOLD_ARGS)

PNR_FAST_LIBS := $(foreach name,AO_RVT_FF_nldm_211120.lib.gz INVBUF_RVT_FF_nldm_220122.lib.gz \
                   OA_RVT_FF_nldm_211120.lib.gz SIMPLE_RVT_FF_nldm_211120.lib.gz \
                   SEQ_RVT_FF_nldm_220123.lib,$(ASAP7_LIB)/asap7sc7p5t_$(name))

.PHONY: pnr pnr-report pnr-sdc pnr-check-sdc

# One flow run a unit, one after another. A unit fails when the flow stops
# with an error or when its sign-off row of syn/pnr/report.tcl misses the pass
# criteria (a DRC violation, an unrouted net, a port or endpoint without a
# delay, or negative setup or hold slack at WC or BC). A failed unit does not
# stop the others, but fails the target.
pnr: pnr-check-sdc
	@failed=""; \
	for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory $(PNR_DIR)/$$unit/flow.done || failed="$$failed $$unit"; \
	done; \
	if [ -n "$$failed" ]; then echo "pnr: failed:$$failed" >&2; exit 1; fi

pnr-report:
	@$(TCLSH) syn/pnr/report.tcl $(PNR_DIR) $(PNR_UNITS)

$(PNR_DIR)/%/flow.done: $(PNR_SDC) $(PNR_CONFIG) syn/pnr/hold_repair.tcl syn/pnr/signoff.tcl $(SYNTH_RTL)
	@rm -f $@
	@mkdir -p $(@D)
	@echo "pnr $*: $(SYNTH_PARAMS_$*), log in $(@D)/flow.log"
	@export TMPDIR=/tmp; \
	if nice $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(PNR_CONFIG) WORK_HOME=$(abspath $(@D)) \
	  PNR_UNIT=$* PNR_PARAMS="$(SYNTH_PARAMS_$*)" NUM_CORES=$(PNR_CORES) \
	  CORE_UTILIZATION=$(or $(PNR_UTIL_$*),$(PNR_UTIL)) $(PNR_ARGS_$*) \
	  > $(@D)/flow.log 2>&1; then :; \
	else echo "pnr $*: flow failed, see $(@D)/flow.log" >&2; exit 1; fi
	@$(TCLSH) syn/pnr/report.tcl $(PNR_DIR) $* > $(@D)/signoff.txt 2>&1; status=$$?; \
	cat $(@D)/signoff.txt; \
	if [ $$status -ne 0 ]; then echo "pnr $*: the layout misses the pass criteria" >&2; exit 1; fi
	@touch $@

# Layout constraints from the boundary figures of every unit's synthesis
# Both targets fail when a unit port has no delay pair or a net of the top has
# a driver or load that the script cannot follow.
pnr-sdc: $(patsubst %,$(SYNTH_DIR)/%/io_figures.txt,$(SYNTH_UNITS))
	$(PYTHON) syn/pnr/io_budget.py rtl/otoe_top.v $(SYNTH_DIR) $(PNR_SDC) $(SYNTH_UNITS)

pnr-check-sdc:
	@$(PYTHON) syn/pnr/io_budget.py --check rtl/otoe_top.v $(PNR_SDC) $(SYNTH_UNITS)
	@echo "pnr-check-sdc: every unit port of the RTL has its delays in $(PNR_SDC)"

$(SYNTH_DIR)/%/io_figures.txt: $(SYNTH_DIR)/%/timing.txt syn/pnr/io_figures.tcl
	@rm -f $@
	@export SYNTH_TOP=$* SYNTH_OUT=$(@D) SYNTH_PERIOD_PS=$(SYNTH_PERIOD_PS) \
	  SYNTH_LIBS="$(SYNTH_LIBS)" FAST_LIBS="$(PNR_FAST_LIBS)"; \
	$(STA) -no_init -no_splash -exit syn/pnr/io_figures.tcl > $(@D)/io_figures.log 2>&1 || \
	  { echo "io figures $*: sta failed, see $(@D)/io_figures.log" >&2; exit 1; }
	@test -s $@ || { echo "io figures $*: no result, see $(@D)/io_figures.log" >&2; exit 1; }
