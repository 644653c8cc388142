MUTANT_TABLE   := dv/mutants.tsv
MUTANT_JOBS    ?= $(JOBS)
MUTANT_TIMEOUT ?= 2400

# the cheapest bench for each unit: one build of each unit test, every case of that build
MUTANT_DEC_UE   = $(shell grep -l '^list_size = 8' $(addsuffix /cfg.txt,$(DEC_CASES)) | \
                    xargs grep -L -e '^mode = 2' -e '^n_log = 10' | xargs -n 1 dirname)
MUTANT_DEC_GNB  = $(shell grep -l '^list_size = 8' $(addsuffix /cfg.txt,$(DEC_CASES)) | \
                    xargs grep -l -e '^mode = 2' -e '^n_log = 10' | xargs -n 1 dirname)
MUTANT_TOP_CASES = $(shell grep -l '^cycle_w 32' $(addsuffix /cfg.txt,$(TOP_CASES)) | \
                     xargs grep -L -e '^build gnb' -e '^n_max ' | xargs -n 1 dirname)

.PHONY: mutants mutant-construct mutant-path mutant-dec-ue mutant-dec-gnb mutant-ratercv mutant-ratercv-gnb \
        mutant-top

# every row that was killed must still be killed. The rows of one make target share one
# copy of the tree with each fault behind a switch, so each bench is built once, at the
# tests' own optimisation level, and the copy must pass with every fault off before its
# rows run. MUTANT_JOBS targets run at a time, the top-level rows first because their
# bench takes longest. A row that is neither killed, proved equivalent nor waived fails
# the target too.
mutants:
	@ids=$$(awk -F '\t' '$$8 == "killed" { print ($$7 ~ /top/ ? 0 : $$7 ~ /dec/ ? 1 : 2), $$1 }' \
	  $(MUTANT_TABLE) | sort -n | cut -d ' ' -f 2); \
	open=$$(awk -F '\t' '$$1 ~ /^m[0-9]+$$/ && $$8 != "killed" && $$8 !~ /^equivalent \((eqy|sby miter.*)\)$$/ && \
	  $$8 !~ /^waived: / { print $$1 }' $(MUTANT_TABLE)); \
	test -n "$$ids" || { echo "FAIL mutants: no killed row in $(MUTANT_TABLE)"; exit 1; }; \
	$(PYTHON) scripts/mutants.py --jobs $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT) --expect killed --run $$ids; \
	status=$$?; \
	if [ -n "$$open" ]; then echo "FAIL mutants: no killing test or proof for" $$open; exit 1; fi; \
	exit $$status

mutant-construct:
	@$(call build_parallel,$(CONSTRUCT_DIR)/n1024/Vtb_construct $(CONSTRUCT_DIR)/cases_1024.txt) \
	  || { echo "FAIL mutant-construct: bench build"; exit 1; }
	@log=$(CONSTRUCT_DIR)/n1024-seed1.log; \
	$(CONSTRUCT_DIR)/n1024/Vtb_construct +cases=$(CONSTRUCT_DIR)/cases_1024.txt \
	  +seed=1 +stop_after=1 +verilator+seed+1 +verilator+rand+reset+2 </dev/null >$$log 2>&1; \
	status=$$?; grep -E '^(tb_construct|PASS|FAIL)' $$log | head -n 20; \
	[ $$status -eq 0 ] && grep -q '^PASS tb_construct' $$log

# path.mk is read after this file, so its bench is made from the recipe
mutant-path:
	@$(call build_parallel,$(PATH_BUILD)/path_l8/Vtb_path) || { echo "FAIL mutant-path: bench build"; exit 1; }
	@for s in $(PATH_SEEDS); do \
	  log=$(PATH_BUILD)/path_l8/seed$$s.log; \
	  $(PATH_BUILD)/path_l8/Vtb_path +verilator+seed+$$s +verilator+rand+reset+2 +seed=$$s </dev/null >$$log 2>&1 \
	    && grep -q '^PASS tb_path' $$log || { tail -n 20 $$log; echo "FAIL mutant-path seed $$s"; exit 1; }; \
	done; echo "PASS mutant-path"

mutant-dec-ue:
	@$(MAKE) --no-print-directory test-dec DEC_CASES="$(MUTANT_DEC_UE)"

mutant-dec-gnb:
	@$(MAKE) --no-print-directory test-dec DEC_CASES="$(MUTANT_DEC_GNB)"

mutant-ratercv:
	@$(MAKE) --no-print-directory test-ratercv RATERCV_RUNS=ue:512:2:2026:0:0

mutant-ratercv-gnb:
	@$(MAKE) --no-print-directory test-ratercv RATERCV_RUNS=gnb:1024:1:1024:1:200

# each case runs with the run-time arguments of make test-top, and the first failing case
# stops the target; a wall-clock time-out is reported as such and is no kill
mutant-top:
	@$(call build_parallel,$(TOP_DIR)/ue_w32/Vtb_top) || { echo "FAIL mutant-top: bench build"; exit 1; }
	@for case in $(MUTANT_TOP_CASES); do \
	  log=$(TOP_DIR)/$$(basename $$case).log; $(TOP_SEED_OF); \
	  test -n "$$seed" || { echo "FAIL $$case: cfg.txt has no nonzero seed line"; exit 1; }; \
	  timeout 1200 $(TOP_DIR)/ue_w32/Vtb_top +case=$$case $(TOP_RUN_ARGS) </dev/null >$$log 2>&1; status=$$?; \
	  if [ $$status -eq 124 ]; then echo "FAIL $$case: wall-clock time-out"; exit 1; fi; \
	  if [ $$status -ne 0 ] || ! grep -q '^tb_top PASS' $$log; then \
	    grep -E '^tb_top (ERROR|FAIL)' $$log | head -n 5; echo "FAIL $$case (exit $$status)"; exit 1; \
	  fi; echo "PASS $$case"; \
	done

