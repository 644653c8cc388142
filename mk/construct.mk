CONSTRUCT_DIR   := $(BUILD)/construct
CONSTRUCT_F     := rtl/fsl_construct.f
CONSTRUCT_RTL   := $(shell sed -n 's|^\(rtl/.*\.v\)$$|\1|p' $(CONSTRUCT_F)) rtl/fsl_defs.vh
CONSTRUCT_TB    := dv/tb/tb_construct.sv dv/sva/fsl_construct_chk.sv
CONSTRUCT_MODEL := dv/tb/tb_construct_expect.py $(wildcard dv/model/fslmodel/*.py)
CONSTRUCT_SEEDS := 1 2

.PHONY: test-construct

# every flop starts from a random value, seeded per run
$(CONSTRUCT_DIR)/n%/Vtb_construct: $(CONSTRUCT_RTL) $(CONSTRUCT_TB) $(CONSTRUCT_F)
	@mkdir -p $(@D)
	@rm -f $@
	$(VERILATOR) $(BENCH_VFLAGS) --assert --x-assign unique --x-initial unique \
	  -Wall -Wno-fatal $(BENCH_NO_IMPLICIT) --top-module tb_construct -GDEC_N_MAX=$* -Mdir $(@D) \
	  -f $(CONSTRUCT_F) $(CONSTRUCT_TB) > $(@D)/build.log 2>&1 || (cat $(@D)/build.log; exit 1)
	+@$(call BENCH_COMPILE,$(@D),Vtb_construct) >>$(@D)/build.log 2>&1 || (tail -n 40 $(@D)/build.log; exit 1)

# expected results come from the reference model
$(CONSTRUCT_DIR)/cases_1024.txt: $(CONSTRUCT_MODEL)
	@mkdir -p $(@D)
	$(PYTHON) dv/tb/tb_construct_expect.py --n-max 1024 --uci 400 --seed 20261 --out $@

$(CONSTRUCT_DIR)/cases_512.txt: $(CONSTRUCT_MODEL)
	@mkdir -p $(@D)
	$(PYTHON) dv/tb/tb_construct_expect.py --n-max 512 --uci 150 --seed 512 --out $@

# both builds at the same time, then every build and seed as its own run
CONSTRUCT_RUNS := $(foreach build,1024 512,$(foreach seed,$(CONSTRUCT_SEEDS),n$(build)-seed$(seed)))

test-construct:
	@$(call build_parallel,$(CONSTRUCT_DIR)/n1024/Vtb_construct $(CONSTRUCT_DIR)/n512/Vtb_construct \
	  $(CONSTRUCT_DIR)/cases_1024.txt $(CONSTRUCT_DIR)/cases_512.txt) || { echo "FAIL test-construct: build"; exit 1; }
	@$(call run_parallel,$(CONSTRUCT_RUNS),build=$${0%%-*}; seed=$${0##*seed}; log=$(CONSTRUCT_DIR)/$$0.log; rm -f $$log.status $(CONSTRUCT_DIR)/$$0.dat; \
	  $(CONSTRUCT_DIR)/$$build/Vtb_construct +cases=$(CONSTRUCT_DIR)/cases_$${build#n}.txt \
	    +seed=$$seed +verilator+seed+$$seed +verilator+rand+reset+2 $(call cov_file,$(CONSTRUCT_DIR)/$$0.dat) \
	    </dev/null >$$log 2>&1; echo $$? >$$log.status)
	@for run in $(CONSTRUCT_RUNS); do \
	  log=$(CONSTRUCT_DIR)/$$run.log; grep -E '^(tb_construct|PASS|FAIL)' $$log; \
	  if [ "$$(cat $$log.status)" != 0 ] || ! grep -q '^PASS tb_construct' $$log; then \
	    echo "test-construct $$run FAIL"; exit 1; \
	  fi; \
	done; echo "test-construct PASS"

TEST_TARGETS += test-construct
