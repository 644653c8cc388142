ENC_DIR       := $(BUILD)/enc
ENC_F         := rtl/fsl_enc.f
ENC_RTL       := $(shell sed -n 's|^\(rtl/.*\.v\)$$|\1|p' $(ENC_F)) rtl/fsl_defs.vh
ENC_TB        := dv/sva/fsl_fifo_chk.sv dv/sva/fsl_enc_chk.sv dv/sva/fsl_slice_chk.sv \
                 dv/sva/fsl_enc_stream_chk.sv dv/tb/tb_enc.sv
ENC_BACK_TB   := dv/sva/fsl_slice_chk.sv dv/sva/fsl_enc_stream_chk.sv dv/tb/tb_enc_back.sv
ENC_BACK_RTL  := rtl/job/fsl_ratercv_rows.v rtl/enc/fsl_enc_back_fill.v rtl/enc/fsl_enc_back_select.v \
                 rtl/enc/fsl_enc_back_uci.v rtl/enc/fsl_enc_back_uci_read.v \
                 rtl/enc/fsl_enc_back_stream.v rtl/enc/fsl_enc_back.v
ENC_MODEL     := dv/tb/tb_enc_expect.py $(wildcard dv/model/fslmodel/*.py)
ENC_SEEDS     := 1 2
ENC_VFLAGS    := $(BENCH_VFLAGS) --assert --x-assign unique --x-initial unique \
                 -Wno-fatal -Wno-lint -Wno-style $(BENCH_NO_IMPLICIT)

.PHONY: test-enc test-enc-back test-enc-unit

# lint of the RTL belongs to the lint target; every flop starts from a random value per seed
$(ENC_DIR)/back/Vtb_enc_back: $(ENC_BACK_RTL) rtl/fsl_defs.vh $(ENC_BACK_TB)
	@mkdir -p $(@D)
	@rm -f $@
	$(VERILATOR) $(ENC_VFLAGS) --top-module tb_enc_back -Mdir $(@D) -o Vtb_enc_back +incdir+rtl \
	  $(ENC_BACK_RTL) $(ENC_BACK_TB) > $(@D)/build.log 2>&1 || (cat $(@D)/build.log; exit 1)
	+@$(call BENCH_COMPILE,$(@D),Vtb_enc_back) >>$(@D)/build.log 2>&1 || (tail -n 40 $(@D)/build.log; exit 1)

$(ENC_DIR)/unit/Vtb_enc: $(ENC_RTL) $(ENC_TB) $(ENC_F)
	@mkdir -p $(@D)
	@rm -f $@
	$(VERILATOR) $(ENC_VFLAGS) --top-module tb_enc -Mdir $(@D) -o Vtb_enc -f $(ENC_F) $(ENC_TB) \
	  > $(@D)/build.log 2>&1 || (cat $(@D)/build.log; exit 1)
	+@$(call BENCH_COMPILE,$(@D),Vtb_enc) >>$(@D)/build.log 2>&1 || (tail -n 40 $(@D)/build.log; exit 1)

# expected streams come from the reference model
$(ENC_DIR)/back/cases.txt: $(ENC_MODEL)
	@mkdir -p $(@D)
	$(PYTHON) dv/tb/tb_enc_expect.py --count 300 --runs 4 --seed 1 --out $@

$(ENC_DIR)/unit/cases.txt: $(ENC_MODEL)
	@mkdir -p $(@D)
	$(PYTHON) dv/tb/tb_enc_expect.py --count 200 --runs 4 --seed 7 --out $@

# one bench, every seed; a run that does not print its PASS line fails
enc_run = for seed in $(ENC_SEEDS); do \
	  log=$(ENC_DIR)/$(1)/seed$$seed.log; rm -f $(ENC_DIR)/$(1)/seed$$seed.dat; \
	  timeout 900 $(ENC_DIR)/$(1)/V$(2) +cases=$(ENC_DIR)/$(1)/cases.txt +seed=$$seed \
	    +verilator+seed+$$seed +verilator+rand+reset+2 $(call cov_file,$(ENC_DIR)/$(1)/seed$$seed.dat) \
	    </dev/null >$$log 2>&1; \
	  status=$$?; grep -E '^($(2)|PASS|FAIL|%Error)' $$log | head -n 20; \
	  if [ $$status -ne 0 ] || ! grep -q '^PASS $(2)$$' $$log; then \
	    echo "$(2) seed $$seed FAIL"; exit 1; \
	  fi; \
	done

ENC_BACK_FILES := $(ENC_DIR)/back/Vtb_enc_back $(ENC_DIR)/back/cases.txt
ENC_UNIT_FILES := $(ENC_DIR)/unit/Vtb_enc $(ENC_DIR)/unit/cases.txt

test-enc-back:
	@$(call build_parallel,$(ENC_BACK_FILES)) || { echo "FAIL test-enc-back: bench build"; exit 1; }
	@$(call enc_run,back,tb_enc_back)

test-enc-unit:
	@$(call build_parallel,$(ENC_UNIT_FILES)) || { echo "FAIL test-enc-unit: bench build"; exit 1; }
	@$(call enc_run,unit,tb_enc)

# both benches and their vectors are made at the same time, then each bench runs its seeds
test-enc:
	@$(call build_parallel,$(ENC_BACK_FILES) $(ENC_UNIT_FILES)) || { echo "FAIL test-enc: bench build"; exit 1; }
	@$(MAKE) --no-print-directory test-enc-back test-enc-unit
	@echo "test-enc PASS"

TEST_TARGETS += test-enc
