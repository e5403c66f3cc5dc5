# Receive path unit tests: rx parse and rx deliver against the scapy cases

RX_PARSE_DIR   := $(BUILD)/unit/rx_parse
RX_PARSE_RTL   := rtl/otoe_rx_parse.v rtl/otoe_rx_hdr.v rtl/otoe_rx_match.v rtl/otoe_rx_event.v \
                  rtl/otoe_rx_opt.v rtl/otoe_rx_cam.v rtl/otoe_rx_evq.v \
                  rtl/otoe_rx_cut.v rtl/otoe_rx_preview.v rtl/otoe_rx_deliver.v rtl/otoe_ram_sp.v rtl/otoe_ram_1r1w.v \
                  rtl/otoe_rx_payload.v rtl/otoe_rx_framing.v rtl/otoe_rx_records.v \
                  rtl/otoe_rx_parse_chk.sv rtl/otoe_rx_deliver_chk.sv rtl/otoe_rx_evq_chk.sv \
                  dv/binds/otoe_rx_parse_binds.sv
RX_PARSE_TB    := dv/unit/rx_parse/tb_rx_parse.sv
RX_PARSE_CASES := dv/tests/cases/rx_parse
RX_PARSE_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Irtl $(COV_FLAGS) \
                  --x-assign unique --x-initial unique -j 2 --top-module tb_rx_parse
# Runs: case and seed
RX_PARSE_RUNS  := basic:1 options:1 malformed:1 host:1 vlan:1 ipopt:1 trim:1 framing:1 \
                  framing:2 framing_long:1 min64_b2b:1 min64_b2b:2 random_b2b:1 random_b2b:2 gaps:1 gaps:2 \
                  sink_random:1 sink_random:2 padding:1 event_burst:1 event_burst:2 \
                  buffer_full:1 reset_mid:1 early_mix:1 early_mix:2 early_ack:1 early_ack_vlan:1 early_ack_odd:1 early_ack_odd_vlan:1
# Runs with a ready that waits at most three cycles, as the session table does, where the
# event queue must stay within its bound and drop nothing
RX_PARSE_PIPE_RUNS := min64_b2b:1 min64_b2b:3 random_b2b:1 early_mix:1 early_ack:1 early_ack_odd:2

.PHONY: unit-rx_parse

unit-rx_parse:
	@set -u; mkdir -p $(RX_PARSE_DIR); status=0; \
	if ! $(VERILATOR) $(RX_PARSE_FLAGS) --Mdir $(RX_PARSE_DIR)/obj -o sim $(RX_PARSE_RTL) \
	    $(RX_PARSE_TB) >$(RX_PARSE_DIR)/build.log 2>&1; then \
	  echo "FAIL rx_parse_build: verilator failed (see $(RX_PARSE_DIR)/build.log)"; exit 1; \
	fi; \
	for run in $(RX_PARSE_RUNS); do \
	  name=$${run%%:*}; seed=$${run#*:}; label="rx_parse_$${name}_seed$$seed"; \
	  log=$(RX_PARSE_DIR)/$$label.log; \
	  timeout 600 $(RX_PARSE_DIR)/obj/sim +verilator+rand+reset+2 +verilator+seed+$$seed \
	      +case=$(RX_PARSE_CASES)/$$name $(call cov_file,$$label) >$$log 2>&1; rc=$$?; \
	  line=$$(grep -E '^(PASS|FAIL) ' $$log | tail -n 1); \
	  if [ $$rc -eq 0 ] && [[ $$line == PASS* ]]; then \
	    echo "PASS $$label"; \
	  else \
	    reason=$$(grep -m1 -E 'ERROR|assertion failed|FAIL|%Error' $$log); \
	    echo "FAIL $$label: exit $$rc, $${reason:-no result line}"; status=1; \
	  fi; \
	done; \
	for run in $(RX_PARSE_PIPE_RUNS); do \
	  name=$${run%%:*}; seed=$${run#*:}; label="rx_parse_$${name}_pipe_seed$$seed"; \
	  log=$(RX_PARSE_DIR)/$$label.log; \
	  timeout 600 $(RX_PARSE_DIR)/obj/sim +verilator+rand+reset+2 +verilator+seed+$$seed \
	      +case=$(RX_PARSE_CASES)/$$name +pipe_ready $(call cov_file,$$label) >$$log 2>&1; rc=$$?; \
	  line=$$(grep -E '^(PASS|FAIL) ' $$log | tail -n 1); \
	  if [ $$rc -eq 0 ] && [[ $$line == PASS* ]]; then \
	    echo "PASS $$label"; \
	  else \
	    reason=$$(grep -m1 -E 'ERROR|assertion failed|FAIL|%Error' $$log); \
	    echo "FAIL $$label: exit $$rc, $${reason:-no result line}"; status=1; \
	  fi; \
	done; \
	exit $$status
