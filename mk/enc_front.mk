ENC_FRONT_DIR   := $(BUILD)/enc_front
ENC_FRONT_F     := rtl/fsl_enc_front.f
ENC_FRONT_RTL   := $(shell sed -n 's|^\(rtl/.*\.v\)$$|\1|p' $(ENC_FRONT_F)) rtl/fsl_defs.vh
ENC_FRONT_TB    := dv/sva/fsl_fifo_chk.sv dv/sva/fsl_construct_chk.sv dv/sva/fsl_enc_front_chk.sv \
                   dv/tb/tb_enc_front.sv
ENC_FRONT_MODEL := dv/tb/tb_enc_front_expect.py $(wildcard dv/model/fslmodel/*.py)
ENC_FRONT_CASES := $(ENC_FRONT_DIR)/cases.txt
ENC_FRONT_SEEDS := 1 2

.PHONY: test-enc-front

# every flop starts from a random value, seeded per run
$(ENC_FRONT_DIR)/Vtb_enc_front: $(ENC_FRONT_RTL) $(ENC_FRONT_TB) $(ENC_FRONT_F)
	@mkdir -p $(@D)
	@rm -f $@
	$(VERILATOR) $(BENCH_VFLAGS) --assert --x-assign unique --x-initial unique \
	  -Wall -Wno-fatal $(BENCH_NO_IMPLICIT) --top-module tb_enc_front -Mdir $(@D) -o Vtb_enc_front \
	  -f $(ENC_FRONT_F) $(ENC_FRONT_TB) > $(@D)/build.log 2>&1 || (cat $(@D)/build.log; exit 1)
	+@$(call BENCH_COMPILE,$(@D),Vtb_enc_front) >>$(@D)/build.log 2>&1 || (tail -n 40 $(@D)/build.log; exit 1)

# expected codewords come from the reference model
$(ENC_FRONT_CASES): $(ENC_FRONT_MODEL)
	@mkdir -p $(@D)
	$(PYTHON) dv/tb/tb_enc_front_expect.py --seed 20262 --jobs 300 --out $@

test-enc-front:
	@$(call build_parallel,$(ENC_FRONT_DIR)/Vtb_enc_front $(ENC_FRONT_CASES)) \
	  || { echo "FAIL test-enc-front: bench build"; exit 1; }
	@for seed in $(ENC_FRONT_SEEDS); do \
	  log=$(ENC_FRONT_DIR)/seed$$seed.log; rm -f $(ENC_FRONT_DIR)/seed$$seed.dat; \
	  $(ENC_FRONT_DIR)/Vtb_enc_front +cases=$(ENC_FRONT_CASES) +seed=$$seed \
	    +verilator+seed+$$seed +verilator+rand+reset+2 $(call cov_file,$(ENC_FRONT_DIR)/seed$$seed.dat) \
	    </dev/null >$$log 2>&1; \
	  status=$$?; grep -E '^(tb_enc_front|%Error|%Warning)' $$log; \
	  if [ $$status -ne 0 ] || ! grep -q '^tb_enc_front PASS' $$log; then \
	    echo "test-enc-front seed $$seed FAIL"; exit 1; \
	  fi; \
	done; echo "test-enc-front PASS"

TEST_TARGETS += test-enc-front
