# Orewa-TOE build and test entry points

SHELL := /bin/bash
export TMPDIR := /tmp

TOP       := otoe_top
RTL_F     := rtl/otoe.f
BUILD     := build
VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys

# Verilator builds go through ccache where it is installed. Mutant copies
# differ from the tree in one line, so their builds reuse almost every object.
ifneq ($(shell command -v ccache),)
export OBJCACHE ?= ccache
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_SLOPPINESS ?= pch_defines,time_macros
endif

# Coverage builds: make COVERAGE=1 <test target> instruments every Verilator
# build of the tests and writes one data file a run into COV_DATA
COVERAGE  ?=
COV_DATA  := $(abspath $(BUILD))/coverage/data
COV_VLT   := $(abspath dv/coverage/otoe_cov.vlt)
COV_FLAGS := $(if $(COVERAGE),--coverage-line --coverage-user $(COV_VLT))
cov_file   = $(if $(COVERAGE),+verilator+coverage+file+$(COV_DATA)/$(1).dat)
ifneq ($(COVERAGE),)
$(shell mkdir -p $(COV_DATA))
endif

# Units whose mutant rows run in CI
MUTANT_UNITS := host_dma rx_path tx_sched fast_path rtx_buf sess_exec regs

# Shipped builds: full size and the reduced layout size
BUILD_PARAMS := full:SESSIONS=64,CELLS=2048,TEMPLATES=256 pnr:SESSIONS=8,CELLS=256,TEMPLATES=256

UNIT_MK := $(sort $(wildcard dv/unit/*/unit.mk))
UNIT_TARGETS := $(patsubst dv/unit/%/unit.mk,unit-%,$(UNIT_MK))

.PHONY: all ci lint elab test test-unit mutants mutants-ci model clean coverage coverage-report

all: ci

ci:
	@bash dv/scripts/run_ci.sh

lint:
	@set -e; for b in $(BUILD_PARAMS); do \
	  name=$${b%%:*}; params=$${b#*:}; gflags=""; sflags=""; \
	  for p in $${params//,/ }; do gflags="$$gflags -G$$p"; sflags="$$sflags -G $$p"; done; \
	  echo "lint $$name: verilator -Wall$$gflags"; \
	  $(VERILATOR) --lint-only -Wall -Irtl -f $(RTL_F) --top-module $(TOP) $$gflags; \
	  echo "lint $$name: slang$$sflags"; \
	  $(SLANG) -q -Irtl -f $(RTL_F) --top $(TOP) $$sflags; \
	done
	@echo "lint: clean"

elab:
	@mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys
	@echo "elab: clean"

include $(UNIT_MK)
-include dv/top.mk
-include syn/synth.mk
-include dv/formal/formal.mk
-include syn/pnr.mk
-include syn/gate.mk

test-unit:
	@TEST_LOGS=$(BUILD)/logs/unit bash dv/scripts/run_tests.sh $(UNIT_TARGETS)

test:
	@bash dv/scripts/run_tests.sh $(if $(wildcard dv/top.mk),test-top) $(UNIT_TARGETS)

mutants:
	@bash dv/scripts/run_mutants.sh

mutants-ci:
	@if [ -n "$(strip $(MUTANT_UNITS))" ]; then bash dv/scripts/run_mutants.sh $(MUTANT_UNITS); else echo "mutants: no unit listed"; fi

model:
	@bash dv/scripts/run_model.sh

# The unit and top-level tests on instrumented builds, then the report. CI runs
# its test phases instrumented and calls coverage-report alone.
coverage:
	@rm -rf $(COV_DATA); mkdir -p $(COV_DATA); status=0; \
	TEST_LOGS=$(BUILD)/logs/coverage $(MAKE) --no-print-directory COVERAGE=1 test || \
	  { echo "FAIL coverage_tests: the instrumented test run failed"; status=1; }; \
	$(MAKE) --no-print-directory coverage-report || status=1; \
	exit $$status

coverage-report:
	@python3 dv/scripts/coverage.py $(COV_DATA) $(BUILD)/coverage

clean:
	rm -rf $(BUILD)
