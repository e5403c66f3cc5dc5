# Host DMA unit test
HOST_DMA_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
HOST_DMA_BUILD := $(HOST_DMA_ROOT)/build/unit/host_dma
HOST_DMA_TB := $(HOST_DMA_ROOT)/dv/unit/host_dma
# The pipeline stand-in answers commands after a random delay, so the
# descriptor store's checker leaves out its pipeline bound here
HOST_DMA_VFLAGS := +define+OTOE_BIND_DMA_DESC_PIPE_CYCLES=0 --binary --timing --assert -Wall -Wno-fatal -j 2 -CFLAGS -O1 \
	--x-assign unique --x-initial unique -I$(HOST_DMA_ROOT)/rtl $(COV_FLAGS)
HOST_DMA_RUN := +verilator+rand+reset+2
HOST_DMA_RTL := $(HOST_DMA_ROOT)/rtl/otoe_ram_sp.v $(HOST_DMA_ROOT)/rtl/otoe_ram_1r1w.v \
	$(HOST_DMA_ROOT)/rtl/otoe_dma_fifo.v $(HOST_DMA_ROOT)/rtl/otoe_dma_sq.v \
	$(HOST_DMA_ROOT)/rtl/otoe_dma_desc.v $(HOST_DMA_ROOT)/rtl/otoe_dma_send.v \
	$(HOST_DMA_ROOT)/rtl/otoe_dma_rq.v $(HOST_DMA_ROOT)/rtl/otoe_host_dma.v \
	$(HOST_DMA_ROOT)/rtl/otoe_host_dma_chk.sv $(HOST_DMA_ROOT)/rtl/otoe_dma_fifo_chk.sv \
	$(HOST_DMA_ROOT)/rtl/otoe_dma_desc_chk.sv \
	$(HOST_DMA_ROOT)/dv/cover/otoe_host_dma_cover.sv $(HOST_DMA_ROOT)/dv/binds/otoe_host_dma_binds.sv
# Seed and ring sizes of each run
HOST_DMA_RUNS := 1:4:12 2:4:12 3:4:12 4:8:16 5:0:8 6:1:6 7:2:20 8:3:10

.PHONY: unit-host_dma
unit-host_dma:
	mkdir -p $(HOST_DMA_BUILD)
	verilator $(HOST_DMA_VFLAGS) --top-module tb_host_dma --Mdir $(HOST_DMA_BUILD)/obj -o tb \
		$(HOST_DMA_RTL) $(HOST_DMA_TB)/tb_host_dma.sv > $(HOST_DMA_BUILD)/build.log 2>&1 \
		|| (cat $(HOST_DMA_BUILD)/build.log; echo "FAIL host_dma: build"; exit 1)
	@status=0; . dv/scripts/known_issues.sh; for run in $(HOST_DMA_RUNS); do \
	  seed=$${run%%:*}; sizes=$${run#*:}; sq=$${sizes%%:*}; rq=$${sizes#*:}; \
	  log=$(HOST_DMA_BUILD)/run_$$seed.log; \
	  $(HOST_DMA_BUILD)/obj/tb $(HOST_DMA_RUN) +verilator+seed+$$seed +verilator+quiet +seed=$$seed \
	    +sq_log2=$$sq +rq_log2=$$rq $(call cov_file,host_dma_seed$$seed) > $$log 2>&1; rc=$$?; \
	  result=$$(grep -E '^(PASS|FAIL) host_dma' $$log | tail -n 1); \
	  if [ $$rc -ne 0 ] || [ "$${result%% *}" != PASS ]; then \
	    message="sq $$sq rq $$rq: $${result:-no result line}"; \
	    echo "FAIL host_dma_seed$$seed: $$message"; \
	    known_line "host_dma_seed$$seed" "$$message" >/dev/null || status=1; \
	  else echo "$$result (seed $$seed, rings 2^$$sq entries and 2^$$rq bytes)"; fi; \
	done; exit $$status
