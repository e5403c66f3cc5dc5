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

# Core utilisation in percent. The session table has 6,537 port bits, which
# need a longer die edge than its cells give at the default.
PNR_UTIL ?= 40
PNR_UTIL_otoe_sess_table := 20

PNR_FAST_LIBS := $(foreach name,AO_RVT_FF_nldm_211120.lib.gz INVBUF_RVT_FF_nldm_220122.lib.gz \
                   OA_RVT_FF_nldm_211120.lib.gz SIMPLE_RVT_FF_nldm_211120.lib.gz \
                   SEQ_RVT_FF_nldm_220123.lib,$(ASAP7_LIB)/asap7sc7p5t_$(name))

.PHONY: pnr pnr-report pnr-sdc pnr-check-sdc

# One flow run a unit, one after another. A failed unit does not stop the
# others, but fails the target.
pnr: pnr-check-sdc
	@failed=""; \
	for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory $(PNR_DIR)/$$unit/flow.done || failed="$$failed $$unit"; \
	done; \
	if [ -n "$$failed" ]; then echo "pnr: failed:$$failed" >&2; exit 1; fi

pnr-report:
	@$(TCLSH) syn/pnr/report.tcl $(PNR_DIR) $(PNR_UNITS)

$(PNR_DIR)/%/flow.done: $(PNR_SDC) $(PNR_CONFIG) $(SYNTH_RTL)
	@rm -f $@
	@mkdir -p $(@D)
	@echo "pnr $*: $(SYNTH_PARAMS_$*), log in $(@D)/flow.log"
	@export TMPDIR=/tmp; \
	if nice $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(PNR_CONFIG) WORK_HOME=$(abspath $(@D)) \
	  PNR_UNIT=$* PNR_PARAMS="$(SYNTH_PARAMS_$*)" NUM_CORES=$(PNR_CORES) \
	  CORE_UTILIZATION=$(or $(PNR_UTIL_$*),$(PNR_UTIL)) \
	  > $(@D)/flow.log 2>&1; then touch $@; \
	else echo "pnr $*: flow failed, see $(@D)/flow.log" >&2; exit 1; fi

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
