PYTHON    ?= python3
VERILATOR ?= verilator
BUILD     ?= build
export PYTHONPATH := $(CURDIR)/dv/model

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

# every lint, test and elab target on its own, so one failure does not hide the rest
.PHONY: ci
ci:
	@passed=0; failed=0; \
	for target in $(LINT_TARGETS) $(TEST_TARGETS) $(ELAB_TARGETS); do \
	  echo "== make $$target"; \
	  if $(MAKE) --no-print-directory $$target; then passed=$$((passed + 1)); \
	  else echo "make $$target FAILED"; failed=$$((failed + 1)); fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ] && [ $$passed -gt 0 ]
