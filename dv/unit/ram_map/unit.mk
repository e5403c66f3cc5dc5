# RAM wrappers with and without the ASAP7 macro mapping

RAM_MAP_DIR   := $(BUILD)/unit/ram_map
RAM_MAP_SRC   := rtl/otoe_ram_sp.v rtl/otoe_ram_1r1w.v dv/unit/ram_map/otoe_ram_map_tb.sv
RAM_MAP_FLAGS := --binary --timing -Wno-fatal -Wno-lint -Wno-style -j 2 -y syn/asap7 $(COV_FLAGS) \
                 --x-assign unique --x-initial unique --top-module otoe_ram_map_tb

.PHONY: unit-ram_map

unit-ram_map:
	@set -u; mkdir -p $(RAM_MAP_DIR); status=0; \
	for variant in behavioural asap7; do \
	  defs=""; [ $$variant = asap7 ] && defs="+define+OTOE_ASAP7"; \
	  log=$(RAM_MAP_DIR)/$$variant.log; \
	  if ! $(VERILATOR) $(RAM_MAP_FLAGS) $$defs --Mdir $(RAM_MAP_DIR)/$$variant -o sim \
	      $(RAM_MAP_SRC) >$(RAM_MAP_DIR)/$$variant.build.log 2>&1; then \
	    echo "FAIL ram_map_$$variant: verilator failed (see $(RAM_MAP_DIR)/$$variant.build.log)"; \
	    status=1; continue; \
	  fi; \
	  timeout 600 $(RAM_MAP_DIR)/$$variant/sim +verilator+rand+reset+2 $(call cov_file,ram_map_$$variant) >$$log 2>&1; rc=$$?; \
	  line=$$(grep -E '^(PASS|FAIL) ' $$log | tail -n 1); \
	  if [ $$rc -eq 0 ] && [[ $$line == PASS* ]]; then echo "$$line"; \
	  else echo "FAIL ram_map_$$variant: exit $$rc, $${line:-no result line}"; status=1; fi; \
	done; \
	if grep -h '^digest' $(RAM_MAP_DIR)/behavioural.log >$(RAM_MAP_DIR)/behavioural.digest && \
	   grep -h '^digest' $(RAM_MAP_DIR)/asap7.log >$(RAM_MAP_DIR)/asap7.digest && \
	   [ -s $(RAM_MAP_DIR)/asap7.digest ] && \
	   cmp -s $(RAM_MAP_DIR)/behavioural.digest $(RAM_MAP_DIR)/asap7.digest; then \
	  echo "PASS ram_map_compare"; \
	else \
	  echo "FAIL ram_map_compare: read data digests differ or are missing"; status=1; \
	fi; \
	exit $$status
