SLANG          ?= slang
YOSYS          ?= yosys
VERIBLE_FORMAT ?= verible-verilog-format
INFRA_BUILD    := $(BUILD)/infra

# Every rtl/*.f with a "// top: module [NAME=VALUE ...]" line is a build. Each such line
# is linted and elaborated once, with its parameter overrides.
RTL_BUILDS   := $(patsubst rtl/%.f,%,$(shell grep -l '^// top:' rtl/*.f 2>/dev/null))
LINT_BUILDS  := $(addprefix lint-,$(RTL_BUILDS))
ELAB_BUILDS  := $(addprefix elab-,$(RTL_BUILDS))
TOP_LINES     = sed -n 's|^// top:||p' $<

LINT_TARGETS += $(LINT_BUILDS)
ELAB_TARGETS += $(ELAB_BUILDS)
TEST_TARGETS += test-common

.PHONY: lint-common elab-common test-common format $(LINT_BUILDS) $(ELAB_BUILDS)

lint-common: lint-fsl_common
elab-common: elab-fsl_common

# verilator -Wall with the waiver file, then slang with its extra warnings as errors
$(LINT_BUILDS): lint-%: rtl/%.f rtl/lint_waivers.vlt
	@$(TOP_LINES) | while read -r top settings; do \
	  overrides=; for setting in $$settings; do overrides="$$overrides -G$$setting"; done; \
	  echo "lint $< $$top$$overrides"; \
	  $(VERILATOR) --lint-only --quiet -Wall rtl/lint_waivers.vlt -f $< --top-module $$top \
	    $$overrides </dev/null || exit 1; \
	  $(SLANG) -q -Wextra -Werror -f $< --top $$top $$overrides </dev/null || exit 1; \
	done

$(ELAB_BUILDS): elab-%: rtl/%.f syn/elab.tcl
	@mkdir -p $(INFRA_BUILD)
	@run=0; $(TOP_LINES) | while read -r top settings; do \
	  run=$$((run + 1)); echo "elab $< $$top $$settings"; \
	  ELAB_FILELIST=$< ELAB_TOP=$$top ELAB_PARAMS="$$settings" $(YOSYS) -q \
	    -l $(INFRA_BUILD)/elab-$*-$$run.log -c syn/elab.tcl </dev/null || exit 1; \
	done

# common tests: each seed also starts every flop from its own random value
TB_COMMON_SEEDS := 1 2 3
TB_COMMON_DIR   := $(INFRA_BUILD)/tb_common
TB_COMMON_SRCS  := dv/tb/tb_common.sv dv/sva/fsl_fifo_chk.sv dv/sva/fsl_ram_chk.sv \
                   $(shell sed -n 's|^\(rtl/.*\.v\)$$|\1|p' rtl/fsl_common.f)

$(TB_COMMON_DIR)/Vtb_common: rtl/fsl_common.f $(TB_COMMON_SRCS)
	@mkdir -p $(TB_COMMON_DIR)
	@rm -f $@
	$(VERILATOR) $(BENCH_VFLAGS) --assert --timescale 1ns/1ps \
	  --x-assign unique --x-initial unique -Mdir $(TB_COMMON_DIR) --top-module tb_common \
	  -f rtl/fsl_common.f \
	  dv/sva/fsl_fifo_chk.sv dv/sva/fsl_ram_chk.sv dv/tb/tb_common.sv
	+@$(call BENCH_COMPILE,$(@D),Vtb_common) >$(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

# the seeds run at the same time
test-common:
	@$(call build_parallel,$(TB_COMMON_DIR)/Vtb_common) || { echo "test-common FAIL: bench build"; exit 1; }
	@$(call run_parallel,$(TB_COMMON_SEEDS),log=$(TB_COMMON_DIR)/seed$$0.log; rm -f $$log.status; \
	  $(TB_COMMON_DIR)/Vtb_common +seed=$$0 +verilator+seed+$$0 +verilator+rand+reset+2 </dev/null >$$log 2>&1; echo $$? >$$log.status)
	@for seed in $(TB_COMMON_SEEDS); do \
	  log=$(TB_COMMON_DIR)/seed$$seed.log; cat $$log; \
	  if [ "$$(cat $$log.status)" != 0 ] || ! grep -q '^tb_common PASS' $$log; then \
	    echo "test-common seed $$seed FAIL"; exit 1; \
	  fi; \
	done; echo "test-common PASS"

# house format, run by hand and not in CI
FORMAT_FILES ?= $(wildcard rtl/*/*.v dv/sva/*.sv dv/tb/*.sv)
format:
	$(VERIBLE_FORMAT) --inplace --column_limit=100 --indentation_spaces=2 $(FORMAT_FILES)

