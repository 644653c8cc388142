# The gate-level checks run on a reduced UE build (one engine, DEC_N_MAX 128, L = 2), whose
# netlist comes from the make synth flow as a top run with its engine, scheduler, rate
# recovery, construction and encoder mapped as parts.
IVERILOG     ?= iverilog
VVP          ?= vvp
GATES_RUN    := gates_ue
GATES_DIR    := $(BUILD)/gates
GATES_SYNTH  := $(BUILD)/synth
GATES_CASE   := dv/tests/cases/top_gates_loopback
GATES_PARAMS := ENGINES=1 DEC_N_MAX=128 DEC_UPLINK=0 LIST_SIZE=2

SYNTH_RUN_$(GATES_RUN)   := fsl_ue fsl_top $(GATES_PARAMS)
SYNTH_RUN_sched_n128     := fsl_ue fsl_sched ENGINES=1 DEC_N_MAX=128 ENGINE_W=1 CYCLE_W=32
SYNTH_RUN_dec_n128_l2    := fsl_dec fsl_dec DEC_N_MAX=128 LIST_SIZE=2 DEC_UPLINK=0 SCH_DEPTH=384
SYNTH_RUN_ratercv_n128   := fsl_ue fsl_ratercv ENGINES=1 DEC_N_MAX=128 ENGINE_W=1 CH_AW=3
SYNTH_RUN_construct_n128 := fsl_construct fsl_construct DEC_N_MAX=128 SCH_DEPTH=384
SYNTH_PARTS_$(GATES_RUN) := fsl_sched:sched_n128 fsl_enc:enc fsl_dec:dec_n128_l2 \
                            fsl_ratercv:ratercv_n128 fsl_construct:construct_n128

GATES_PART_DIRS  = $(foreach part,$(SYNTH_PARTS_$(GATES_RUN)),$(GATES_SYNTH)/$(lastword $(subst :, ,$(part))))
GATES_NETLISTS   = $(addsuffix /netlist.v,$(GATES_PART_DIRS) $(GATES_SYNTH)/$(GATES_RUN))

$(GATES_SYNTH)/$(GATES_RUN)/netlist.v: $(foreach part,$(SYNTH_PARTS_$(GATES_RUN)), \
  $(GATES_SYNTH)/$(lastword $(subst :, ,$(part)))/netlist.v)

.PHONY: synth-gates
synth-gates: $(GATES_SYNTH)/$(GATES_RUN)/netlist.v

# The platform's cell models are used where they lie. Verilator takes the combinational
# ones with the flow's own UDP-free flop models, and Icarus the PDK's flops, whose UDPs
# start at X.
GATES_CELL_DIR  = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATES_COMB      = $(addprefix $(GATES_CELL_DIR)/,asap7sc7p5t_AO_RVT_TT_201020.v \
                  asap7sc7p5t_INVBUF_RVT_TT_201020.v asap7sc7p5t_OA_RVT_TT_201020.v \
                  asap7sc7p5t_SIMPLE_RVT_TT_201020.v)
GATES_VL_CELLS  = $(GATES_COMB) $(GATES_CELL_DIR)/dff.v dv/gates/fsl_asap7_dff_models.v
GATES_IV_CELLS  = $(GATES_COMB) $(GATES_CELL_DIR)/asap7sc7p5t_SEQ_RVT_TT_220101.v
GATES_MACROS   := dv/gates/fsl_macro_models.v

# The top-level bench is built without its bound checkers, which look inside the RTL, at
# zero delay with the specify blocks ignored. Each mapped part is verilated alone from its
# own netlist into a library (--lib-create), and the top run takes the libraries' wrappers.
# Verilator's own --hierarchical mode parses every netlist in every block run, which took
# 3 to 4 GB a block, and one flat run did not finish in 37 CPU minutes. Verilator's DFG
# pass is off, which took a fifth off the verilation of the scheduler's netlist, and the
# C++ is built at -O0 because the case is short.
# Warnings are reported but do not stop the build: the cell models' specify blocks are
# ignored at zero delay, and the netlists' lint and style warnings (unused cell outputs,
# mapped names, timescales of the cell files) belong to synthesis output, which make lint
# does not cover. PINNOTFOUND is off because the bench sets the parameters of fsl_top,
# which the netlist's fsl_top no longer has.
GATES_CXX_OPT ?= -O0
GATES_LIB_DIR := $(GATES_DIR)/lib
GATES_MODULES := $(foreach part,$(SYNTH_PARTS_$(GATES_RUN)),$(firstword $(subst :, ,$(part))))
GATES_LIBS     = $(foreach module,$(GATES_MODULES),$(GATES_LIB_DIR)/$(module)/lib$(module).a)
GATES_WRAPPERS = $(foreach module,$(GATES_MODULES),$(GATES_LIB_DIR)/$(module)/$(module).sv)
GATES_VFLAGS := --cc --build -fno-dfg --x-assign unique --x-initial unique \
                -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN -Wno-PINNOTFOUND \
                -MAKEFLAGS "OPT_FAST=$(GATES_CXX_OPT) OPT_GLOBAL=$(GATES_CXX_OPT)"

.PHONY: gates gates-top gates-x

gates: gates-top gates-x

