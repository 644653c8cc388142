FORMAL_BUILD := $(BUILD)/formal
FORMAL_SBY   ?= sby

# each run is <sby file>-<task>; prove tasks are unbounded (k-induction or pdr), bmc
# tasks are bounded to the depth they print, cover tasks show that the
# assumptions leave the checked events reachable
FORMAL_RUNS := fsl_path-l2 fsl_path-l4 fsl_path-cover_l2 fsl_path-cover_l4 \
               fsl_lazy-l2 fsl_lazy-l4 fsl_lazy-cover_l2 \
               fsl_dec_seq-prove fsl_dec_seq-prove_all_n fsl_dec_seq-cover \
               fsl_sched-bmc fsl_sched-cover fsl_ring-bmc fsl_ring-cover \
               fsl_ring_enc-bmc fsl_ring_enc-cover fsl_ring_room-prove fsl_ring_room-cover

FORMAL_SOURCES := $(wildcard dv/formal/*.sv dv/formal/*.svh) rtl/fsl_defs.vh \
                  rtl/dec/fsl_path.v rtl/dec/fsl_path_sel.v rtl/dec/fsl_dec_seq.v \
                  rtl/dec/fsl_pe.v rtl/dec/fsl_psum.v rtl/common/fsl_ram_sp.v \
                  rtl/common/fsl_fifo.v rtl/common/fsl_ram_1r1w.v \
                  $(wildcard rtl/job/fsl_sched*.v rtl/job/fsl_regs*.v rtl/job/fsl_dma*.v)

# one line per run: result, name, mode and engine, depth or reach, wall time.
# a run that does not end in PASS, or whose status cannot be read, counts as failed
$(FORMAL_BUILD)/%.result: $(FORMAL_SOURCES) dv/formal/*.sby
	@mkdir -p $(FORMAL_BUILD)
	@command -v $(FORMAL_SBY) >/dev/null || { echo "FAIL formal $*: $(FORMAL_SBY) is not on PATH"; exit 1; }
	@file=$$(echo $* | sed 's/-.*//'); task=$$(echo $* | sed 's/^[^-]*-//'); dir=$(FORMAL_BUILD)/$*; \
	$(FORMAL_SBY) -f -d $$dir dv/formal/$$file.sby $$task > $(FORMAL_BUILD)/$*.log 2>&1; \
	result=$$(awk 'NR == 1 {print $$1}' $$dir/status 2>/dev/null); [ -n "$$result" ] || result=ERROR; \
	mode=$$(awk '$$1 == "mode" {print $$2}' $$dir/config.sby 2>/dev/null); \
	depth=$$(awk '$$1 == "depth" {print $$2}' $$dir/config.sby 2>/dev/null); \
	engine=$$(awk 'found && NF {print; exit} /^\[engines\]/ {found = 1}' $$dir/config.sby 2>/dev/null); \
	seconds=$$(sed -n 's/.*Elapsed clock time.*(\([0-9]*\)).*/\1/p' $$dir/logfile.txt 2>/dev/null | tail -n 1); \
	if [ "$$mode" = cover ]; then \
	  reached=$$(grep -c 'reached cover statement\|reachable at bound' $$dir/logfile.txt); \
	  deepest=$$(sed -n -e 's/.*reached cover statement.* step \([0-9]*\)$$/\1/p' \
	    -e 's/.*reachable at bound k = \([0-9]*\) SATISFIABLE.*/\1/p' $$dir/logfile.txt | sort -n | tail -n 1); \
	  detail="cover, $$engine: $$reached covers reached, deepest at step $${deepest:-none} (bound $$depth)"; \
	elif [ "$$mode" = prove ]; then \
	  step=$$(sed -n 's/.*Trying induction in step \([0-9]*\).*/\1/p' $$dir/logfile.txt | tail -n 1); \
	  bound="not proved"; [ "$$result" = PASS ] && bound=unbounded; \
	  detail="k-induction, $$engine: $$bound, base case to depth $$depth, induction from step $${step:-none}"; \
	  case "$$engine" in *pdr*) detail="pdr, $$engine: $$bound";; esac; \
	else \
	  detail="$$mode, $$engine: bounded to depth $$depth"; \
	fi; \
	echo "$$result $* ($$detail) $${seconds:-?} s" > $@; \
	grep 'failed assertion\|unreached cover\|ERROR' $(FORMAL_BUILD)/$*.log | sed 's/^/    /' >> $@ || true; \
	cat $@

.PHONY: formal
formal:
	@rm -f $(foreach r,$(FORMAL_RUNS),$(FORMAL_BUILD)/$(r).result)
	@$(MAKE) --no-print-directory -k $(foreach r,$(FORMAL_RUNS),$(FORMAL_BUILD)/$(r).result) || true
	@echo "== formal summary"; passed=0; failed=0; \
	for run in $(FORMAL_RUNS); do \
	  line=$$(head -n 1 $(FORMAL_BUILD)/$$run.result 2>/dev/null); \
	  [ -n "$$line" ] || line="ERROR $$run (no result)"; echo "$$line"; \
	  case "$$line" in PASS*) passed=$$((passed + 1));; *) failed=$$((failed + 1));; esac; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ] && [ $$passed -gt 0 ]
