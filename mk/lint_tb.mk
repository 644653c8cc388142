# Lint of every testbench and bound checker, on the file set and parameters of each bench
# build. Verilator's lint warnings are errors here. Its style warnings are off, because
# bench code initializes variables where they are declared, uses blocking assignments in
# clocked processes, keeps several checkers in one file and reads only some fields of the
# buses it watches. The RTL's own style is checked by the lint-<build> targets.
LINT_TB_FLAGS = --lint-only --quiet --timing --assert --timescale 1ns/1ps -Wall -Wno-style \
                rtl/lint_waivers.vlt dv/lint_waivers.vlt

LINT_TB := lint-tb-common lint-tb-construct lint-tb-dec lint-tb-enc lint-tb-enc-front lint-tb-path \
           lint-tb-ratercv lint-tb-top

.PHONY: $(LINT_TB)

# $(call lint_tb,NAME,ARGUMENTS): one verilator run, reported as NAME
lint_tb = if $(VERILATOR) $(LINT_TB_FLAGS) $(2) </dev/null; then echo "PASS lint $(1)"; \
          else echo "FAIL lint $(1)"; exit 1; fi

lint-tb-common:
	@$(call lint_tb,tb_common,--top-module tb_common -f rtl/fsl_common.f dv/sva/fsl_fifo_chk.sv \
	  dv/sva/fsl_ram_chk.sv dv/tb/tb_common.sv)

lint-tb-construct:
	@for n in 1024 512; do \
	  $(call lint_tb,tb_construct DEC_N_MAX=$$n,--top-module tb_construct -GDEC_N_MAX=$$n \
	    -f $(CONSTRUCT_F) $(CONSTRUCT_TB)); \
	done

# every engine build that the committed cases need
lint-tb-dec:
	@builds=$$($(DEC_RUN) --binaries $(DEC_CASES) | xargs -n 1 dirname | xargs -n 1 basename) \
	  && test -n "$$builds" || { echo "FAIL lint tb_dec: no engine build"; exit 1; }; \
	for build in $$builds; do \
	  n=$$(echo $$build | cut -d _ -f 1 | tr -d v); l=$$(echo $$build | cut -d _ -f 2 | tr -d l); \
	  u=$$(echo $$build | cut -d _ -f 3 | tr -d u); \
	  $(call lint_tb,tb_dec $$build,--top-module tb_dec -GDEC_N_MAX=$$n -GLIST_SIZE=$$l \
	    -GDEC_UPLINK=$$u -Irtl -y rtl/dec -y rtl/common dv/tb/tb_dec.sv $(DEC_SVA)); \
	done

lint-tb-enc:
	@$(call lint_tb,tb_enc,--top-module tb_enc -f $(ENC_F) $(ENC_TB))
	@$(call lint_tb,tb_enc_back,--top-module tb_enc_back +incdir+rtl $(ENC_BACK_RTL) $(ENC_BACK_TB))

lint-tb-enc-front:
	@$(call lint_tb,tb_enc_front,--top-module tb_enc_front -f $(ENC_FRONT_F) $(ENC_FRONT_TB))

lint-tb-path:
	@for l in $(PATH_LISTS); do \
	  $(call lint_tb,tb_path LIST_SIZE=$$l,--top-module tb_path -GLIST_SIZE=$$l -Irtl \
	    $(PATH_RTL) $(PATH_DV)); \
	done

lint-tb-ratercv:
	@for run in $(RATERCV_RUNS); do \
	  set -- $$(echo $$run | tr : ' '); \
	  $(call lint_tb,tb_ratercv $$1,--top-module tb_ratercv -GDEC_N_MAX=$$2 -GENGINES=$$3 \
	    -GDEC_UPLINK=$$5 +incdir+rtl $(filter %.v,$(RATERCV_RTL)) $(RATERCV_TB)); \
	done

# The top-level bench of each build, the UE build with the short cycle counter, and the
# reduced UE build of make gates and of its case in make test-top. Each is a target of its
# own, so that the lint step runs them side by side.
LINT_TB_TOP := lint-tb-top-ue lint-tb-top-gnb lint-tb-top-ue-w16 lint-tb-top-reduced

.PHONY: $(LINT_TB_TOP)

lint-tb-top: $(LINT_TB_TOP)

lint-tb-top-ue:
	@$(call lint_tb,tb_top ue,--top-module tb_top -f rtl/fsl_ue.f $(TOP_SVA) $(TOP_TB))

lint-tb-top-gnb:
	@$(call lint_tb,tb_top gnb,--top-module tb_top +define+TB_GNB -f rtl/fsl_gnb.f $(TOP_SVA) $(TOP_TB))

lint-tb-top-ue-w16:
	@$(call lint_tb,tb_top ue TB_CYCLE_W=16,--top-module tb_top +define+TB_CYCLE_W=16 -f rtl/fsl_ue.f \
	  $(TOP_SVA) $(TOP_TB))

lint-tb-top-reduced:
	@$(call lint_tb,tb_top ue $(GATES_PARAMS),--top-module tb_top $(addprefix -G,$(GATES_PARAMS)) \
	  -f rtl/fsl_ue.f $(TOP_SVA) $(TOP_TB))

LINT_TARGETS += $(LINT_TB)