# one library per part: module, then its synthesis run
define gates_lib
$(GATES_LIB_DIR)/$1/lib$1.a: $(GATES_SYNTH)/$2/netlist.v $(GATES_MACROS) dv/gates/fsl_asap7_dff_models.v
	@test -n "$$(FLOW_HOME)" || { echo "FAIL gates-top: FLOW_HOME is not set"; exit 1; }
	@rm -rf $$(@D) && mkdir -p $$(@D)
	@echo "verilate $1 from the $2 netlist"
	@begin=$$$$(date +%s); \
	$$(VERILATOR) $$(GATES_VFLAGS) -j $$(JOBS) --lib-create $1 --top-module $1 -Mdir $$(@D) \
	  $$< $$(GATES_VL_CELLS) $$(GATES_MACROS) </dev/null >$$(@D)/build.log 2>&1 \
	  || { tail -n 40 $$(@D)/build.log; rm -f $$@; exit 1; }; \
	echo "gates-top: $1 built in $$$$(($$$$(date +%s) - begin)) s"
$(GATES_LIB_DIR)/$1/$1.sv: $(GATES_LIB_DIR)/$1/lib$1.a
endef
$(foreach part,$(SYNTH_PARTS_$(GATES_RUN)),$(eval $(call gates_lib,$(firstword $(subst :, ,$(part))),$(lastword $(subst :, ,$(part))))))

$(GATES_DIR)/top/Vtb_top: $(GATES_SYNTH)/$(GATES_RUN)/netlist.v $(GATES_LIBS) $(GATES_MACROS) \
  dv/gates/fsl_asap7_dff_models.v dv/tb/tb_top.sv
	@test -n "$(FLOW_HOME)" || { echo "FAIL gates-top: FLOW_HOME is not set"; exit 1; }
	@rm -rf $(@D) && mkdir -p $(@D)
	@echo "verilate tb_top on the $(GATES_RUN) netlist"
	@begin=$$(date +%s); \
	$(VERILATOR) $(GATES_VFLAGS) -j $(JOBS) --exe --main --timing --top-module tb_top \
	  +define+TB_GATES $(addprefix -G,$(GATES_PARAMS)) -Mdir $(@D) -o Vtb_top \
	  $(GATES_SYNTH)/$(GATES_RUN)/netlist.v $(GATES_WRAPPERS) $(abspath $(GATES_LIBS)) \
	  $(GATES_VL_CELLS) $(GATES_MACROS) dv/tb/tb_top.sv </dev/null >$(@D)/build.log 2>&1 \
	  || { tail -n 40 $(@D)/build.log; exit 1; }; \
	echo "gates-top: bench built in $$(($$(date +%s) - begin)) s"

# the case's expected records and stream come from the model, and it runs from the random
# initial state of its seed, as in make test-top
gates-top: $(GATES_DIR)/top/Vtb_top
	@test -f $(GATES_CASE)/cfg.txt || { echo "FAIL gates-top: $(GATES_CASE) missing"; exit 1; }
	@case=$(GATES_CASE); $(TOP_SEED_OF); \
	test -n "$$seed" || { echo "FAIL gates-top: $(GATES_CASE)/cfg.txt has no nonzero seed line"; exit 1; }; \
	log=$(GATES_DIR)/top/$(notdir $(GATES_CASE)).log; begin=$$(date +%s); \
	timeout 3600 $< +case=$(GATES_CASE) $(TOP_RUN_ARGS) </dev/null >$$log 2>&1; status=$$?; \
	grep -E '^tb_top (ERROR|PASS|FAIL)' $$log | head -n 12; \
	echo "gates-top: $$(($$(date +%s) - begin)) s"; \
	if [ $$status = 0 ] && grep -q '^tb_top PASS' $$log; then echo "PASS gates-top $(notdir $(GATES_CASE))"; \
	else echo "FAIL gates-top $(notdir $(GATES_CASE)) (exit $$status, log $$log)"; exit 1; fi

$(GATES_DIR)/x/tb_gates_x.vvp: $(GATES_NETLISTS) $(GATES_MACROS) dv/gates/tb_gates_x.v
	@test -n "$(FLOW_HOME)" || { echo "FAIL gates-x: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(@D)
	@rm -f $@
	@$(IVERILOG) -g2012 -o $@ -s tb_gates_x dv/gates/tb_gates_x.v $(GATES_NETLISTS) \
	  $(GATES_IV_CELLS) $(GATES_MACROS) </dev/null >$(@D)/build.log 2>&1 \
	  || { grep -v '^.*sorry: ifnone' $(@D)/build.log | tail -n 40; exit 1; }

# The run from X must pass, and a second run that drives one read request unknown for a
# cycle after reset must fail, which shows that the check sees an unknown output.
gates-x: $(GATES_DIR)/x/tb_gates_x.vvp
	@begin=$$(date +%s); \
	$(VVP) -n $< >$(GATES_DIR)/x/run.log 2>&1; grep '^tb_gates_x' $(GATES_DIR)/x/run.log | head -n 20; \
	grep -q '^tb_gates_x PASS' $(GATES_DIR)/x/run.log || { echo "FAIL gates-x"; exit 1; }; \
	$(VVP) -n $< +inject_x >$(GATES_DIR)/x/inject.log 2>&1; \
	grep -q '^tb_gates_x FAIL' $(GATES_DIR)/x/inject.log && grep -q 'ERROR: s_axil_' $(GATES_DIR)/x/inject.log \
	  || { echo "FAIL gates-x: the run with an unknown read request was not caught"; exit 1; }; \
	echo "gates-x: an unknown read request is caught: $$(grep -m 1 'ERROR' $(GATES_DIR)/x/inject.log)"; \
	echo "gates-x: $$(($$(date +%s) - begin)) s"; echo "PASS gates-x"
