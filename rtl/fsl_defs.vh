`ifndef FSL_DEFS_VH
`define FSL_DEFS_VH

// llr and metric formats
`define FSL_LLR_IN_W        6
`define FSL_LLR_W           8
`define FSL_LLR_MAX         127
`define FSL_PM_W            12
`define FSL_PM_MAX          4095
`define FSL_PEN_W           14

// engine geometry
`define FSL_PE_COUNT        64
`define FSL_NODE_LOG_MAX    6
`define FSL_SRAM_STAGE_LOG  7
`define FSL_CH_BEAT_LLRS    16
`define FSL_FOLD_LEAVES     8

// code limits
`define FSL_N_LOG_MIN       5
`define FSL_N_LOG_MAX       10
`define FSL_N_LOG_W         4
`define FSL_A_W             8
`define FSL_A_MAX           192
`define FSL_K_MAX           200
`define FSL_K_W             8
`define FSL_E_W             14
`define FSL_E_MAX           8192
`define FSL_CRC_MAX         24
`define FSL_PC_STATE_W      5
`define FSL_RNTI_W          16
`define FSL_RNTI_COUNT      4
`define FSL_RNTI_IDX_W      2
`define FSL_CIDX_W          8
`define FSL_LEAF_W          10

// job modes
`define FSL_MODE_W          2
`define FSL_MODE_DCI        2'd0
`define FSL_MODE_BCH        2'd1
`define FSL_MODE_UCI        2'd2
`define FSL_MODE_RAW        2'd3

// leaf types
`define FSL_LEAF_TYPE_W     3
`define FSL_LEAF_FROZEN     3'd0
`define FSL_LEAF_PAYLOAD    3'd1
`define FSL_LEAF_CRC        3'd2
`define FSL_LEAF_CRC_MASKED 3'd3
`define FSL_LEAF_PC         3'd4
`define FSL_LMAP_W          11

// schedule instruction word
`define FSL_INSTR_W         32
`define FSL_OP_W            4
`define FSL_OP_F            4'd0
`define FSL_OP_G            4'd1
`define FSL_OP_C            4'd2
`define FSL_OP_R0           4'd3
`define FSL_OP_REP          4'd4
`define FSL_OP_R1           4'd5
`define FSL_OP_SPC          4'd6
`define FSL_OP_LEAF         4'd7
`define FSL_OP_PC           4'd8
`define FSL_OP_END          4'd15
`define FSL_INSTR_OP        3:0
`define FSL_INSTR_STAGE     7:4
`define FSL_INSTR_LEAF      17:8
`define FSL_INSTR_LTYPE     20:18
`define FSL_INSTR_CIDX      28:21

// instruction costs in cycles
`define FSL_COST_INIT       1
`define FSL_COST_FG_FIXED   2
`define FSL_COST_SRAM_BEAT  3
`define FSL_COST_C          1
`define FSL_COST_R0         3
`define FSL_COST_PC         3
`define FSL_COST_SPLIT      4
`define FSL_COST_LEAF_PRE   1
`define FSL_COST_REP_PRE    2
`define FSL_COST_R1_PRE     1
`define FSL_COST_SPC_PRE    3
`define FSL_COST_FOLD_FIXED 1
`define FSL_SEL_LAT         2
`define FSL_UPD_LAT         2

// job status codes
`define FSL_STATUS_W              4
`define FSL_STATUS_FOUND          4'd0
`define FSL_STATUS_NOT_FOUND      4'd1
`define FSL_STATUS_DEADLINE       4'd2
`define FSL_STATUS_LATE           4'd3
`define FSL_STATUS_BAD_DESCRIPTOR 4'd4
`define FSL_STATUS_UNSUPPORTED    4'd5
`define FSL_STATUS_INPUT_MISSING  4'd6
`define FSL_STATUS_INPUT_ERROR    4'd7
`define FSL_STATUS_DONE           4'd8
`define FSL_STATUS_BUS_ERROR      4'd9

// record byte 0: status in [3:0], encode kind in [4]
`define FSL_REC_KIND_BIT 4

`endif
