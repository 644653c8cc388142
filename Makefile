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

# make ci runs six steps: lint, test, elab, coverage, formal and mutants. They run in the
# groups of CI_GROUPS, one group after another, and the steps of a group (joined by +) run at
# the same time: formal beside test, whose targets leave cores idle while they verilate a
# bench or finish their last runs, then lint beside elab, whose jobs are single-threaded.
# Within test, test-top and test-dec run beside the other test targets, which run one after
# another to bound the memory of the builds at the same time, and one failure does not hide
# the rest. Coverage then merges what the test runs wrote. The mutants run last and alone,
# because the wall-clock time-out of a row includes the build of its bench, and their rows
# build their own benches without coverage. Each step and test target writes its own log,
# printed with its wall and CPU seconds once it has ended.
CI_STEPS  := lint test elab coverage formal mutants
CI_GROUPS := formal+test lint+elab coverage mutants
CI_LOGS   := $(BUILD)/ci/logs

# the longest jobs of each step start first
CI_LONG   := test-top test-dec lint-tb-top lint-fsl_ue lint-fsl_gnb lint-tb-dec lint-path \
             elab-fsl_ue elab-fsl_gnb elab-fsl_dec elab-path
ci_order   = $(foreach target,$(CI_LONG),$(filter $(target),$(1))) $(filter-out $(CI_LONG),$(1))
CI_TESTS   = $(call ci_order,$(filter-out mutants,$(TEST_TARGETS)))

# shell functions of the ci recipe. ci_timed NAME COMMAND runs COMMAND, then prints its
# FAILED line if it failed and its time line, and writes its exit status to NAME.status. It
# runs in a subshell of its own, so that times counts only the children of COMMAND.
CI_FUNCTIONS = \
  ci_cpu() { awk -F '[ms ]+' 'NR == 2 { printf "%d", $$1 * 60 + $$2 + $$3 * 60 + $$4 }' $(CI_LOGS)/$$1.times; }; \
  ci_timed() { \
    name=$$1; shift; began=$$(date +%s); "$$@"; status=$$?; \
    [ $$status -eq 0 ] || echo "make $$name FAILED"; times >$(CI_LOGS)/$$name.times; \
    echo "== make $$name: $$(($$(date +%s) - began)) s, $$(ci_cpu $$name) CPU s, $(JOBS) jobs, load $$(cut -d ' ' -f 1-3 /proc/loadavg)"; \
    echo $$status >$(CI_LOGS)/$$name.status; }; \
  ci_passed() { [ "$$(cat $(CI_LOGS)/$$1.status 2>/dev/null)" = 0 ]; }; \
  ci_step() { \
    case $$1 in \
      lint) $(MAKE) --no-print-directory -k -j$(JOBS) --output-sync=target $(call ci_order,$(LINT_TARGETS));; \
      elab) $(MAKE) --no-print-directory -k -j$(JOBS) --output-sync=target $(call ci_order,$(ELAB_TARGETS));; \
      test) for target in $(filter $(CI_LONG),$(CI_TESTS)); do \
              (ci_timed $$target $(MAKE) --no-print-directory $$target) >$(CI_LOGS)/$$target.log 2>&1 & \
            done; \
            for target in $(filter-out $(CI_LONG),$(CI_TESTS)); do \
              (ci_timed $$target $(MAKE) --no-print-directory $$target) >$(CI_LOGS)/$$target.log 2>&1; \
            done; wait; failed=0; \
            for target in $(CI_TESTS); do \
              cat $(CI_LOGS)/$$target.log; ci_passed $$target || failed=1; \
            done; [ $$failed -eq 0 ];; \
      formal) $(MAKE) --no-print-directory formal-ci;; \
      mutants) $(MAKE) --no-print-directory COVERAGE=0 mutants;; \
      *) $(MAKE) --no-print-directory $$1;; \
    esac; }

.PHONY: ci
ci:
	@rm -rf $(CI_LOGS)
	@mkdir -p $(CI_LOGS)
	@$(CI_FUNCTIONS); passed=0; failed=0; began=$$(date +%s); \
	ci_count() { if ci_passed $$1; then passed=$$((passed + 1)); else failed=$$((failed + 1)); fi; }; \
	for group in $(CI_GROUPS); do \
	  started=; \
	  for step in $$(echo $$group | tr + ' '); do \
	    case " $(CI_STEPS) " in *" $$step "*) ;; *) continue;; esac; \
	    (ci_timed $$step ci_step $$step) >$(CI_LOGS)/$$step.log 2>&1 </dev/null & started="$$started $$step:$$!"; \
	  done; \
	  for entry in $$started; do \
	    wait $${entry#*:}; echo "== make $${entry%%:*}"; cat $(CI_LOGS)/$${entry%%:*}.log; ci_count $${entry%%:*}; \
	  done; \
	done; \
	times >$(CI_LOGS)/ci.times; echo "== make ci: $$(($$(date +%s) - began)) s, $$(ci_cpu ci) CPU s"; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ] && [ $$passed -gt 0 ]
