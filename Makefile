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
