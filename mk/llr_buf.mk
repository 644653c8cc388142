LLR_BUF_DIR := $(BUILD)/llr_buf
LLR_BUF_RTL := rtl/job/fsl_llr_buf.v rtl/job/fsl_llr_buf_store.v rtl/common/fsl_ram_sp.v
LLR_BUF_TB  := dv/sva/fsl_llr_buf_chk.sv dv/sva/fsl_ram_chk.sv dv/tb/tb_llr_buf.sv

.PHONY: test-llr-buf lint-tb-llr-buf

# expected ready and buffer states come from the stream rules of the interface specification
$(LLR_BUF_DIR)/Vtb_llr_buf: $(LLR_BUF_RTL) $(LLR_BUF_TB)
	@mkdir -p $(@D)
	@rm -f $@
	$(VERILATOR) $(BENCH_VFLAGS) --assert --x-assign unique --x-initial unique \
	  -Wno-fatal -Wno-lint -Wno-style $(BENCH_NO_IMPLICIT) --top-module tb_llr_buf \
	  -Mdir $(@D) -o Vtb_llr_buf $(LLR_BUF_RTL) $(LLR_BUF_TB) > $(@D)/build.log 2>&1 || (cat $(@D)/build.log; exit 1)
	+@$(call BENCH_COMPILE,$(@D),Vtb_llr_buf) >>$(@D)/build.log 2>&1 || (tail -n 40 $(@D)/build.log; exit 1)

test-llr-buf:
	@$(call build_parallel,$(LLR_BUF_DIR)/Vtb_llr_buf) || { echo "FAIL test-llr-buf: bench build"; exit 1; }
	@log=$(LLR_BUF_DIR)/run.log; rm -f $(LLR_BUF_DIR)/run.dat; \
	$(LLR_BUF_DIR)/Vtb_llr_buf +verilator+seed+1 +verilator+rand+reset+2 \
	  $(call cov_file,$(LLR_BUF_DIR)/run.dat) </dev/null >$$log 2>&1; \
	status=$$?; grep -E '^(tb_llr_buf|PASS|FAIL|%Error|%Warning)' $$log; \
	[ $$status -eq 0 ] && grep -q '^PASS tb_llr_buf' $$log && echo "test-llr-buf PASS" \
	  || { echo "FAIL test-llr-buf"; exit 1; }

lint-tb-llr-buf:
	@$(call lint_tb,tb_llr_buf,--top-module tb_llr_buf $(LLR_BUF_RTL) $(LLR_BUF_TB))

TEST_TARGETS += test-llr-buf
LINT_TARGETS += lint-tb-llr-buf
