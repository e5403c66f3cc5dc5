# Fast path and output stage unit tests

FAST_PATH_DIR   := $(BUILD)/unit/fast_path
FAST_PATH_RTL   := rtl/otoe_fast_path.v rtl/otoe_fp_decide.v rtl/otoe_fp_reader.v rtl/otoe_fp_beat.v rtl/otoe_tpl_store.v rtl/otoe_tx_out.v \
                   rtl/otoe_ram_sp.v rtl/otoe_ram_1r1w.v \
                   rtl/otoe_fast_path_chk.sv rtl/otoe_fp_reader_chk.sv rtl/otoe_tx_out_chk.sv \
                   rtl/otoe_fp_decide_chk.sv \
                   dv/cover/otoe_fast_path_cover.sv dv/cover/otoe_tx_out_cover.sv dv/binds/otoe_fast_path_binds.sv
FAST_PATH_TB    := dv/unit/fast_path/otoe_fast_path_tb.sv
# Directed cases: credit around a write-back, and session release (sizes s8 and full)
FAST_PATH_WB_TB := dv/unit/fast_path/otoe_fp_wb_tb.sv
# The unit testbench draws builder sequence numbers at random, so the output
# stage's checker does not compare them with the next-sequence table here
FAST_PATH_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Irtl $(COV_FLAGS) \
                   +define+OTOE_BIND_TX_OUT_SEQ_FROM_TABLE=0 \
                   --x-assign unique --x-initial unique -j 2 --top-module otoe_fast_path_tb
FAST_PATH_WB_FLAGS := $(subst otoe_fast_path_tb,otoe_fp_wb_tb,$(FAST_PATH_FLAGS))
# Sizes: name, sessions, cells, templates
FAST_PATH_SIZES := s8:8:256:8 s4:4:16:4 full:64:2048:256
# Runs: size, seed, cycles, extra plusargs (midreset puts a reset in mid-traffic, hs_busy
# writes the header shadow every few cycles)
FAST_PATH_RUNS  := s8:1:20000: s8:2:20000: s8:3:20000: s8:4:40000: s4:5:20000: full:6:20000: \
                   s8:7:20000:+midreset full:8:20000:+midreset s8:9:20000:+hs_busy full:10:20000:+hs_busy

.PHONY: unit-fast_path

unit-fast_path:
	@set -u; mkdir -p $(FAST_PATH_DIR); status=0; \
	for size in $(FAST_PATH_SIZES); do \
	  IFS=: read -r name sessions cells templates <<<"$$size"; \
	  if ! $(VERILATOR) $(FAST_PATH_FLAGS) -GSESSIONS=$$sessions -GCELLS=$$cells \
	      -GTEMPLATES=$$templates --Mdir $(FAST_PATH_DIR)/$$name -o sim \
	      $(FAST_PATH_RTL) $(FAST_PATH_TB) >$(FAST_PATH_DIR)/$$name.build.log 2>&1; then \
	    echo "FAIL fast_path_build_$$name: verilator failed (see $(FAST_PATH_DIR)/$$name.build.log)"; \
	    status=1; \
	  fi; \
	  if [ $$name != s4 ]; then \
	    if ! $(VERILATOR) $(FAST_PATH_WB_FLAGS) -GSESSIONS=$$sessions -GCELLS=$$cells \
	        -GTEMPLATES=$$templates --Mdir $(FAST_PATH_DIR)/wb_$$name -o sim \
	        $(FAST_PATH_RTL) $(FAST_PATH_WB_TB) >$(FAST_PATH_DIR)/wb_$$name.build.log 2>&1; then \
	      echo "FAIL fast_path_wb_build_$$name: verilator failed (see $(FAST_PATH_DIR)/wb_$$name.build.log)"; \
	      status=1; \
	    fi; \
	  fi; \
	done; \
	for name in s8 full; do \
	  label="fast_path_wb_$$name"; log=$(FAST_PATH_DIR)/$$label.log; \
	  if [ ! -x $(FAST_PATH_DIR)/wb_$$name/sim ]; then \
	    echo "FAIL $$label: no simulator"; status=1; continue; \
	  fi; \
	  timeout 600 $(FAST_PATH_DIR)/wb_$$name/sim +verilator+rand+reset+2 +verilator+seed+1 \
	      +seed=1 >$$log 2>&1; rc=$$?; \
	  line=$$(grep -E '^(PASS|FAIL) ' $$log | tail -n 1); \
	  if [ $$rc -eq 0 ] && [[ $$line == PASS* ]]; then \
	    echo "PASS $$label"; \
	  else \
	    reason=$$(grep -m1 -E 'Assertion failed|ERROR|FAIL|%Error' $$log); \
	    echo "FAIL $$label: exit $$rc, $${reason:-no result line}"; status=1; \
	  fi; \
	done; \
	for run in $(FAST_PATH_RUNS); do \
	  IFS=: read -r name seed cycles extra <<<"$$run"; \
	  case "$$extra" in *midreset*) suffix=_reset;; *hs_busy*) suffix=_hs_busy;; *) suffix=;; esac; \
	  label="fast_path_$${name}_seed$$seed$$suffix"; \
	  log=$(FAST_PATH_DIR)/$$label.log; \
	  if [ ! -x $(FAST_PATH_DIR)/$$name/sim ]; then \
	    echo "FAIL $$label: no simulator"; status=1; continue; \
	  fi; \
	  timeout 600 $(FAST_PATH_DIR)/$$name/sim +verilator+rand+reset+2 +verilator+seed+$$seed \
	      +seed=$$seed +cycles=$$cycles $$extra $(call cov_file,$$label) >$$log 2>&1; rc=$$?; \
	  line=$$(grep -E '^(PASS|FAIL) ' $$log | tail -n 1); \
	  if [ $$rc -eq 0 ] && [[ $$line == PASS* ]]; then \
	    echo "PASS $$label"; \
	  else \
	    reason=$$(grep -m1 -E 'Assertion failed|ERROR|FAIL|%Error' $$log); \
	    echo "FAIL $$label: exit $$rc, $${reason:-no result line}"; status=1; \
	  fi; \
	done; \
	exit $$status
