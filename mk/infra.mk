SLANG          ?= slang
YOSYS          ?= yosys
VERIBLE_FORMAT ?= verible-verilog-format
INFRA_BUILD    := $(BUILD)/infra

# Every rtl/*.f with a "// top: module [NAME=VALUE ...]" line is a build. Each such line
# is linted and elaborated once, with its parameter overrides, as its own target
# (lint-<build>.<line>, elab-<build>.<line>), so that the lines of every build can run at
# the same time.
RTL_BUILDS   := $(patsubst rtl/%.f,%,$(shell grep -l '^// top:' rtl/*.f 2>/dev/null))
LINT_BUILDS  := $(addprefix lint-,$(RTL_BUILDS))
ELAB_BUILDS  := $(addprefix elab-,$(RTL_BUILDS))
top_lines     = $(shell seq $(shell grep -c '^// top:' rtl/$(1).f))
LINT_LINES   := $(foreach b,$(RTL_BUILDS),$(foreach n,$(call top_lines,$(b)),lint-$(b).$(n)))
ELAB_LINES   := $(foreach b,$(RTL_BUILDS),$(foreach n,$(call top_lines,$(b)),elab-$(b).$(n)))

# $(call top_line,BUILD.LINE): sets file, top and settings in the shell
top_line = file=rtl/$(basename $(1)).f; \
  line=$$(sed -n 's|^// top:||p' $$file | sed -n '$(patsubst .%,%,$(suffix $(1)))p'); \
  set -- $$line; top=$$1; shift; settings="$$*"

LINT_TARGETS += $(LINT_BUILDS)
ELAB_TARGETS += $(ELAB_BUILDS)
TEST_TARGETS += test-common

.PHONY: lint-common elab-common test-common format $(LINT_BUILDS) $(ELAB_BUILDS) $(LINT_LINES) $(ELAB_LINES)

lint-common: lint-fsl_common
elab-common: elab-fsl_common

$(foreach b,$(RTL_BUILDS),$(eval lint-$(b): $(filter lint-$(b).%,$(LINT_LINES))))
$(foreach b,$(RTL_BUILDS),$(eval elab-$(b): $(filter elab-$(b).%,$(ELAB_LINES))))

$(LINT_BUILDS) $(ELAB_BUILDS):
	@echo "PASS $@"

# verilator -Wall with the waiver file, then slang with its extra warnings as errors
$(LINT_LINES): lint-%: rtl/lint_waivers.vlt
	@$(call top_line,$*); \
	overrides=; for setting in $$settings; do overrides="$$overrides -G$$setting"; done; \
	if $(VERILATOR) --lint-only --quiet -Wall rtl/lint_waivers.vlt -f $$file --top-module $$top \
	     $$overrides </dev/null && \
	   $(SLANG) -q -Wextra -Werror -f $$file --top $$top $$overrides </dev/null; then \
	  echo "PASS lint $$file $$top$$overrides"; \
	else echo "FAIL lint $$file $$top$$overrides"; exit 1; fi

$(ELAB_LINES): elab-%: syn/elab.tcl
	@mkdir -p $(INFRA_BUILD)
	@$(call top_line,$*); \
	if ELAB_FILELIST=$$file ELAB_TOP=$$top ELAB_PARAMS="$$settings" $(YOSYS) -q \
	     -l $(INFRA_BUILD)/elab-$*.log -c syn/elab.tcl </dev/null; then \
	  echo "PASS elab $$file $$top $$settings"; \
	else echo "FAIL elab $$file $$top $$settings (log $(INFRA_BUILD)/elab-$*.log)"; exit 1; fi

# common tests: each seed also starts every flop from its own random value
TB_COMMON_SEEDS := 1 2 3
TB_COMMON_DIR   := $(INFRA_BUILD)/tb_common
TB_COMMON_SRCS  := dv/tb/tb_common.sv dv/sva/fsl_fifo_chk.sv dv/sva/fsl_ram_chk.sv \
                   $(shell sed -n 's|^\(rtl/.*\.v\)$$|\1|p' rtl/fsl_common.f)

# $(call tb_common_build,FLAGS,FILES): verilate tb_common into the target's folder and compile it
define tb_common_build
	@mkdir -p $(@D)
	@rm -f $@
	$(VERILATOR) $(1) --assert --timescale 1ns/1ps $(BENCH_NO_IMPLICIT) \
	  --x-assign unique --x-initial unique -Mdir $(@D) --top-module tb_common \
	  -f rtl/fsl_common.f $(2) \
	  dv/sva/fsl_fifo_chk.sv dv/sva/fsl_ram_chk.sv dv/tb/tb_common.sv
	+@$(call BENCH_COMPILE,$(@D),Vtb_common) >$(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }
endef

$(TB_COMMON_DIR)/Vtb_common: rtl/fsl_common.f $(TB_COMMON_SRCS)
	$(call tb_common_build,$(BENCH_VFLAGS))

# The same bench again with the wrappers on the macro simulation models, which is the only
# run of their macro branches before synthesis. It has no coverage data.
TB_MACROS_DIR := $(INFRA_BUILD)/tb_common_macros

$(TB_MACROS_DIR)/Vtb_common: rtl/fsl_common.f $(TB_COMMON_SRCS) dv/gates/fsl_macro_models.v
	$(call tb_common_build,--cc --exe --main --timing +define+FSL_ASAP7_MACROS,dv/gates/fsl_macro_models.v)

# the seeds of both benches run at the same time
TB_COMMON_RUNS := $(foreach seed,$(TB_COMMON_SEEDS),$(TB_COMMON_DIR):$(seed) $(TB_MACROS_DIR):$(seed))

test-common:
	@$(call build_parallel,$(TB_COMMON_DIR)/Vtb_common $(TB_MACROS_DIR)/Vtb_common) \
	  || { echo "test-common FAIL: bench build"; exit 1; }
	@$(call run_parallel,$(TB_COMMON_RUNS),dir=$${0%:*}; seed=$${0#*:}; log=$$dir/seed$$seed.log; \
	  rm -f $$log.status $$dir/seed$$seed.dat; \
	  if [ $$dir = $(TB_COMMON_DIR) ]; then coverage="$(call cov_file,$$dir/seed$$seed.dat)"; else coverage=; fi; \
	  $$dir/Vtb_common +seed=$$seed +verilator+seed+$$seed +verilator+rand+reset+2 $$coverage \
	    </dev/null >$$log 2>&1; echo $$? >$$log.status)
	@for run in $(TB_COMMON_RUNS); do \
	  dir=$${run%:*}; seed=$${run#*:}; log=$$dir/seed$$seed.log; cat $$log; \
	  if [ "$$(cat $$log.status)" != 0 ] || ! grep -q '^tb_common PASS' $$log; then \
	    echo "test-common $$(basename $$dir) seed $$seed FAIL"; exit 1; \
	  fi; \
	done; echo "test-common PASS"

# house format, run by hand and not in CI
FORMAT_FILES ?= $(wildcard rtl/*.v rtl/*/*.v dv/sva/*.sv dv/tb/*.sv)
format:
	$(VERIBLE_FORMAT) --inplace --column_limit=100 --indentation_spaces=2 $(FORMAT_FILES)

