RATERCV_DIR   := $(BUILD)/ratercv
RATERCV_RTL   := rtl/fsl_defs.vh rtl/common/fsl_ram_sp.v rtl/common/fsl_ram_sp_packed.v \
                 rtl/common/fsl_ram_1r1w.v \
                 rtl/job/fsl_ratercv_gold_table.v rtl/job/fsl_ratercv_gold.v rtl/job/fsl_ratercv_pack.v \
                 rtl/job/fsl_ratercv_rows.v rtl/job/fsl_ratercv_triangle.v rtl/job/fsl_ratercv_read.v \
                 rtl/job/fsl_ratercv_bundle.v \
                 rtl/job/fsl_ratercv_deil.v rtl/job/fsl_ratercv.v
RATERCV_TB    := dv/sva/fsl_ratercv_chk.sv dv/sva/fsl_ratercv_triangle_chk.sv dv/tb/tb_ratercv.sv
RATERCV_MODEL := dv/tb/tb_ratercv_expect.py $(wildcard dv/model/fslmodel/*.py)
# build name, DEC_N_MAX, ENGINES, vector seed, DEC_UPLINK and its count of random UCI cases
RATERCV_RUNS  := ue:512:2:2026:0:0 gnb:1024:1:1024:1:200

.PHONY: test-ratercv

# every flop starts from a random value, seeded per run
$(RATERCV_DIR)/%/Vtb_ratercv: $(RATERCV_RTL) $(RATERCV_TB)
	@mkdir -p $(@D)
	@rm -f $@
	$(VERILATOR) $(BENCH_VFLAGS) --assert --x-assign unique --x-initial unique \
	  -Wall -Wno-fatal $(BENCH_NO_IMPLICIT) --top-module tb_ratercv -Mdir $(@D) \
	  -GDEC_N_MAX=$(word 2,$(subst :, ,$(filter $*:%,$(RATERCV_RUNS)))) \
	  -GENGINES=$(word 3,$(subst :, ,$(filter $*:%,$(RATERCV_RUNS)))) \
	  -GDEC_UPLINK=$(word 5,$(subst :, ,$(filter $*:%,$(RATERCV_RUNS)))) \
	  +incdir+rtl $(filter %.v,$(RATERCV_RTL)) $(RATERCV_TB) > $(@D)/build.log 2>&1 \
	  || (cat $(@D)/build.log; exit 1)
	+@$(call BENCH_COMPILE,$(@D),Vtb_ratercv) >>$(@D)/build.log 2>&1 || (tail -n 40 $(@D)/build.log; exit 1)

# expected channel buffers come from the reference model
$(RATERCV_DIR)/%/cases.txt: $(RATERCV_MODEL)
	@mkdir -p $(@D)
	$(PYTHON) dv/tb/tb_ratercv_expect.py --count 400 --out $@ \
	  --n-max $(word 2,$(subst :, ,$(filter $*:%,$(RATERCV_RUNS)))) \
	  --engines $(word 3,$(subst :, ,$(filter $*:%,$(RATERCV_RUNS)))) \
	  --seed $(word 4,$(subst :, ,$(filter $*:%,$(RATERCV_RUNS)))) \
	  --uplink $(word 6,$(subst :, ,$(filter $*:%,$(RATERCV_RUNS))))

# both builds and their vectors are made at the same time, then both run at the same time
RATERCV_BUILDS = $(foreach run,$(RATERCV_RUNS),$(firstword $(subst :, ,$(run))))

test-ratercv:
	@$(call build_parallel,$(foreach build,$(RATERCV_BUILDS),$(RATERCV_DIR)/$(build)/Vtb_ratercv \
	  $(RATERCV_DIR)/$(build)/cases.txt)) || { echo "test-ratercv FAIL: build"; exit 1; }
	@$(call run_parallel,$(RATERCV_BUILDS),log=$(RATERCV_DIR)/$$0/run.log; rm -f $$log.status $(RATERCV_DIR)/$$0/run.dat; \
	  $(RATERCV_DIR)/$$0/Vtb_ratercv +cases=$(RATERCV_DIR)/$$0/cases.txt +seed=1 \
	    +verilator+seed+1 +verilator+rand+reset+2 $(call cov_file,$(RATERCV_DIR)/$$0/run.dat) \
	    </dev/null >$$log 2>&1; echo $$? >$$log.status)
	@for build in $(RATERCV_BUILDS); do \
	  log=$(RATERCV_DIR)/$$build/run.log; grep -E '^(PASS|FAIL)' $$log | head -20; \
	  if [ "$$(cat $$log.status)" != 0 ] || ! grep -q '^PASS tb_ratercv' $$log; then \
	    echo "test-ratercv $$build FAIL"; exit 1; \
	  fi; \
	done; echo "test-ratercv PASS"

TEST_TARGETS += test-ratercv
