PNR_BUILD := $(BUILD)/pnr
PNR_CORES ?= 3

# The flow's make is not called as $(MAKE), so that make -n pnr only prints the runs and
# deletes no earlier run.
FLOW_MAKE ?= make

# Layout runs of syn/config.mk (FSL_RUN_*), smallest first. A run takes up to an hour for
# 30,000 cells and memory that grows with its size, so the runs go one at a time, outside
# make ci.
PNR_RUNS ?= sched_parse enc_back_stream dec_seq_n512_l8 sched_timer sched_engine regs llr_buf enc_cache_store \
            pe_cross_n32_l2 sched_queue enc_back_fill enc_crc enc_back_uci enc_back_select sched_admit \
            sched_launch dma enc_xform pe_node path_l8 dec_chbuf_n256 enc_rows \
            ratercv_n1024 sched_record_d8 construct_n512 ratercv_n256 enc_back_uci_read crc_l2 \
            pe_path_n1024 psum_l8_n64 sched_latency_n256 construct_n1024 crc_l4

.PHONY: pnr pnr-report

# Every run is started even if an earlier one failed, and the report then fails on the
# reports that the failed run did not write.
pnr:
	@test -n "$(FLOW_HOME)" || { echo "FAIL pnr: FLOW_HOME is not set"; exit 1; }
	@for run in $(PNR_RUNS); do \
	  dir=$(CURDIR)/$(PNR_BUILD)/$$run; rm -rf $$dir && mkdir -p $$dir; \
	  echo "pnr $$run: $(FLOW_HOME) flow, $(PNR_CORES) cores, log $(PNR_BUILD)/$$run/flow.log"; \
	  begin=$$(date +%s); load=$$(cut -d ' ' -f 1-3 /proc/loadavg); \
	  MAKEFLAGS= $(FLOW_MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk FSL_UNIT=$$run \
	    WORK_HOME=$$dir NUM_CORES=$(PNR_CORES) finish </dev/null >$$dir/flow.log 2>&1 \
	    || echo "FAIL pnr $$run: flow, see $(PNR_BUILD)/$$run/flow.log"; \
	  { echo "wall_seconds = $$(($$(date +%s) - begin))"; echo "load_start = $$load"; \
	    echo "load_end = $$(cut -d ' ' -f 1-3 /proc/loadavg)"; } >$$dir/wall.txt; \
	done
	@$(MAKE) --no-print-directory pnr-report

# the table alone, from the runs already made
pnr-report:
	@$(PYTHON) scripts/pnr_report.py $(PNR_BUILD) $(PNR_RUNS)
