# ASAP7 synthesis and timing probe of every unit and of the top

STA          ?= sta
TCLSH        ?= tclsh
SYNTH_DIR    := $(BUILD)/synth
SYNTH_JOBS   ?= 2
SYNTH_TIMEOUT ?= 3600
SYNTH_PERIOD_PS := 2560

ASAP7_DIR    ?= $(FLOW_HOME)/platforms/asap7
ASAP7_LIB    := $(ASAP7_DIR)/lib/NLDM

# Slow corner, RVT
SYNTH_LIB_NAMES := asap7sc7p5t_AO_RVT_SS_nldm_211120 \
                   asap7sc7p5t_INVBUF_RVT_SS_nldm_220122 \
                   asap7sc7p5t_OA_RVT_SS_nldm_211120 \
                   asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120 \
                   asap7sc7p5t_SEQ_RVT_SS_nldm_220123
SYNTH_LIBS   := $(patsubst %,$(SYNTH_DIR)/lib/%.lib,$(SYNTH_LIB_NAMES))
SYNTH_SEQ_LIB := $(SYNTH_DIR)/lib/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib

SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# Reduced layout size
SYNTH_PARAMS_otoe_regs        := SESSIONS=8 TEMPLATES=256
SYNTH_PARAMS_otoe_sess_table  := SESSIONS=8
SYNTH_PARAMS_otoe_sess_exec   := SESSIONS=8
SYNTH_PARAMS_otoe_timer_wheel := SESSIONS=8
SYNTH_PARAMS_otoe_rx_parse    := SESSIONS=8
SYNTH_PARAMS_otoe_rx_deliver  := SESSIONS=8 TEMPLATES=256
SYNTH_PARAMS_otoe_fast_path   := SESSIONS=8 CELLS=256 TEMPLATES=256
SYNTH_PARAMS_otoe_tx_sched    := SESSIONS=8
SYNTH_PARAMS_otoe_rtx_buf     := SESSIONS=8 CELLS=256
SYNTH_PARAMS_otoe_host_dma    := SESSIONS=8
SYNTH_PARAMS_otoe_tx_tbucket  := SESSIONS=8
SYNTH_PARAMS_otoe_top         := SESSIONS=8 CELLS=256 TEMPLATES=256

# Fast-path submodules, run one at a time (make build/synth/<module>/timing.txt)
SYNTH_PARAMS_otoe_fp_decide   := SESSIONS=8 CELLS=256 TEMPLATES=256
SYNTH_PARAMS_otoe_fp_reader   := TEMPLATES=256
SYNTH_PARAMS_otoe_fp_beat     := SESSIONS=8
SYNTH_PARAMS_otoe_tpl_store   := TEMPLATES=256
SYNTH_PARAMS_otoe_tx_out      := SESSIONS=8

SYNTH_UNITS := otoe_regs otoe_sess_table otoe_sess_exec otoe_timer_wheel \
               otoe_rx_parse otoe_rx_deliver otoe_fast_path otoe_tx_sched \
               otoe_rtx_buf otoe_host_dma
SYNTH_RUNS  := $(SYNTH_UNITS) otoe_top

