TOP_DIR    := $(BUILD)/top
TOP_F      := rtl/fsl_ue.f
TOP_CASES   = $(sort $(wildcard dv/tests/cases/top_*))
TOP_RTL     = $(wildcard rtl/*.v rtl/*/*.v) rtl/fsl_defs.vh
TOP_SVA     = $(sort $(wildcard dv/sva/*_chk.sv))
TOP_TB     := dv/tb/tb_top.sv
TOP_KNOWN  := dv/tests/known_failures.txt

# lint of the RTL belongs to the lint target, so the bench build keeps going on warnings
TOP_VFLAGS := $(BENCH_VFLAGS) --assert --x-assign unique --x-initial unique \
              -Wno-fatal -Wno-lint -Wno-style $(BENCH_NO_IMPLICIT) --top-module tb_top

# the bench a case needs, <build>_w<counter width>, from its cfg.txt: "build ue" or "build gnb"
# (ue when absent) and "cycle_w", 32 for the shipped block. A case of a reduced build also
# gives "n_max" and "list_size", and its bench is <build>_w<width>_e<engines>_n<n_max>_l<list size>.
TOP_BENCH_OF = build=$$(sed -n "s/^build //p" $$case/cfg.txt); \
  width=$$(sed -n "s/^cycle_w //p" $$case/cfg.txt); bench=$${build:-ue}_w$$width; \
  n_max=$$(sed -n "s/^n_max //p" $$case/cfg.txt); \
  [ -z "$$n_max" ] || bench=$${bench}_e$$(sed -n "s/^engines //p" $$case/cfg.txt)_n$${n_max}_l$$(sed -n "s/^list_size //p" $$case/cfg.txt)

# every case starts each flop and memory word at a random value of the seed in its cfg.txt.
# TOP_SEED_OF leaves seed empty, and the case fails, when that line is missing, is not a
# decimal number or is 0, which Verilator takes as a request to pick a seed of its own.
TOP_SEED_OF = seed=$$(sed -n "s/^seed //p" $$case/cfg.txt); \
  case "$$seed" in ""|0*|*[!0-9]*) seed=;; esac
TOP_RUN_ARGS = +verilator+rand+reset+2 +verilator+seed+$$seed

.PHONY: test-top top-cases top-random-cases

# one bench per build and counter width; the gnb bench is the gNB file list with TB_GNB
$(TOP_DIR)/%/Vtb_top: rtl/fsl_ue.f rtl/fsl_gnb.f $(TOP_RTL) $(TOP_SVA) $(TOP_TB)
	@mkdir -p $(@D)
	@rm -f $@
	@echo "verilate tb_top $*"
	@set -- $(subst _, ,$*); build=$$1; width=$${2#w}; shift 2; \
	case "$$width" in [0-9]*) ;; *) echo "$*: no counter width"; exit 1;; esac; \
	defines=; [ $$build = ue ] || defines=+define+TB_GNB; \
	[ $$width = 32 ] || defines="$$defines +define+TB_CYCLE_W=$$width"; \
	for field; do case $$field in \
	  e[0-9]*) defines="$$defines -GENGINES=$${field#e}";; \
	  n[0-9]*) defines="$$defines -GDEC_N_MAX=$${field#n}";; \
	  l[0-9]*) defines="$$defines -GLIST_SIZE=$${field#l}";; \
	  *) echo "$*: unknown bench field $$field"; exit 1;; esac; done; \
	$(VERILATOR) $(TOP_VFLAGS) $$defines -Mdir $(@D) -o Vtb_top \
	  -f rtl/fsl_$$build.f $(TOP_SVA) $(TOP_TB) </dev/null >$(@D)/build.log 2>&1 \
	  || { tail -n 40 $(@D)/build.log; exit 1; }
	+@$(call BENCH_COMPILE,$(@D),Vtb_top) </dev/null >>$(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

# the cases with the highest cycle limit first, so that the long runs do not start last
TOP_BY_LENGTH = $$(for case in $(TOP_CASES); do \
  echo "$$(sed -n 's/^timeout //p' $$case/cfg.txt) $$case"; done | sort -k 1,1nr -k 2 | cut -d ' ' -f 2)

# the benches build at the same time, then the cases run JOBS at a time; a case whose bench
# does not build or whose run does not print PASS fails, unless the known-failure list
# names it with its reason
test-top:
	@test -f $(TOP_F) || { echo "FAIL test-top: $(TOP_F) missing"; exit 1; }
	@test -n "$(TOP_CASES)" || { echo "FAIL test-top: no dv/tests/cases/top_* case"; exit 1; }
	@benches=$$(for case in $(TOP_CASES); do $(TOP_BENCH_OF); echo $(TOP_DIR)/$$bench/Vtb_top; done | sort -u); \
	$(call build_parallel,$$benches) || echo "test-top: a bench does not build"
	@$(call run_parallel,$(TOP_BY_LENGTH),case=$$0; $(TOP_BENCH_OF); log=$(TOP_DIR)/$$(basename $$case).log; \
	  rm -f $$log.status $${log%.log}.dat; $(TOP_SEED_OF); test -n "$$seed" || exit 0; \
	  test -x $(TOP_DIR)/$$bench/Vtb_top || exit 0; \
	  timeout 1800 $(TOP_DIR)/$$bench/Vtb_top +case=$$case $(TOP_RUN_ARGS) \
	    $(call cov_file,$${log%.log}.dat) </dev/null >$$log 2>&1; echo $$? >$$log.status)
	@passed=0; failed=0; known=0; \
	for case in $(TOP_CASES); do \
	  $(TOP_BENCH_OF); $(TOP_SEED_OF); name=$$(basename $$case); log=$(TOP_DIR)/$$name.log; \
	  if [ -z "$$seed" ]; then \
	    echo "FAIL $$name: cfg.txt has no nonzero seed line"; failed=$$((failed + 1)); continue; \
	  fi; \
	  if [ ! -f $$log.status ]; then \
	    echo "FAIL $$name: bench $$bench does not build"; failed=$$((failed + 1)); continue; \
	  fi; \
	  status=$$(cat $$log.status); grep -E '^tb_top (ERROR|measure|PASS|FAIL)' $$log | head -n 12; \
	  if [ "$$status" = 0 ] && grep -q '^tb_top PASS' $$log; then passed=$$((passed + 1)); \
	  elif grep -q "^$$name " $(TOP_KNOWN) 2>/dev/null; then \
	    echo "KNOWN FAIL $$name: $$(sed -n "s/^$$name //p" $(TOP_KNOWN))"; known=$$((known + 1)); \
	  else echo "FAIL $$name (exit $$status, log $$log)"; failed=$$((failed + 1)); fi; \
	done; \
	echo "test-top: $$passed passed, $$failed failed, $$known known failures"; [ $$failed -eq 0 ]

# the committed cases, written again from the model
top-cases: top-random-cases
	$(PYTHON) scripts/gen_top_cases.py --out dv/tests/cases

# the seeded random mixed-traffic cases, top_random_<build>_<seed>, written again from the model
top-random-cases:
	$(PYTHON) scripts/gen_top_random.py --out dv/tests/cases

ifneq ($(and $(wildcard rtl/fsl_ue.f),$(wildcard rtl/fsl_top.v)),)
TEST_TARGETS += test-top
endif
