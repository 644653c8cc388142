PYTHON    ?= python3
VERILATOR ?= verilator
BUILD     ?= build
export PYTHONPATH := $(CURDIR)/dv/model

# simulations and compile jobs at a time
ifndef JOBS
JOBS := $(shell nproc)
endif

# Every bench is built with line and cover-property coverage, so that the test runs write
# the data that make coverage merges. Each run names its own file with $(call cov_file,PATH).
# COVERAGE=0 builds the benches without it.
COVERAGE   ?= 1
COV_VFLAGS := $(if $(filter 1,$(COVERAGE)),--coverage-line --coverage-user dv/coverage.vlt)
cov_file    = $(if $(filter 1,$(COVERAGE)),+verilator+coverage+file+$(1))

# Benches are verilated, then compiled by a sub-make of this one, so that the compile jobs
# of every bench built at the same time share the JOBS slots. They are compiled at -O1,
# which takes about half the compile time of Verilator's default -Os and simulates the
# engine cases as fast.
BENCH_VFLAGS  := --cc --exe --main --timing $(COV_VFLAGS)

# A bound checker port that names a signal its target lacks would otherwise become an
# implicit net, which the checker reads as a random value. Every bench makes it an error,
# placed after the bench's own warning switches so that -Wno-lint does not turn it off.
BENCH_NO_IMPLICIT := -Wwarn-IMPLICIT -Werror-IMPLICIT
BENCH_CXX_OPT ?= -O1
BENCH_COMPILE  = $(MAKE) --no-print-directory -C $(1) -f $(2).mk OPT_FAST=$(BENCH_CXX_OPT) \
                 OPT_GLOBAL=$(BENCH_CXX_OPT)

comma := ,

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

# make ci runs six steps: lint, test, elab, coverage, formal and mutants. The lint and elab
# targets are single-threaded tools, so each of those steps runs its targets JOBS at a
# time, every target printing its own PASS or FAIL line. The test targets share the cores
# inside themselves and run one after another, so one failure does not hide the rest, and
# coverage then merges the data that their runs wrote. The mutant rows build their own
# benches in copies of the tree, without coverage.
CI_STEPS := lint test elab coverage formal mutants

# $(call ci_mark,NAME): NAME_wall and NAME_cpu, the wall clock and the CPU seconds (user plus
# system) of the finished children so far; $(call ci_time,NAME,LABEL) prints the time since
ci_mark = times >$(BUILD)/ci-times.txt; $(1)_wall=$$(date +%s); \
          $(1)_cpu=$$(awk -F '[ms ]+' 'NR == 2 { print $$1 * 60 + $$2 + $$3 * 60 + $$4 }' $(BUILD)/ci-times.txt)
ci_time = $(call ci_mark,now); echo "== make $(2): $$((now_wall - $(1)_wall)) s, \
          $$(awk -v a=$$now_cpu -v b=$$$(1)_cpu 'BEGIN { printf "%d", a - b }') CPU s$(3)"

.PHONY: ci
ci:
	@mkdir -p $(BUILD)
	@passed=0; failed=0; \
	for step in $(CI_STEPS); do \
	  flags=; each=; \
	  case $$step in \
	    lint) targets="$(LINT_TARGETS)"; flags="-k -j$(JOBS) --output-sync=target";; \
	    elab) targets="$(ELAB_TARGETS)"; flags="-k -j$(JOBS) --output-sync=target";; \
	    test) targets="$(filter-out mutants,$(TEST_TARGETS))"; each=1;; \
	    formal) targets=formal-ci;; \
	    mutants) targets=mutants; flags=COVERAGE=0;; \
	    *) targets=$$step;; \
	  esac; \
	  echo "== make $$step"; $(call ci_mark,step); ok=1; \
	  if [ -n "$$each" ]; then \
	    for target in $$targets; do \
	      $(call ci_mark,target); \
	      $(MAKE) --no-print-directory $$target || { echo "make $$target FAILED"; ok=0; }; \
	      $(call ci_time,target,$$target); \
	    done; \
	  else \
	    $(MAKE) --no-print-directory $$flags $$targets || ok=0; \
	  fi; \
	  if [ $$ok = 1 ]; then passed=$$((passed + 1)); else echo "make $$step FAILED"; failed=$$((failed + 1)); fi; \
	  $(call ci_time,step,$$step,$(comma) $(JOBS) jobs$(comma) load $$(cut -d ' ' -f 1-3 /proc/loadavg)); \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ] && [ $$passed -gt 0 ]
