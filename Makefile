PYTHON    ?= python3
VERILATOR ?= verilator
BUILD     ?= build
export PYTHONPATH := $(CURDIR)/dv/model

# simulations and compile jobs at a time
ifndef JOBS
JOBS := $(shell nproc)
endif

# Benches are verilated, then compiled by a sub-make of this one, so that the compile jobs
# of every bench built at the same time share the JOBS slots. They are compiled at -O1,
# which takes about half the compile time of Verilator's default -Os and simulates the
# engine cases as fast.
BENCH_VFLAGS  := --cc --exe --main --timing
BENCH_CXX_OPT ?= -O1
BENCH_COMPILE  = $(MAKE) --no-print-directory -C $(1) -f $(2).mk OPT_FAST=$(BENCH_CXX_OPT) \
                 OPT_GLOBAL=$(BENCH_CXX_OPT)

# $(call build_parallel,TARGETS): make TARGETS, JOBS compile jobs at a time
build_parallel = $(MAKE) --no-print-directory -k -j$(JOBS) $(1)

# $(call run_parallel,WORDS,COMMAND): COMMAND once per word, JOBS at a time, the word in $$0
run_parallel = printf '%s\n' $(1) | xargs -P $(JOBS) -n 1 sh -c '$(2)'

TEST_TARGETS :=
LINT_TARGETS :=
ELAB_TARGETS :=

include $(sort $(wildcard mk/*.mk))

.PHONY: all lint test elab clean
all: lint test elab

lint: $(LINT_TARGETS)
test: $(TEST_TARGETS)
elab: $(ELAB_TARGETS)

clean:
	rm -rf $(BUILD)

# The lint and elab targets are single-threaded tools, so each group runs as one step with
# JOBS of them at a time, every target printing its own PASS or FAIL line. The test targets
# and formal-ci share the cores inside themselves and run one after another, so one failure
# does not hide the rest.
.PHONY: ci
ci:
	@mkdir -p $(BUILD)
	@passed=0; failed=0; \
	for step in lint $(TEST_TARGETS) elab formal-ci; do \
	  case $$step in \
	    lint) targets="$(LINT_TARGETS)"; flags="-k -j$(JOBS) --output-sync=target";; \
	    elab) targets="$(ELAB_TARGETS)"; flags="-k -j$(JOBS) --output-sync=target";; \
	    *) targets=$$step; flags=;; \
	  esac; \
	  echo "== make $$step"; start=$$(date +%s); times >$(BUILD)/ci-times.txt; \
	  before=$$(awk -F '[ms ]+' 'NR == 2 { print $$1 * 60 + $$2 + $$3 * 60 + $$4 }' $(BUILD)/ci-times.txt); \
	  if $(MAKE) --no-print-directory $$flags $$targets; then passed=$$((passed + 1)); \
	  else echo "make $$step FAILED"; failed=$$((failed + 1)); fi; \
	  times >$(BUILD)/ci-times.txt; \
	  cpu=$$(awk -F '[ms ]+' -v before=$$before 'NR == 2 { printf "%d", $$1 * 60 + $$2 + $$3 * 60 + $$4 - before }' \
	    $(BUILD)/ci-times.txt); \
	  echo "== make $$step: $$(( $$(date +%s) - start )) s, $$cpu CPU s, $(JOBS) jobs, load $$(cut -d ' ' -f 1-3 /proc/loadavg)"; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ] && [ $$passed -gt 0 ]
