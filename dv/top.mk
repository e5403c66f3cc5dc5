# Top-level testbench: make test-top

TOP_BUILD := $(BUILD)/top$(if $(COVERAGE),_cov)
TOP_OBJ   := $(TOP_BUILD)/obj
TOP_BIN   := $(TOP_OBJ)/otoe_tb
TOP_TB    := dv/tb/otoe_tb_if.sv dv/tb/otoe_tb_pkg.sv dv/tb/otoe_tb.sv
TOP_BINDS := $(wildcard dv/binds/*.sv)
TOP_CHK   := $(if $(TOP_BINDS),$(wildcard rtl/*_chk.sv dv/cover/*.sv) $(TOP_BINDS))
TOP_DEPS  := $(wildcard rtl/*.v rtl/*.vh rtl/*.sv dv/tb/*.sv dv/tb/*.svh dv/binds/*.sv dv/cover/*.sv) $(RTL_F) $(if $(COVERAGE),$(COV_VLT))
TOP_JOBS  ?= $(shell nproc)

# Small C++ files, so that the compile spreads over every core. Verilator
# would otherwise concatenate them into one file a build job, each of which
# takes about 2 GB to compile.
TOP_SPLIT ?= --output-split 5000 --output-split-cfuncs 5000 --output-groups 0

# The tests are short, so a light C++ optimization level saves more build time than it costs.
TOP_OPT   ?= OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1

.PHONY: top-build test-top

top-build: $(TOP_BIN)

# With TOP_BUILD_LOCK set, the build waits for that lock file, so that two
# top-level builds never compile at once
TOP_BUILD_LOCK ?=

# Verilator cannot split the test program, which is one coroutine of about
# 60,000 lines. Its file is compiled like the cold code, at -O0 with the slow
# precompiled header, because at -O1 it alone takes over ten minutes.
$(TOP_BIN): $(TOP_DEPS)
	@mkdir -p $(TOP_BUILD)
	@$(if $(TOP_BUILD_LOCK),exec 8>$(TOP_BUILD_LOCK) && flock 8 &&) ( $(VERILATOR) --cc --exe --main --timing --assert --x-assign unique --x-initial unique \
	    -Wno-fatal -Wno-lint -Wno-style $(COV_FLAGS) -Irtl -Idv/tb -f $(RTL_F) $(TOP_CHK) $(TOP_TB) \
	    --top-module otoe_tb -Mdir $(TOP_OBJ) -o otoe_tb $(TOP_SPLIT) -j $(TOP_JOBS) || exit; \
	  unsplit=(); \
	  for file in $$(find $(TOP_OBJ) -maxdepth 1 -name '*.cpp' -size +2M -printf '%f\n'); do \
	    unsplit+=(--eval="$${file%.cpp}.o: override OPT_FAST = \$$(OPT_SLOW)" \
	              --eval="$${file%.cpp}.o: VK_PCH_I_FAST = \$$(VK_PCH_I_SLOW)" \
	              --eval="$${file%.cpp}.o: Votoe_tb__pch.h.slow.gch"); \
	  done; \
	  $(MAKE) --no-print-directory -C $(TOP_OBJ) -f Votoe_tb.mk -j $(TOP_JOBS) $(TOP_OPT) "$${unsplit[@]}" otoe_tb; \
	) >$(TOP_BUILD)/build.log 2>&1 \
	  || { tail -30 $(TOP_BUILD)/build.log; echo "FAIL test-top: testbench build failed"; exit 1; }

test-top: $(TOP_BIN)
	@$(if $(COVERAGE),TOP_COV_DIR=$(COV_DATA)) bash dv/scripts/run_top $(TOP_BIN) $(TOP_BUILD)/run

# loss_scale runs outside CI, because one seed takes longer than the wall-clock
# limit of a CI test: make test-loss-scale LOSS_SCALE_SEEDS="1 2"
LOSS_SCALE_SEEDS ?= 1 2
LOSS_SCALE_TIMEOUT ?= 7200

.PHONY: test-loss-scale

test-loss-scale: $(TOP_BIN)
	@mkdir -p $(TOP_BUILD)/loss_scale
	@for seed in $(LOSS_SCALE_SEEDS); do echo "loss_scale $$seed 8000000"; done >$(TOP_BUILD)/loss_scale/list.txt
	@TOP_LIST=$(TOP_BUILD)/loss_scale/list.txt TOP_TIMEOUT=$(LOSS_SCALE_TIMEOUT) \
	  bash dv/scripts/run_top $(TOP_BIN) $(TOP_BUILD)/loss_scale
