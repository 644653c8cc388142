STA          ?= sta
SYNTH_BUILD  := $(BUILD)/synth
SYNTH_REPORT := $(SYNTH_BUILD)/report.txt
SYNTH_RTL     = $(wildcard rtl/*.f rtl/*.v rtl/*/*.v rtl/*.vh)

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
SYNTH_RUN_construct_n512  := fsl_construct fsl_construct DEC_N_MAX=512 SCH_DEPTH=384
SYNTH_RUN_construct_n1024 := fsl_construct fsl_construct DEC_N_MAX=1024 SCH_DEPTH=384
SYNTH_RUN_path_l8         := fsl_dec fsl_path LIST_SIZE=8
SYNTH_RUN_crc_l8_down     := fsl_dec fsl_crc LIST_SIZE=8 DEC_UPLINK=0
SYNTH_RUN_crc_l8_up       := fsl_dec fsl_crc LIST_SIZE=8 DEC_UPLINK=1
SYNTH_RUN_pe_n512_l8      := fsl_dec fsl_pe LIST_SIZE=8 DEC_N_MAX=512 SRAM_AW=3
SYNTH_RUN_pe_path_n256    := fsl_dec fsl_pe_path DEC_N_MAX=256 SRAM_AW=1
SYNTH_RUN_pe_path_n1024   := fsl_dec fsl_pe_path DEC_N_MAX=1024 SRAM_AW=4
SYNTH_RUN_pe_node         := fsl_dec fsl_pe_node
SYNTH_RUN_pe_cross_n32_l2 := fsl_dec fsl_pe_cross LIST_SIZE=2 DEC_N_MAX=32
SYNTH_RUN_pe_cross_n512_l4 := fsl_dec fsl_pe_cross LIST_SIZE=4 DEC_N_MAX=512
SYNTH_RUN_pe_cross_n512_l8 := fsl_dec fsl_pe_cross LIST_SIZE=8 DEC_N_MAX=512
SYNTH_RUN_dec_n512_l8     := fsl_dec fsl_dec DEC_N_MAX=512 LIST_SIZE=8 DEC_UPLINK=0 SCH_DEPTH=384
SYNTH_RUN_dec_n1024_l8_up := fsl_dec fsl_dec DEC_N_MAX=1024 LIST_SIZE=8 DEC_UPLINK=1 SCH_DEPTH=384
SYNTH_RUN_dec_seq_n512_l8 := fsl_dec fsl_dec_seq SCH_AW=9 SRAM_AW=3 BANKS=8 LM_AW=6 CH_WORD_AW=2
SYNTH_RUN_dec_chbuf_n256  := fsl_dec fsl_dec_chbuf DEC_N_MAX=256 CH_AW=4 WORD_AW=1
SYNTH_RUN_regs            := fsl_ue fsl_regs ENGINES=2 DEC_N_MAX=512
SYNTH_RUN_dma             := fsl_ue fsl_dma ENCODER=1
SYNTH_RUN_llr_buf         := fsl_ue fsl_llr_buf
SYNTH_RUN_sched           := fsl_ue fsl_sched ENGINES=2 DEC_N_MAX=512 ENGINE_W=1 CYCLE_W=32
SYNTH_RUN_sched_gnb       := fsl_gnb fsl_sched ENGINES=1 DEC_N_MAX=1024 DEC_UPLINK=1 ENGINE_W=1 CYCLE_W=32
SYNTH_RUN_sched_record_d8 := fsl_ue fsl_sched_record ENGINES=2 ENC_SOURCES=3 DEPTH=8
SYNTH_RUN_sched_timer     := fsl_ue fsl_sched_timer CYCLE_W=32 N_STROBE=4 C_SCH=32
SYNTH_RUN_sched_engine    := fsl_ue fsl_sched_engine CYCLE_W=32
SYNTH_RUN_ratercv_n512    := fsl_ue fsl_ratercv ENGINES=2 DEC_N_MAX=512 ENGINE_W=1 CH_AW=5
SYNTH_RUN_ratercv_n1024   := fsl_ue fsl_ratercv ENGINES=1 DEC_N_MAX=1024 DEC_UPLINK=1 ENGINE_W=1 CH_AW=6
SYNTH_RUN_enc_front       := fsl_enc_front fsl_enc_front
SYNTH_RUN_enc_cache_store := fsl_enc_front fsl_enc_cache_store SLOTS=8 SLOT_W=3 USERS_W=2
SYNTH_RUN_enc_back        := fsl_enc fsl_enc_back
SYNTH_RUN_enc_back_fill   := fsl_enc fsl_enc_back_fill
SYNTH_RUN_enc_back_select := fsl_enc fsl_enc_back_select
SYNTH_RUN_enc_back_uci    := fsl_enc fsl_enc_back_uci
SYNTH_RUN_enc_back_uci_read := fsl_enc fsl_enc_back_uci_read
SYNTH_RUN_enc_back_stream := fsl_enc fsl_enc_back_stream
SYNTH_RUN_enc             := fsl_enc fsl_enc

SYNTH_UNIT_construct := construct_n512 construct_n1024
SYNTH_UNIT_path      := path_l8
SYNTH_UNIT_crc       := crc_l8_down crc_l8_up
SYNTH_UNIT_pe        := pe_n512_l8 pe_path_n256 pe_path_n1024 pe_node pe_cross_n32_l2 pe_cross_n512_l4 \
                        pe_cross_n512_l8
SYNTH_UNIT_dec       := dec_n512_l8 dec_n1024_l8_up dec_seq_n512_l8 dec_chbuf_n256
SYNTH_UNIT_job       := regs dma llr_buf sched sched_gnb ratercv_n512 ratercv_n1024 \
                        sched_timer sched_engine sched_record_d8
SYNTH_UNIT_enc       := enc_front enc_cache_store enc_back enc_back_fill enc_back_select enc_back_uci \
                        enc_back_uci_read enc_back_stream enc

# the whole block: one run per "// top:" line of each build's file list
SYNTH_TOP_LINES := $(shell for build in ue gnb; do \
  sed -n 's|^// top: *||p' rtl/fsl_$$build.f 2>/dev/null | \
  awk -v build=$$build '{ printf "top_%s%d:fsl_%s:%s\n", build, NR, build, $$0 }' | tr ' ' ':'; done)
$(foreach line,$(SYNTH_TOP_LINES),$(eval \
  SYNTH_RUN_$(firstword $(subst :, ,$(line))) := $(wordlist 2,99,$(subst :, ,$(line)))))
SYNTH_UNIT_top := $(foreach line,$(SYNTH_TOP_LINES),$(firstword $(subst :, ,$(line))))

# Each top is built bottom-up: the engine (mapped with its hierarchy kept), the scheduler,
# rate recovery and the construction units come as parts from their own runs, one run per
# parameter set of a module (the UE encoder builds its fsl_construct for N = 1024, the
# engines theirs for 512). In yosys they are black boxes, and each instance binds to the
# run whose parameters it has. sta links and times the whole block.
SYNTH_HIER_RUNS   := dec_n512_l8 dec_n1024_l8_up
SYNTH_PART_ue     := fsl_dec:dec_n512_l8 fsl_sched:sched fsl_ratercv:ratercv_n512 \
                     fsl_construct:construct_n512 fsl_construct:construct_n1024
SYNTH_PART_gnb    := fsl_dec:dec_n1024_l8_up fsl_sched:sched_gnb fsl_ratercv:ratercv_n1024 \
                     fsl_construct:construct_n1024
$(foreach line,$(SYNTH_TOP_LINES),$(eval \
  SYNTH_PARTS_$(firstword $(subst :, ,$(line))) := $(SYNTH_PART_$(patsubst fsl_%,%,$(word 2,$(subst :, ,$(line)))))))
$(foreach run,$(SYNTH_UNIT_top),$(eval \
  $(SYNTH_BUILD)/$(run)/netlist.v: $(foreach part,$(SYNTH_PARTS_$(run)),$(SYNTH_BUILD)/$(lastword $(subst :, ,$(part)))/netlist.v)))

SYNTH_UNITS := construct path crc pe job enc dec top
SYNTH_EMPTY :=
SYNTH_SPACE := $(SYNTH_EMPTY) $(SYNTH_EMPTY)
SYNTH_COMMA := ,
SYNTH_TABLE  = $(foreach unit,$(SYNTH_UNITS),$(unit)=$(subst $(SYNTH_SPACE),$(SYNTH_COMMA),$(strip $(SYNTH_UNIT_$(unit)))))

.PHONY: synth synth-report $(addprefix synth-,$(SYNTH_UNITS))

# netlists stay for the flow and for inspection
.PRECIOUS: $(SYNTH_BUILD)/%/netlist.v

# yosys maps the unit, then sta times the netlist against syn/fsl.sdc; each step's wall
# time in seconds goes into the summary
synth_parts = $(foreach part,$(SYNTH_PARTS_$1),$(firstword $(subst :, ,$(part))) \
  $(SYNTH_BUILD)/$(lastword $(subst :, ,$(part))) {$(wordlist 3,99,$(SYNTH_RUN_$(lastword $(subst :, ,$(part)))))})

$(SYNTH_BUILD)/%/netlist.v: $(SYNTH_RTL) syn/synth.tcl syn/fsl.sdc
	@test -n "$(FLOW_HOME)" || { echo "FAIL synth $*: FLOW_HOME is not set"; exit 1; }
	@test -n "$(SYNTH_RUN_$*)" || { echo "FAIL synth $*: no such run"; exit 1; }
	@rm -rf $(@D) && mkdir -p $(@D)
	@set -- $(SYNTH_RUN_$*); list=rtl/$$1.f; top=$$2; shift 2; \
	echo "synth $*: $$top $$* from $$list"; \
	export SYNTH_FILELIST=$$list SYNTH_TOP=$$top SYNTH_PARAMS="$$*" SYNTH_DIR=$(@D) \
	  SYNTH_HIER=$(if $(filter $*,$(SYNTH_HIER_RUNS)),1,0) SYNTH_PARTS="$(call synth_parts,$*)" \
	  SYNTH_CELL_LIBS="$(SYNTH_CELL_LIBS)" SYNTH_MACRO_LIBS="$(SYNTH_MACRO_LIBS)"; \
	begin=$$(date +%s); \
	$(YOSYS) -q -l $(@D)/synth.log -c syn/synth.tcl </dev/null >$(@D)/yosys.out 2>&1 \
	  || { tail -n 20 $(@D)/synth.log; rm -f $@; echo "FAIL synth $*: yosys"; exit 1; }; \
	echo "yosys_seconds = $$(($$(date +%s) - begin))" >$(@D)/wall.txt

$(SYNTH_BUILD)/%/summary.txt: $(SYNTH_BUILD)/%/netlist.v syn/sta.tcl syn/fsl.sdc
	@set -- $(SYNTH_RUN_$*); rm -f $@; begin=$$(date +%s); \
	SYNTH_TOP=$$2 SYNTH_DIR=$(@D) SYNTH_CELL_LIBS="$(SYNTH_CELL_LIBS)" \
	  SYNTH_MACRO_LIBS="$(SYNTH_MACRO_LIBS)" $(STA) -no_init -exit syn/sta.tcl </dev/null >$(@D)/sta.log 2>&1; \
	grep -q '^worst_depth = ' $@ 2>/dev/null \
	  || { grep -v 'Warning' $(@D)/sta.log | tail -n 20; rm -f $@; echo "FAIL synth $*: sta"; exit 1; }; \
	sed -n 's/^Found and reported \([0-9]*\) problems.*/check_problems = \1/p' $(@D)/check.txt >>$@; \
	grep -q '^check_problems = ' $@ || { rm -f $@; echo "FAIL synth $*: no check report"; exit 1; }; \
	test "$$(grep -c ' -> ' $(@D)/paths.txt)" -ge 1 || { rm -f $@; echo "FAIL synth $*: no path list"; exit 1; }; \
	cat $(@D)/wall.txt >>$@; echo "sta_seconds = $$(($$(date +%s) - begin))" >>$@

# cells allowed between an input port of the block and its first flop
SYNTH_INPUT_DEPTH_MAX := 4

# a unit fails when a run does not build, misses the clock or has a check problem, and a top
# also when an input port reaches a flop or an output through more than SYNTH_INPUT_DEPTH_MAX cells
$(addprefix synth-,$(SYNTH_UNITS)): synth-%:
	@test -n "$(SYNTH_UNIT_$*)" || { echo "FAIL synth-$*: no run (for top: no '// top:' line)"; exit 1; }
	@$(MAKE) --no-print-directory $(foreach run,$(SYNTH_UNIT_$*),$(SYNTH_BUILD)/$(run)/summary.txt)
	@failed=; for run in $(SYNTH_UNIT_$*); do \
	  file=$(SYNTH_BUILD)/$$run/summary.txt; \
	  slack=$$(sed -n 's/^setup_slack_ps = //p' $$file); \
	  problems=$$(sed -n 's/^check_problems = //p' $$file); \
	  depth=$$(sed -n 's/^input_depth = //p' $$file); \
	  echo "synth $$run: worst setup slack $$slack ps, $$problems problems before mapping, input depth $$depth"; \
	  if awk -v slack="$$slack" -v problems="$$problems" \
	    'BEGIN { exit !(slack == "" || problems == "" || slack + 0 < 0 || problems + 0 > 0) }'; then \
	    failed=1; \
	  fi; \
	  if [ $* = top ] && awk -v depth="$$depth" -v limit=$(SYNTH_INPUT_DEPTH_MAX) \
	    'BEGIN { exit !(depth == "" || depth + 0 > limit) }'; then \
	    echo "FAIL synth $$run: an input port reaches its endpoint through $$depth cells (limit $(SYNTH_INPUT_DEPTH_MAX))"; \
	    failed=1; \
	  fi; \
	done; test -z "$$failed" || { echo "FAIL synth-$*: negative setup slack, a check problem or a deep input"; exit 1; }

# every unit, then one table of all runs
synth:
	@$(MAKE) --no-print-directory -k $(addprefix synth-,$(SYNTH_UNITS)); status=$$?; \
	$(MAKE) --no-print-directory synth-report; exit $$status

# the table alone, from the summaries already built; a run without one is listed as failed
synth-report:
	@mkdir -p $(SYNTH_BUILD); \
	{ echo "ASAP7 RVT slow corner, clock 2083 ps, syn/fsl.sdc, no parasitics (before placement)"; \
	  echo "worst slack in ps; depth = cells on the worst setup path"; \
	  echo "dec runs keep the hierarchy; each top links the netlists of its parts (see SYNTH_PART_*)"; echo; \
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
	            v["reg_slack_ps"], v["reg_depth"], v["reg_start"], v["reg_end"]; \
	          printf "  deepest input: %s, %d cells\n", v["input_start"], v["input_depth"]; \
          printf "  wall time: yosys %s s, sta %s s\n", v["yosys_seconds"], v["sta_seconds"] }' $$file; \
	        if [ $$unit = top ] || [ $$unit = dec ]; then \
	          echo "  ten worst endpoints (slack, start -> end):"; sed 's/^/    /' $(SYNTH_BUILD)/$$run/paths.txt; \
	        fi; \
	      elif [ -d $(SYNTH_BUILD)/$$run ]; then \
	        echo "$$run  synth-$$unit  no summary: failed or still running, see $(SYNTH_BUILD)/$$run"; \
	      else echo "$$run  synth-$$unit  not run"; fi; \
	    done; \
	  done; \
	} >$(SYNTH_REPORT); cat $(SYNTH_REPORT)