SYNTH_SCRIPTS := syn/synth.tcl syn/sta.tcl syn/synth.sdc
SYNTH_RTL     := $(RTL_F) $(shell sed -n '/^[^+]/p' $(RTL_F)) $(wildcard rtl/*.vh)

.PHONY: synth synth-units synth-runs synth-libs synth-full synth-full-units

synth:
	@$(MAKE) --no-print-directory -k -j$(SYNTH_JOBS) synth-runs; \
	$(TCLSH) syn/summary.tcl $(SYNTH_DIR) $(SYNTH_RUNS)

synth-units:
	@$(MAKE) --no-print-directory -k -j$(SYNTH_JOBS) $(patsubst %,$(SYNTH_DIR)/%/timing.txt,$(SYNTH_UNITS)); \
	$(TCLSH) syn/summary.tcl $(SYNTH_DIR) $(SYNTH_UNITS)

# The top at full size, outside CI
# It runs in its own folder with the same rules, so its result never mixes with
# the layout-size runs.
SYNTH_FULL_DIR  := $(BUILD)/synth-full
SYNTH_FULL_SIZE := SESSIONS=64 CELLS=2048 TEMPLATES=256

# The full-size top took 71 minutes alone on this machine, so its limit is
# two hours instead of the one hour of the unit runs
SYNTH_FULL_TIMEOUT ?= 7200

synth-full:
	@$(MAKE) --no-print-directory SYNTH_DIR=$(SYNTH_FULL_DIR) SYNTH_TIMEOUT=$(SYNTH_FULL_TIMEOUT) \
	  SYNTH_PARAMS_otoe_top="$(SYNTH_FULL_SIZE)" $(SYNTH_FULL_DIR)/otoe_top/timing.txt; \
	SYNTH_SIZE="$(SYNTH_FULL_SIZE)" $(TCLSH) syn/summary.tcl $(SYNTH_FULL_DIR) otoe_top

# Single units at full size (make synth-full-<unit>), in the same folder as the
# full-size top. Each unit's layout-size parameters are raised to the full size.
synth_full_params = $(subst TEMPLATES=8 ,TEMPLATES=256 ,$(subst CELLS=256,CELLS=2048,$(subst SESSIONS=8,SESSIONS=64,$(SYNTH_PARAMS_$(1)) )))

synth-full-%:
	@$(MAKE) --no-print-directory SYNTH_DIR=$(SYNTH_FULL_DIR) \
	  SYNTH_PARAMS_$*="$(strip $(call synth_full_params,$*))" $(SYNTH_FULL_DIR)/$*/timing.txt; \
	SYNTH_SIZE="$(strip $(call synth_full_params,$*))" $(TCLSH) syn/summary.tcl $(SYNTH_FULL_DIR) $*

synth-full-units:
	@$(foreach unit,$(SYNTH_UNITS),$(MAKE) --no-print-directory SYNTH_DIR=$(SYNTH_FULL_DIR) \
	  SYNTH_PARAMS_$(unit)="$(strip $(call synth_full_params,$(unit)))" \
	  $(SYNTH_FULL_DIR)/$(unit)/timing.txt;) \
	$(TCLSH) syn/summary.tcl $(SYNTH_FULL_DIR) $(SYNTH_UNITS)

synth-runs: $(patsubst %,$(SYNTH_DIR)/%/timing.txt,$(SYNTH_RUNS))

synth-libs: $(SYNTH_LIBS)

# Unpacked liberty files
$(SYNTH_DIR)/lib/%.lib:
	@mkdir -p $(@D)
	@if [ -f $(ASAP7_LIB)/$*.lib.gz ]; then gzip -dc $(ASAP7_LIB)/$*.lib.gz > $@.tmp; \
	elif [ -f $(ASAP7_LIB)/$*.lib ]; then cp $(ASAP7_LIB)/$*.lib $@.tmp; \
	else echo "synth: liberty $* not found under $(ASAP7_LIB)" >&2; exit 1; fi
	@mv $@.tmp $@

# One run: Yosys mapping, then OpenSTA
# The old result is removed first, so a failed run never shows a stale one.
$(SYNTH_DIR)/%/timing.txt: $(SYNTH_SCRIPTS) $(SYNTH_RTL) | $(SYNTH_LIBS)
	@mkdir -p $(@D)
	@rm -f $@ $(@D)/error.txt $(@D)/netlist.v $(@D)/rams_bb.v $(@D)/rams.lib
	@echo "synth $*: $(SYNTH_PARAMS_$*)"
	@export TMPDIR=/tmp SYNTH_TOP=$* SYNTH_OUT=$(@D) \
	  SYNTH_PARAMS="$(SYNTH_PARAMS_$*)" SYNTH_PERIOD_PS=$(SYNTH_PERIOD_PS) \
	  SYNTH_LIBS="$(SYNTH_LIBS)" SYNTH_SEQ_LIB=$(SYNTH_SEQ_LIB) \
	  SYNTH_DONT_USE="$(SYNTH_DONT_USE)" SYNTH_SDC=syn/synth.sdc \
	  SYNTH_DRIVER_CELL=BUFx2_ASAP7_75t_R SYNTH_LOAD=3.898 \
	  SYNTH_TIEHI="TIEHIx1_ASAP7_75t_R H" SYNTH_TIELO="TIELOx1_ASAP7_75t_R L" \
	  SYNTH_BUF="BUFx2_ASAP7_75t_R A Y"; \
	if ! timeout $(SYNTH_TIMEOUT) $(YOSYS) -q -l $(@D)/yosys.log -c syn/synth.tcl > /dev/null 2>&1; then \
	  echo "yosys failed or timed out, see $(@D)/yosys.log" > $(@D)/error.txt; \
	elif ! timeout $(SYNTH_TIMEOUT) $(STA) -no_init -no_splash -exit syn/sta.tcl > $(@D)/sta.log 2>&1; then \
	  echo "sta failed or timed out, see $(@D)/sta.log" > $(@D)/error.txt; \
	elif [ ! -s $(@D)/timing.txt.tmp ]; then \
	  echo "sta wrote no result, see $(@D)/sta.log" > $(@D)/error.txt; \
	fi; \
	if [ -f $(@D)/error.txt ]; then echo "synth $*: $$(cat $(@D)/error.txt)" >&2; exit 1; fi
	@mv $(@D)/timing.txt.tmp $@
