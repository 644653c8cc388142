# OpenROAD flow configuration for one unit build, chosen by FSL_UNIT (make pnr runs it):
#   make -C $FLOW_HOME DESIGN_CONFIG=<repository>/syn/config.mk FSL_UNIT=path_l4 WORK_HOME=<folder>
FSL_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
FSL_UNIT ?= path_l4

# unit builds: file list, top module, parameters as name-value pairs
FSL_RUN_regs            := fsl_ue fsl_regs ENGINES 2 DEC_N_MAX 512
FSL_RUN_llr_buf         := fsl_ue fsl_llr_buf
FSL_RUN_dma             := fsl_ue fsl_dma ENCODER 1
FSL_RUN_path_l4         := fsl_dec fsl_path LIST_SIZE 4
FSL_RUN_path_l8         := fsl_dec fsl_path LIST_SIZE 8
FSL_RUN_crc_l2          := fsl_dec fsl_crc LIST_SIZE 2 DEC_UPLINK 0
FSL_RUN_crc_l4          := fsl_dec fsl_crc LIST_SIZE 4 DEC_UPLINK 0
FSL_RUN_construct_n512  := fsl_construct fsl_construct DEC_N_MAX 512 SCH_DEPTH 384
FSL_RUN_construct_n1024 := fsl_construct fsl_construct DEC_N_MAX 1024 SCH_DEPTH 384
FSL_RUN_ratercv_n1024   := fsl_ue fsl_ratercv ENGINES 1 DEC_N_MAX 1024 DEC_UPLINK 1 ENGINE_W 1 CH_AW 6
FSL_RUN_dec_n32_l2      := fsl_dec fsl_dec DEC_N_MAX 32 LIST_SIZE 2
FSL_RUN_enc_crc         := fsl_enc_front fsl_enc_crc
FSL_RUN_enc_xform       := fsl_enc_front fsl_enc_xform
FSL_RUN_enc_rows        := fsl_enc_front fsl_enc_rows SLOTS 8 SLOT_W 3
FSL_RUN_enc_cache_store := fsl_enc_front fsl_enc_cache_store SLOTS 8 SLOT_W 3 USERS_W 2
FSL_RUN_enc_back_fill   := fsl_enc fsl_enc_back_fill
FSL_RUN_enc_back_select := fsl_enc fsl_enc_back_select
FSL_RUN_enc_back_uci    := fsl_enc fsl_enc_back_uci
FSL_RUN_enc_back_uci_read := fsl_enc fsl_enc_back_uci_read
FSL_RUN_enc_back_stream := fsl_enc fsl_enc_back_stream
FSL_RUN_sched_queue     := fsl_ue fsl_sched_queue
FSL_RUN_sched_admit     := fsl_ue fsl_sched_admit
FSL_RUN_sched_launch    := fsl_ue fsl_sched_launch
FSL_RUN_sched_latency_n256 := fsl_ue fsl_sched_latency DEC_N_MAX 256
FSL_RUN_sched_timer     := fsl_ue fsl_sched_timer CYCLE_W 32 N_STROBE 4 C_SCH 32
FSL_RUN_sched_parse     := fsl_ue fsl_sched_parse
FSL_RUN_sched_engine    := fsl_ue fsl_sched_engine CYCLE_W 32
FSL_RUN_sched_record_d8 := fsl_ue fsl_sched_record ENGINES 2 ENC_SOURCES 3 DEPTH 8
FSL_RUN_dec_seq_n512_l8 := fsl_dec fsl_dec_seq SCH_AW 9 SRAM_AW 3 BANKS 8 LM_AW 6 CH_WORD_AW 2
FSL_RUN_dec_chbuf_n256  := fsl_dec fsl_dec_chbuf DEC_N_MAX 256 CH_AW 4 WORD_AW 1
FSL_RUN_psum_l8_n64     := fsl_dec fsl_psum LIST_SIZE 8 DEC_N_MAX 64
FSL_RUN_ratercv_n256    := fsl_ue fsl_ratercv ENGINES 2 DEC_N_MAX 256 ENGINE_W 1 CH_AW 4
FSL_RUN_pe_node         := fsl_dec fsl_pe_node
FSL_RUN_pe_path_n1024   := fsl_dec fsl_pe_path DEC_N_MAX 1024 SRAM_AW 4
FSL_RUN_pe_cross_n32_l2 := fsl_dec fsl_pe_cross LIST_SIZE 2 DEC_N_MAX 32
FSL_RUN_pe_cross_n512_l4 := fsl_dec fsl_pe_cross LIST_SIZE 4 DEC_N_MAX 512
FSL_RUN                 = $(or $(FSL_RUN_$(FSL_UNIT)),$(error FSL_UNIT $(FSL_UNIT) is not a unit build))

