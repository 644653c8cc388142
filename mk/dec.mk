DEC_BUILD       := $(BUILD)/engine-verif
DEC_CASES        = $(sort $(wildcard dv/tests/cases/dec_*))
DEC_SEED        ?= 1
DEC_FRAMES      ?= 2000
DEC_FRAME_SEED  ?= 1
DEC_FRAME_DIR    = $(DEC_BUILD)/fer_frames_s$(DEC_FRAME_SEED)
DEC_RANDOM_DIR   = $(DEC_BUILD)/frames_s$(DEC_FRAME_SEED)
DEC_RUN         := $(PYTHON) scripts/dec_run.py --build $(DEC_BUILD) --jobs $(JOBS)

# checkers bound into the engine units
DEC_UNITS := fsl_dec fsl_pe fsl_psum fsl_path fsl_crc fsl_construct fsl_ram
DEC_SVA    = $(sort $(wildcard $(foreach u,$(DEC_UNITS),dv/sva/$(u)*_chk.sv)))
DEC_RTL    = $(wildcard rtl/dec/*.v rtl/common/*.v) rtl/fsl_defs.vh

# lint of the RTL belongs to the lint target, so the bench build keeps going on warnings
DEC_VFLAGS := $(BENCH_VFLAGS) --assert --x-assign unique --x-initial unique \
              -Wno-fatal -Wno-lint -Wno-style $(BENCH_NO_IMPLICIT) -Irtl -y rtl/dec -y rtl/common

# one bench per engine build, named v<DEC_N_MAX>_l<LIST_SIZE>_u<DEC_UPLINK>
dec_param = $(patsubst $(2)%,%,$(word $(1),$(subst _, ,$(3))))

$(DEC_BUILD)/v%/Vtb_dec: $(DEC_RTL) $(DEC_SVA) dv/tb/tb_dec.sv
	@mkdir -p $(@D)
	@echo "verilate tb_dec v$*"
	@rm -f $@
	@$(VERILATOR) $(DEC_VFLAGS) --top-module tb_dec --Mdir $(@D) -o Vtb_dec \
	  -GDEC_N_MAX=$(call dec_param,1,,$*) -GLIST_SIZE=$(call dec_param,2,l,$*) \
	  -GDEC_UPLINK=$(call dec_param,3,u,$*) dv/tb/tb_dec.sv $(DEC_SVA) \
	  </dev/null >$(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }
	+@$(call BENCH_COMPILE,$(@D),Vtb_dec) </dev/null >>$(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

.PHONY: test-dec test-dec-frames test-dec-random

# every committed engine case, in chunks that run back to back per build, then the
# reset tests; the benches build at the same time, sharing the cores
test-dec:
	@binaries=$$($(DEC_RUN) --binaries $(DEC_CASES)) && test -n "$$binaries" \
	  || { echo "FAIL test-dec: no readable dv/tests/cases/dec_* case"; exit 1; }; \
	$(call build_parallel,$$binaries) || { echo "FAIL test-dec: bench build"; exit 1; }
	@$(DEC_RUN) --seed $(DEC_SEED) --tag cases $(DEC_CASES)

# outside CI: frames of the frame error rate configurations at their operating points
# (dv/tests/cases/fer_points.txt), DCI on the N = 512 engine and UCI on the N = 1024 one
test-dec-frames:
	@rm -rf $(DEC_FRAME_DIR)
	$(PYTHON) scripts/gen_cases.py --fer-frames $(DEC_FRAMES) --seed $(DEC_FRAME_SEED) --jobs $(JOBS) --out $(DEC_FRAME_DIR)
	@binaries=$$($(DEC_RUN) --binaries $(DEC_FRAME_DIR)/*) && test -n "$$binaries" \
	  || { echo "FAIL test-dec-frames: no frames"; exit 1; }; \
	$(call build_parallel,$$binaries) || { echo "FAIL test-dec-frames: bench build"; exit 1; }
	@$(DEC_RUN) --seed $(DEC_FRAME_SEED) --tag fer_s$(DEC_FRAME_SEED) $(DEC_FRAME_DIR)/*

# outside CI: a random batch over every mode, size and list size near the waterfall
test-dec-random:
	@rm -rf $(DEC_RANDOM_DIR)
	$(PYTHON) scripts/gen_cases.py --frames $(DEC_FRAMES) --seed $(DEC_FRAME_SEED) --out $(DEC_RANDOM_DIR)
	@binaries=$$($(DEC_RUN) --binaries $(DEC_RANDOM_DIR)/*) && test -n "$$binaries" \
	  || { echo "FAIL test-dec-random: no frames"; exit 1; }; \
	$(call build_parallel,$$binaries) || { echo "FAIL test-dec-random: bench build"; exit 1; }
	@$(DEC_RUN) --seed $(DEC_FRAME_SEED) --tag frames_s$(DEC_FRAME_SEED) $(DEC_RANDOM_DIR)/*

TEST_TARGETS += test-dec
