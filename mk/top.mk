TOP_DIR    := $(BUILD)/top
TOP_F      := rtl/fsl_ue.f
TOP_CASES   = $(sort $(wildcard dv/tests/cases/top_*))
TOP_RTL     = $(wildcard rtl/*.v rtl/*/*.v) rtl/fsl_defs.vh
TOP_SVA     = $(sort $(wildcard dv/sva/*_chk.sv))
TOP_TB     := dv/tb/tb_top.sv
TOP_KNOWN  := dv/tests/known_failures.txt

# lint of the RTL belongs to the lint target, so the bench build keeps going on warnings
TOP_VFLAGS := --binary --timing --assert -j 2 --x-assign unique --x-initial unique \
              -Wno-fatal -Wno-lint -Wno-style --top-module tb_top

.PHONY: test-top top-cases

# one bench per counter width: 32 is the shipped block, 16 the narrowed counter of the idle-gap case
$(TOP_DIR)/w%/Vtb_top: $(TOP_F) $(TOP_RTL) $(TOP_SVA) $(TOP_TB)
	@mkdir -p $(@D)
	@echo "verilate tb_top w$*"
	@$(VERILATOR) $(TOP_VFLAGS) $(if $(filter 32,$*),,+define+TB_CYCLE_W=$*) -Mdir $(@D) -o Vtb_top \
	  -f $(TOP_F) $(TOP_SVA) $(TOP_TB) </dev/null >$(@D)/build.log 2>&1 \
	  || { tail -n 40 $(@D)/build.log; exit 1; }

# a case whose bench does not build or whose run does not print PASS fails, unless the
# known-failure list names it with its reason
test-top:
	@test -f $(TOP_F) || { echo "FAIL test-top: $(TOP_F) missing"; exit 1; }
	@test -n "$(TOP_CASES)" || { echo "FAIL test-top: no dv/tests/cases/top_* case"; exit 1; }
	@passed=0; failed=0; known=0; \
	for case in $(TOP_CASES); do \
	  width=$$(sed -n 's/^cycle_w //p' $$case/cfg.txt); \
	  name=$$(basename $$case); log=$(TOP_DIR)/$$name.log; \
	  if ! $(MAKE) --no-print-directory $(TOP_DIR)/w$$width/Vtb_top; then \
	    echo "FAIL $$name: bench w$$width does not build"; failed=$$((failed + 1)); continue; \
	  fi; \
	  timeout 1800 $(TOP_DIR)/w$$width/Vtb_top +case=$$case </dev/null >$$log 2>&1; \
	  status=$$?; grep -E '^tb_top (ERROR|measure|PASS|FAIL)' $$log | head -n 12; \
	  if [ $$status -eq 0 ] && grep -q '^tb_top PASS' $$log; then passed=$$((passed + 1)); \
	  elif grep -q "^$$name " $(TOP_KNOWN) 2>/dev/null; then \
	    echo "KNOWN FAIL $$name: $$(sed -n "s/^$$name //p" $(TOP_KNOWN))"; known=$$((known + 1)); \
	  else echo "FAIL $$name (exit $$status, log $$log)"; failed=$$((failed + 1)); fi; \
	done; \
	echo "test-top: $$passed passed, $$failed failed, $$known known failures"; [ $$failed -eq 0 ]

# the committed cases, written again from the model
top-cases:
	$(PYTHON) scripts/gen_top_cases.py --out dv/tests/cases

ifneq ($(and $(wildcard rtl/fsl_ue.f),$(wildcard rtl/fsl_top.v)),)
TEST_TARGETS += test-top
endif