export PLATFORM           = asap7
export DESIGN_NAME        = $(word 2,$(FSL_RUN))
export DESIGN_NICKNAME    = fsl_$(FSL_UNIT)
export VERILOG_FILES      = $(addprefix $(FSL_ROOT)/,$(shell sed -n 's|^\(rtl/.*\.v\)$$|\1|p' \
                              $(FSL_ROOT)/rtl/$(word 1,$(FSL_RUN)).f))
export VERILOG_INCLUDE_DIRS = $(FSL_ROOT)/rtl
export VERILOG_DEFINES    = -D FSL_ASAP7_MACROS
export VERILOG_TOP_PARAMS = $(wordlist 3,99,$(FSL_RUN))
export SDC_FILE           = $(FSL_ROOT)/syn/fsl.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     :=

# The reliability ROM (1,024 x 10 bits) is a constant table and becomes logic. make synth
# still refuses every writable array over 4,096 bits that is not behind a macro.
export SYNTH_MEMORY_MAX_BITS = 10240

# setup at the slow corner, hold at both
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# every macro the RAM wrappers can pick
FSL_MACROS = fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_64x256 fakeram7_128x64 \
             fakeram7_256x32 fakeram7_256x34 fakeram7_256x256 fakeram7_2048x39 \
             fakeram_32x46 fakeram_64x20 fakeram_64x22 fakeram_256x64 fakeram_256x128 \
             fakeram_512x8 fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS  = $(foreach macro,$(FSL_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(FSL_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY  = fake.*
# The macro placer leaves channels of twice the halo between macros, and a 2 um halo left
# slivers without rows, where fsl_llr_buf's cells could not be legalized. A 5 um halo keeps
# every channel at least 6 um of rows wide.
export MACRO_PLACE_HALO = 5 5

# worst slack, clock insertion delay per corner, hold buffers and unrouted nets, for make pnr
export POST_FINAL_REPORT_TCL = $(FSL_ROOT)/syn/pnr_final.tcl

# a larger die where the macros and their halos fill most of it
FSL_UTILIZATION_llr_buf     := 25
FSL_UTILIZATION_dma         := 20
FSL_UTILIZATION_ratercv_n1024 := 20
FSL_UTILIZATION_enc_cache_store := 20
FSL_UTILIZATION_sched_queue := 15
# The cross-path runs are sized by their ports (6,514 at L = 2, 12,964 at L = 4), not their
# cells. Pins two tracks apart on M4 and M5 take 0.096 um of edge each, so the die needs at
# least 160 and 320 um a side. At 1.5 % it is about 210 and 400 um for the cell areas that
# make synth-pe reports (647 and 2,372 um2).
# pe_cross_n512_l4 is left out of PNR_RUNS: pe_cross_n32_l2 took 21.8 GB in detailed
# routing, and a die 3.6 times larger would not fit a machine of 24 GB.
FSL_UTILIZATION_pe_cross_n32_l2 := 1.5
FSL_UTILIZATION_pe_cross_n512_l4 := 1.5
# The descriptor parser has 621 port bits and 80 um2 of cells.
FSL_UTILIZATION_sched_parse := 5
export CORE_UTILIZATION = $(or $(FSL_UTILIZATION_$(FSL_UNIT)),40)

# Hold is repaired at clock tree synthesis on placement parasitics, and after routing the
# worst hold path of sched_launch (an admit_e input to a macro's data pin, which needs 50 ps
# of hold) was left at -3.1 ps at BC. Such a run repairs with a margin.
FSL_HOLD_MARGIN_sched_launch := 20
export HOLD_SLACK_MARGIN = $(or $(FSL_HOLD_MARGIN_$(FSL_UNIT)),0)
export PLACE_DENSITY    = 0.60
