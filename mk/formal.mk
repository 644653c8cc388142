FORMAL_BUILD := $(BUILD)/formal
FORMAL_SBY   ?= sby

# Each run is <sby file>-<task>, or <sby file>-<task>.d<N> for a bmc task cut to
# depth N. Prove tasks are unbounded (k-induction or pdr), bmc tasks are bounded
# to the depth they print, and cover tasks show that the assumptions leave the
# checked events reachable. make ci runs FORMAL_CI_RUNS, which fit its budget,
# and make formal adds the deeper bounded runs.
FORMAL_CI_RUNS := fsl_path-l2 fsl_path-l4 fsl_path-cover_l2 fsl_path-cover_l4 \
                  fsl_lazy-l2 fsl_lazy-l4 fsl_lazy-cover_l2 \
                  fsl_dec_seq-prove fsl_dec_seq-prove_all_n fsl_dec_seq-cover \
                  fsl_ring_room-prove fsl_ring_room-cover \
                  fsl_ring-bmc fsl_ring-cover_fetch fsl_ring_enc-bmc fsl_ring_enc-cover_fetch \
                  fsl_ring_cpl-bmc fsl_ring_cpl-cover fsl_ring_cpl-prove \
                  fsl_ring_cpl-prove_enc fsl_ring_cpl-cover_enc \
                  fsl_ring_cpl-prove_enc_rule fsl_ring_cpl-cover_enc_rule \
                  fsl_sched-bmc.d12 fsl_sched_issue-prove fsl_sched_issue-cover \
                  fsl_sched_decide-prove fsl_sched_decide-cover
FORMAL_DEEP_RUNS := fsl_sched_decide-prove_short fsl_sched_decide-cover_full \
                    fsl_sched-prove fsl_sched-cover fsl_sched-cover_two fsl_sched-bmc \
                    fsl_sched-contract fsl_sched-contract_cover \
                    fsl_sched_issue-prove_four fsl_sched_issue-bmc \
                    fsl_ring-prove fsl_ring-cover fsl_ring_enc-prove fsl_ring_enc-cover \
                    fsl_ring_cpl-bmc_enc_rule
FORMAL_RUNS := $(FORMAL_CI_RUNS) $(FORMAL_DEEP_RUNS)

# the runs that take longest start first, and the summary keeps the order above
FORMAL_LONG  := fsl_sched_decide-prove_short fsl_sched_issue-prove_four fsl_sched_decide-cover_full \
                fsl_sched_decide-prove fsl_sched_issue-cover fsl_ring_cpl-cover_enc_rule \
                fsl_ring_cpl-prove_enc_rule fsl_lazy-l4 fsl_sched-bmc.d12 fsl_lazy-cover_l2 \
                fsl_ring_cpl-prove_enc fsl_path-l4
formal_goals  = $(addprefix $(FORMAL_BUILD)/,$(addsuffix .result,$(foreach run,$(FORMAL_LONG),\
                $(filter $(run),$(1))) $(filter-out $(FORMAL_LONG),$(1))))

