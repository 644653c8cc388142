COV_BUILD   := $(BUILD)/coverage
COV_WAIVERS := dv/coverage_waivers.txt
COV_MINIMUM := 90

# The data file of every run that the test targets make. A run that did not end, or a
# target that was not run, leaves its file missing, and that fails the check. The engine
# runs are the chunks that test-dec listed.
COV_DATA = $(foreach seed,$(TB_COMMON_SEEDS),$(TB_COMMON_DIR)/seed$(seed).dat) \
           $(foreach run,$(CONSTRUCT_RUNS),$(CONSTRUCT_DIR)/$(run).dat) \
           $(foreach run,$(PATH_RUNS),$(PATH_BUILD)/$(run).dat) \
           $(foreach build,$(RATERCV_BUILDS),$(RATERCV_DIR)/$(build)/run.dat) \
           $(foreach unit,back unit,$(foreach seed,$(ENC_SEEDS),$(ENC_DIR)/$(unit)/seed$(seed).dat)) \
           $(foreach seed,$(ENC_FRONT_SEEDS),$(ENC_FRONT_DIR)/seed$(seed).dat) \
           $(foreach case,$(filter-out $(COV_KNOWN),$(notdir $(TOP_CASES))),$(TOP_DIR)/$(case).dat) \
           $(wildcard $(foreach case,$(filter $(COV_KNOWN),$(notdir $(TOP_CASES))),$(TOP_DIR)/$(case).dat))

# a listed known failure may end before it writes its data
COV_KNOWN = $(shell sed -n 's/^\(top_[^ ]*\) .*/\1/p' $(TOP_KNOWN) 2>/dev/null)

.PHONY: coverage

# merges and reports only; the test targets must have run first
coverage:
	@chunks=$$(ls $(DEC_BUILD)/v*/cases.*.list 2>/dev/null | sed 's/\.list$$/.dat/'); \
	test -n "$$chunks" || { echo "FAIL coverage: no test-dec run in $(DEC_BUILD)"; exit 1; }; \
	$(PYTHON) scripts/coverage.py --waivers $(COV_WAIVERS) --out $(COV_BUILD) --minimum $(COV_MINIMUM) \
	  --known $(TOP_KNOWN) \
	  --build ue=rtl/fsl_ue.f --build gnb=rtl/fsl_gnb.f --checkers $(sort $(wildcard dv/sva/*.sv)) \
	  -- $(COV_DATA) $$chunks
