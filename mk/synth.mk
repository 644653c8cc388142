STA          ?= sta
SYNTH_BUILD  := $(BUILD)/synth
SYNTH_REPORT := $(SYNTH_BUILD)/report.txt
SYNTH_RTL     = $(wildcard rtl/*.f rtl/*.v rtl/*/*.v) rtl/fsl_defs.vh

# slow corner, regular threshold voltage, and the fakeram macros behind the RAM wrappers
ASAP7_LIB_DIR     = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_CELL_LIBS   = $(addprefix $(ASAP7_LIB_DIR)/, \
                    asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                    asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                    asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                    asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                    asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYNTH_MACRO_LIBS  = $(sort $(wildcard $(ASAP7_LIB_DIR)/fakeram*.lib $(ASAP7_LIB_DIR)/fakeregfile*.lib))

# one run per unit build: file list, top module, parameters
SYNTH_RUN_construct_n512  := fsl_construct fsl_construct DEC_N_MAX=512
SYNTH_RUN_construct_n1024 := fsl_construct fsl_construct DEC_N_MAX=1024
SYNTH_RUN_path_l8         := fsl_dec fsl_path LIST_SIZE=8
SYNTH_RUN_crc_l8_down     := fsl_dec fsl_crc LIST_SIZE=8 DEC_UPLINK=0
SYNTH_RUN_crc_l8_up       := fsl_dec fsl_crc LIST_SIZE=8 DEC_UPLINK=1
SYNTH_RUN_dec_n512_l8     := fsl_dec fsl_dec DEC_N_MAX=512 LIST_SIZE=8 DEC_UPLINK=0
SYNTH_RUN_dec_n1024_l8_up := fsl_dec fsl_dec DEC_N_MAX=1024 LIST_SIZE=8 DEC_UPLINK=1
SYNTH_RUN_regs            := fsl_ue fsl_regs ENGINES=2 DEC_N_MAX=512
SYNTH_RUN_dma             := fsl_ue fsl_dma ENCODER=0
SYNTH_RUN_llr_buf         := fsl_ue fsl_llr_buf
SYNTH_RUN_sched           := fsl_ue fsl_sched ENGINES=2 DEC_N_MAX=512
SYNTH_RUN_ratercv_n512    := fsl_ue fsl_ratercv ENGINES=2 DEC_N_MAX=512
SYNTH_RUN_ratercv_n1024   := fsl_ue fsl_ratercv ENGINES=1 DEC_N_MAX=1024 DEC_UPLINK=1
SYNTH_RUN_enc_front       := fsl_enc_front fsl_enc_front

SYNTH_UNIT_construct := construct_n512 construct_n1024
SYNTH_UNIT_path      := path_l8
SYNTH_UNIT_crc       := crc_l8_down crc_l8_up
SYNTH_UNIT_dec       := dec_n512_l8 dec_n1024_l8_up
SYNTH_UNIT_job       := regs dma llr_buf sched ratercv_n512 ratercv_n1024
SYNTH_UNIT_enc       := enc_front

# the whole block: one run per "// top:" line of each build's file list
SYNTH_TOP_LINES := $(shell for build in ue gnb; do \
  sed -n 's|^// top: *||p' rtl/fsl_$$build.f 2>/dev/null | \
  awk -v build=$$build '{ printf "top_%s%d:fsl_%s:%s\n", build, NR, build, $$0 }' | tr ' ' ':'; done)
$(foreach line,$(SYNTH_TOP_LINES),$(eval \
  SYNTH_RUN_$(firstword $(subst :, ,$(line))) := $(wordlist 2,99,$(subst :, ,$(line)))))
SYNTH_UNIT_top := $(foreach line,$(SYNTH_TOP_LINES),$(firstword $(subst :, ,$(line))))

SYNTH_UNITS := construct path crc job enc dec top
SYNTH_EMPTY :=
SYNTH_SPACE := $(SYNTH_EMPTY) $(SYNTH_EMPTY)
SYNTH_COMMA := ,
SYNTH_TABLE  = $(foreach unit,$(SYNTH_UNITS),$(unit)=$(subst $(SYNTH_SPACE),$(SYNTH_COMMA),$(strip $(SYNTH_UNIT_$(unit)))))

.PHONY: synth synth-report $(addprefix synth-,$(SYNTH_UNITS))

# netlists stay for the flow and for inspection
.PRECIOUS: $(SYNTH_BUILD)/%/netlist.v

# yosys maps the unit, then sta times the netlist against syn/fsl.sdc
$(SYNTH_BUILD)/%/netlist.v: $(SYNTH_RTL) syn/synth.tcl syn/fsl.sdc
	@test -n "$(FLOW_HOME)" || { echo "FAIL synth $*: FLOW_HOME is not set"; exit 1; }
	@test -n "$(SYNTH_RUN_$*)" || { echo "FAIL synth $*: no such run"; exit 1; }
	@rm -rf $(@D) && mkdir -p $(@D)
	@set -- $(SYNTH_RUN_$*); list=rtl/$$1.f; top=$$2; shift 2; \
	echo "synth $*: $$top $$* from $$list"; \
	export SYNTH_FILELIST=$$list SYNTH_TOP=$$top SYNTH_PARAMS="$$*" SYNTH_DIR=$(@D) \
	  SYNTH_CELL_LIBS="$(SYNTH_CELL_LIBS)" SYNTH_MACRO_LIBS="$(SYNTH_MACRO_LIBS)"; \
	$(YOSYS) -q -l $(@D)/synth.log -c syn/synth.tcl </dev/null >$(@D)/yosys.out 2>&1 \
	  || { tail -n 20 $(@D)/synth.log; rm -f $@; echo "FAIL synth $*: yosys"; exit 1; }

$(SYNTH_BUILD)/%/summary.txt: $(SYNTH_BUILD)/%/netlist.v syn/sta.tcl syn/fsl.sdc
	@set -- $(SYNTH_RUN_$*); rm -f $@; \
	SYNTH_TOP=$$2 SYNTH_DIR=$(@D) SYNTH_CELL_LIBS="$(SYNTH_CELL_LIBS)" \
	  SYNTH_MACRO_LIBS="$(SYNTH_MACRO_LIBS)" $(STA) -no_init -exit syn/sta.tcl </dev/null >$(@D)/sta.log 2>&1; \
	grep -q '^worst_depth = ' $@ 2>/dev/null \
	  || { grep -v 'Warning' $(@D)/sta.log | tail -n 20; rm -f $@; echo "FAIL synth $*: sta"; exit 1; }; \
	sed -n 's/^Found and reported \([0-9]*\) problems.*/check_problems = \1/p' $(@D)/check.txt >>$@; \
	grep -q '^check_problems = ' $@ || { rm -f $@; echo "FAIL synth $*: no check report"; exit 1; }

# a unit fails when a run does not build, misses the clock or has a check problem
$(addprefix synth-,$(SYNTH_UNITS)): synth-%:
	@test -n "$(SYNTH_UNIT_$*)" || { echo "FAIL synth-$*: no run (for top: no '// top:' line)"; exit 1; }
	@$(MAKE) --no-print-directory $(foreach run,$(SYNTH_UNIT_$*),$(SYNTH_BUILD)/$(run)/summary.txt)
	@failed=; for run in $(SYNTH_UNIT_$*); do \
	  file=$(SYNTH_BUILD)/$$run/summary.txt; \
	  slack=$$(sed -n 's/^setup_slack_ps = //p' $$file); \
	  problems=$$(sed -n 's/^check_problems = //p' $$file); \
	  echo "synth $$run: worst setup slack $$slack ps, $$problems problems before mapping"; \
	  if awk -v slack="$$slack" -v problems="$$problems" \
	    'BEGIN { exit !(slack == "" || problems == "" || slack + 0 < 0 || problems + 0 > 0) }'; then \
	    failed=1; \
	  fi; \
	done; test -z "$$failed" || { echo "FAIL synth-$*: negative setup slack or a check problem"; exit 1; }

# every unit, then one table of all runs
synth:
	@$(MAKE) --no-print-directory -k $(addprefix synth-,$(SYNTH_UNITS)); status=$$?; \
	$(MAKE) --no-print-directory synth-report; exit $$status

# the table alone, from the summaries already built; a run without one is listed as failed
synth-report:
	@mkdir -p $(SYNTH_BUILD); \
	{ echo "ASAP7 RVT slow corner, clock 2083 ps, syn/fsl.sdc, no parasitics (before placement)"; \
	  echo "worst slack in ps; depth = cells on the worst setup path"; echo; \
	  for entry in $(SYNTH_TABLE); do \
	    unit=$${entry%%=*}; runs=$$(echo $${entry#*=} | tr , ' '); \
	    test -n "$$runs" || echo "synth-$$unit: no run (for top: no '// top:' line yet)"; \
	    for run in $$runs; do \
	      file=$(SYNTH_BUILD)/$$run/summary.txt; \
	      if [ -f $$file ]; then \
	        awk -v run=$$run -v target=synth-$$unit -F ' = ' '{ v[$$1] = $$2 } END { \
	          printf "%-18s %-15s cells %7d  flops %6d  macros %3d  setup slack %7.1f  hold slack %6.1f  check problems %d\n", \
	            run, target, v["cells"], v["flops"], v["macros"], v["setup_slack_ps"], v["hold_slack_ps"], \
	            v["check_problems"]; \
	          printf "  worst path (slack %.1f, depth %d): %s -> %s\n", v["setup_slack_ps"], \
	            v["worst_depth"], v["worst_start"], v["worst_end"]; \
	          if ("reg_slack_ps" in v) printf "  worst flop to flop (slack %.1f, depth %d): %s -> %s\n", \
	            v["reg_slack_ps"], v["reg_depth"], v["reg_start"], v["reg_end"] }' $$file; \
	      elif [ -d $(SYNTH_BUILD)/$$run ]; then \
	        echo "$$run  synth-$$unit  no summary: failed or still running, see $(SYNTH_BUILD)/$$run"; \
	      else echo "$$run  synth-$$unit  not run"; fi; \
	    done; \
	  done; \
	} >$(SYNTH_REPORT); cat $(SYNTH_REPORT)

