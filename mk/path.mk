PATH_BUILD := $(BUILD)/engine-list
PATH_LISTS := 2 4 8
PATH_SEEDS := 1 2 3
PATH_RTL   := rtl/dec/fsl_path_sel.v rtl/dec/fsl_path.v
PATH_DV    := dv/sva/fsl_path_chk.sv dv/tb/tb_path.sv
# the bench and checker index arrays with int, so their unused upper bits are waived
# here; the RTL alone is linted without waivers by lint-path
PATH_VFLAGS := $(BENCH_VFLAGS) --assert --x-assign unique --x-initial unique -Irtl -Wall -Wno-DECLFILENAME -Wno-UNUSEDSIGNAL $(BENCH_NO_IMPLICIT)

# one binary per list size, every seed run from it and from its own random flop state
$(PATH_BUILD)/path_l%/Vtb_path: $(PATH_RTL) $(PATH_DV) rtl/fsl_defs.vh
	@mkdir -p $(PATH_BUILD)
	@rm -f $@
	$(VERILATOR) $(PATH_VFLAGS) --top-module tb_path -GLIST_SIZE=$* \
	  --Mdir $(PATH_BUILD)/path_l$* $(PATH_RTL) $(PATH_DV) > $(PATH_BUILD)/path_l$*.build.log 2>&1 \
	  || { cat $(PATH_BUILD)/path_l$*.build.log; exit 1; }
	+@$(call BENCH_COMPILE,$(@D),Vtb_path) >>$(PATH_BUILD)/path_l$*.build.log 2>&1 \
	  || { tail -n 40 $(PATH_BUILD)/path_l$*.build.log; exit 1; }

# every list size builds at the same time, then every list size and seed is its own run
PATH_RUNS := $(foreach l,$(PATH_LISTS),$(foreach s,$(PATH_SEEDS),path_l$(l)/seed$(s)))

.PHONY: test-path
test-path:
	@$(call build_parallel,$(foreach l,$(PATH_LISTS),$(PATH_BUILD)/path_l$(l)/Vtb_path)) \
	  || { echo "FAIL test-path: bench build"; exit 1; }
	@$(call run_parallel,$(PATH_RUNS),seed=$${0##*seed}; log=$(PATH_BUILD)/$$0.log; rm -f $$log.status $(PATH_BUILD)/$$0.dat; \
	  $(PATH_BUILD)/$$(dirname $$0)/Vtb_path +verilator+seed+$$seed +verilator+rand+reset+2 +seed=$$seed \
	    $(call cov_file,$(PATH_BUILD)/$$0.dat) </dev/null >$$log 2>&1; echo $$? >$$log.status)
	@for run in $(PATH_RUNS); do \
	  log=$(PATH_BUILD)/$$run.log; \
	  [ "$$(cat $$log.status)" = 0 ] || { tail -n 30 $$log; echo "FAIL test-path $$run"; exit 1; }; \
	  grep -q "^PASS tb_path" $$log || { tail -n 30 $$log; echo "FAIL test-path $$run: no PASS line"; exit 1; }; \
	  grep "^tb_path" $$log; \
	done; echo "PASS test-path"

TEST_TARGETS += test-path

# lint and elaboration of the list units at every list size and both builds
PATH_CRC_RTL := rtl/common/fsl_ram_1r1w.v rtl/dec/fsl_crc_rom.v rtl/dec/fsl_crc_table.v rtl/dec/fsl_crc_out.v \
                rtl/dec/fsl_crc_store.v rtl/dec/fsl_crc.v
PATH_SLANG   ?= slang
PATH_YOSYS   ?= yosys
PATH_ELAB    := proc; flatten; opt_clean; check -assert; select -assert-none t:$$dlatch t:$$adlatch t:$$dlatchsr

.PHONY: lint-path elab-path
lint-path:
	@set -e; for l in $(PATH_LISTS); do \
	  $(VERILATOR) --lint-only --quiet -Wall -Irtl -GLIST_SIZE=$$l --top-module fsl_path $(PATH_RTL) dv/sva/fsl_path_chk.sv; \
	  $(PATH_SLANG) -q -Wextra -Werror -Irtl -G LIST_SIZE=$$l --top fsl_path $(PATH_RTL) dv/sva/fsl_path_chk.sv; \
	  for u in 0 1; do \
	    $(VERILATOR) --lint-only --quiet -Wall -Irtl -GLIST_SIZE=$$l -GDEC_UPLINK=$$u --top-module fsl_crc $(PATH_CRC_RTL) dv/sva/fsl_crc_chk.sv; \
	    $(PATH_SLANG) -q -Wextra -Werror -Irtl -G LIST_SIZE=$$l -G DEC_UPLINK=$$u --top fsl_crc $(PATH_CRC_RTL) dv/sva/fsl_crc_chk.sv; \
	  done; \
	done; echo "PASS lint-path"

elab-path:
	@mkdir -p $(PATH_BUILD)
	@set -e; for l in $(PATH_LISTS); do \
	  $(PATH_YOSYS) -q -l $(PATH_BUILD)/elab_path_l$$l.log -p "read_verilog -Irtl $(PATH_RTL); hierarchy -check -top fsl_path -chparam LIST_SIZE $$l; $(PATH_ELAB)"; \
	  for u in 0 1; do \
	    $(PATH_YOSYS) -q -l $(PATH_BUILD)/elab_crc_l$${l}_u$${u}.log -p "read_verilog -Irtl $(PATH_CRC_RTL); hierarchy -check -top fsl_crc -chparam LIST_SIZE $$l -chparam DEC_UPLINK $$u; $(PATH_ELAB)"; \
	  done; \
	done; echo "PASS elab-path"

LINT_TARGETS += lint-path
ELAB_TARGETS += elab-path
