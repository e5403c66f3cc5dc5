# Retransmission buffer unit tests

RTX_BUF_DIR   := $(BUILD)/unit/rtx_buf
RTX_BUF_RTL   := rtl/otoe_rtx_buf.v rtl/otoe_rtx_fifo.v rtl/otoe_rtx_index.v rtl/otoe_rtx_reader.v \
                 rtl/otoe_rtx_walker.v rtl/otoe_rtx_room.v rtl/otoe_rtx_writer.v \
                 rtl/otoe_ram_sp.v rtl/otoe_ram_1r1w.v rtl/otoe_rtx_buf_chk.sv \
                 rtl/otoe_rtx_writer_chk.sv rtl/otoe_rtx_room_chk.sv rtl/otoe_rtx_index_chk.sv \
                 dv/binds/otoe_rtx_buf_binds.sv
RTX_BUF_TB    := dv/unit/rtx_buf/otoe_rtx_buf_tb.sv
# The testbench dominates the C++ build, and the runs are short, so it is compiled without optimization
RTX_BUF_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Irtl $(COV_FLAGS) \
                 +define+OTOE_BIND_RTX_PARK_REACHABLE=1 \
                 --x-assign unique --x-initial unique -j 2 --top-module otoe_rtx_buf_tb \
                 --output-split 3000 -MAKEFLAGS OPT_FAST=-O0
# Sizes: formal, layout and full
RTX_BUF_SIZES := s4_c16:4:16 s8_c256:8:256 s64_c2048:64:2048
# Runs: size, test, seed, cycles
RTX_BUF_RUNS  := s4_c16:random:1:200000 s4_c16:random:2:200000 s4_c16:dr2:1:0 s4_c16:dr4:1:0 \
                 s4_c16:dr16:1:0 s4_c16:dr18:1:0 s4_c16:dr20:1:0 s4_c16:dr21:1:0 s4_c16:same:1:0 \
                 s8_c256:random:3:200000 s8_c256:random:6:100000 s8_c256:dr15:1:0 s8_c256:dr16:2:0 \
                 s8_c256:dr17:1:0 s8_c256:dr18:2:0 s8_c256:dr20:2:0 s8_c256:dr21:2:0 s8_c256:same:2:0 s8_c256:groups:1:0 \
                 s8_c256:ring:1:0 \
                 s8_c256:rsmall:8:100000 s64_c2048:rsmall:7:60000 s64_c2048:rsmall:2:60000 \
                 s64_c2048:random:4:200000 s64_c2048:random:5:50000 s64_c2048:dr2:1:0 s64_c2048:dr4:1:0 \
                 s64_c2048:dr15:1:0 s64_c2048:dr16:1:0 s64_c2048:dr17:1:0 s64_c2048:dr20:1:0 s64_c2048:dr21:1:0 \
                 s64_c2048:groups:1:0 s64_c2048:ring:1:0

.PHONY: unit-rtx_buf

unit-rtx_buf:
	@set -u; mkdir -p $(RTX_BUF_DIR); status=0; . dv/scripts/known_issues.sh; \
	for size in $(RTX_BUF_SIZES); do \
	  name=$${size%%:*}; rest=$${size#*:}; sessions=$${rest%%:*}; cells=$${rest#*:}; \
	  rm -f $(RTX_BUF_DIR)/$$name/sim; \
	  if ! $(VERILATOR) $(RTX_BUF_FLAGS) -GSESSIONS=$$sessions -GCELLS=$$cells \
	      --Mdir $(RTX_BUF_DIR)/$$name -o sim $(RTX_BUF_RTL) $(RTX_BUF_TB) \
	      >$(RTX_BUF_DIR)/$$name.build.log 2>&1; then \
	    echo "FAIL rtx_buf_build_$$name: verilator failed (see $(RTX_BUF_DIR)/$$name.build.log)"; \
	    status=1; \
	  fi; \
	done; \
	for run in $(RTX_BUF_RUNS); do \
	  IFS=: read -r name test seed cycles <<<"$$run"; \
	  label="rtx_buf_$${test}_$${name}_seed$$seed"; \
	  log=$(RTX_BUF_DIR)/$$label.log; \
	  if [ ! -x $(RTX_BUF_DIR)/$$name/sim ]; then \
	    echo "FAIL $$label: no simulator"; status=1; continue; \
	  fi; \
	  timeout 600 $(RTX_BUF_DIR)/$$name/sim +verilator+rand+reset+2 +verilator+seed+$$seed \
	      +test=$$test +seed=$$seed +cycles=$$cycles $(call cov_file,$$label) >$$log 2>&1; rc=$$?; \
	  line=$$(grep -E '^(PASS|FAIL) ' $$log | tail -n 1); \
	  if [ $$rc -eq 0 ] && [[ $$line == PASS* ]]; then \
	    echo "PASS $$label"; \
	  else \
	    reason=$$(grep -m1 -E 'Assertion failed|ERROR|FAIL|%Error' $$log); \
	    echo "FAIL $$label: exit $$rc, $${reason:-no result line}"; \
	    known_line "$$label" "exit $$rc, $${reason:-no result line}" >/dev/null || status=1; \
	  fi; \
	done; \
	exit $$status