FORMAL_SOURCES := $(wildcard dv/formal/*.sv dv/formal/*.svh) rtl/fsl_defs.vh \
                  rtl/dec/fsl_path.v rtl/dec/fsl_path_sel.v rtl/dec/fsl_dec_seq.v \
                  rtl/dec/fsl_pe_path.v rtl/dec/fsl_pe_node.v rtl/dec/fsl_pe_cross.v rtl/dec/fsl_pe.v rtl/dec/fsl_psum.v rtl/common/fsl_ram_sp.v \
                  rtl/common/fsl_fifo.v rtl/common/fsl_ram_1r1w.v \
                  $(wildcard rtl/job/fsl_sched*.v rtl/job/fsl_regs*.v rtl/job/fsl_dma*.v)

# One line per run: result, name, mode and engine, depth or reach, wall and CPU
# seconds (user plus system of sby and every solver it started). A run that does
# not end in PASS, or whose status cannot be read, counts as failed.
$(FORMAL_BUILD)/%.result: $(FORMAL_SOURCES) dv/formal/*.sby
	@mkdir -p $(FORMAL_BUILD)
	@rm -f $@
	@command -v $(FORMAL_SBY) >/dev/null || { echo "FAIL $*: $(FORMAL_SBY) is not on PATH" | tee $@; exit 1; }
	@file=$$(echo $* | sed 's/-.*//'); task=$$(echo $* | sed 's/^[^-]*-//; s/\.d[0-9]*$$//'); \
	dir=$(FORMAL_BUILD)/$*; sby=dv/formal/$$file.sby; rm -rf $$dir; \
	case $* in *.d[0-9]*) sby=$(FORMAL_BUILD)/$*.sby; \
	  sed "s/^\(.*depth\) [0-9]*$$/\1 $$(echo $* | sed 's/.*\.d//')/" dv/formal/$$file.sby > $$sby;; esac; \
	/usr/bin/time -f '%e %U %S' -o $(FORMAL_BUILD)/$*.time \
	  $(FORMAL_SBY) -f -d $$dir $$sby $$task > $(FORMAL_BUILD)/$*.log 2>&1; \
	result=$$(awk 'NR == 1 {print $$1}' $$dir/status 2>/dev/null); [ -n "$$result" ] || result=ERROR; \
	mode=$$(awk '$$1 == "mode" {print $$2}' $$dir/config.sby 2>/dev/null); \
	depth=$$(awk '$$1 == "depth" {print $$2}' $$dir/config.sby 2>/dev/null); \
	engine=$$(awk 'found && /^\[/ {exit} found && NF {printf "%s%s", sep, $$0; sep = " + "} /^\[engines\]/ {found = 1}' $$dir/config.sby 2>/dev/null); \
	times=$$(awk 'NF == 3 {printf "%d s wall, %d s CPU", $$1, $$2 + $$3}' $(FORMAL_BUILD)/$*.time 2>/dev/null); \
	if [ "$$mode" = cover ]; then \
	  reached=$$(grep 'reached cover statement\|reachable at bound' $$dir/logfile.txt | grep -vc unreached); \
	  deepest=$$(sed -n -e 's/.*reached cover statement.* step \([0-9]*\)$$/\1/p' \
	    -e 's/.*reachable at bound k = \([0-9]*\) SATISFIABLE.*/\1/p' $$dir/logfile.txt | sort -n | tail -n 1); \
	  detail="cover, $$engine: $$reached covers reached, deepest at step $${deepest:-none} (bound $$depth)"; \
	elif [ "$$mode" = prove ]; then \
	  step=$$(sed -n 's/.*Trying induction in step \([0-9]*\).*/\1/p' $$dir/logfile.txt | tail -n 1); \
	  bound="not proved"; [ "$$result" = PASS ] && bound=unbounded; \
	  detail="k-induction, $$engine: $$bound, base case to depth $$depth, induction from step $${step:-none}"; \
	  case "$$engine" in abc\ pdr) detail="pdr, $$engine: $$bound";; \
	    *pdr*) detail="k-induction and pdr side by side, $$engine: $$bound, induction from step $${step:-none}";; esac; \
	elif [ -n "$$mode" ]; then \
	  detail="$$mode, $$engine: bounded to depth $$depth, steps 0 to $$(( depth - 1 ))"; \
	else \
	  detail="no configuration"; \
	fi; \
	echo "$$result $* ($$detail) $${times:-time unknown}" > $@; \
	grep 'failed assertion\|unreached cover\|ERROR' $(FORMAL_BUILD)/$*.log | sed 's/^/    /' >> $@ || true; \
	cat $@

# $(call formal_summary,RUNS): every run's line, then a count; fails unless all passed
formal_summary = echo "== formal summary"; passed=0; failed=0; \
	for run in $(1); do \
	  line=$$(head -n 1 $(FORMAL_BUILD)/$$run.result 2>/dev/null); \
	  [ -n "$$line" ] || line="ERROR $$run (no result)"; echo "$$line"; \
	  case "$$line" in PASS*) passed=$$((passed + 1));; *) failed=$$((failed + 1));; esac; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ] && [ $$passed -gt 0 ]

.PHONY: formal formal-ci
formal-ci:
	@rm -f $(foreach r,$(FORMAL_CI_RUNS),$(FORMAL_BUILD)/$(r).result)
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(call formal_goals,$(FORMAL_CI_RUNS)) || true
	@$(call formal_summary,$(FORMAL_CI_RUNS))

formal:
	@rm -f $(foreach r,$(FORMAL_RUNS),$(FORMAL_BUILD)/$(r).result)
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(call formal_goals,$(FORMAL_RUNS)) || true
	@$(call formal_summary,$(FORMAL_RUNS))
