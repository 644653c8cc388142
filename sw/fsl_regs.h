#ifndef FSL_REGS_H
#define FSL_REGS_H

/* register offsets */
#define FSL_REG_ID                0x000u
#define FSL_REG_BUILD             0x004u
#define FSL_REG_CTRL              0x008u
#define FSL_REG_STATUS            0x00Cu
#define FSL_REG_ERROR             0x010u
#define FSL_REG_IRQ_STATUS        0x014u
#define FSL_REG_IRQ_ENABLE        0x018u
#define FSL_REG_IRQ_COUNT         0x01Cu
#define FSL_REG_IRQ_TIMEOUT       0x020u
#define FSL_REG_CREDITS           0x024u
#define FSL_REG_CPL_FREE          0x028u
#define FSL_REG_OCC_RELEASE       0x0A0u
#define FSL_REG_OCC_WATERMARK     0x0A4u
#define FSL_REG_OCC_DROPS         0x0A8u
#define FSL_REG_OCC_STATUS        0x0ACu
#define FSL_REG_OCC_SEQ           0x0B0u
#define FSL_REG_SLOT_TIME         0x0C0u
#define FSL_REG_STROBE_CYCLE      0x0C4u
#define FSL_REG_CYCLE             0x0C8u

/* ring register blocks */
#define FSL_RING_DEC              0x040u
#define FSL_RING_ENC              0x060u
#define FSL_RING_CPL              0x080u
#define FSL_RING_BASE_LO          0x00u
#define FSL_RING_BASE_HI          0x04u
#define FSL_RING_SIZE             0x08u
#define FSL_RING_PROD             0x0Cu
#define FSL_RING_CONS             0x10u

#define FSL_REG_DEC_BASE_LO       (FSL_RING_DEC + FSL_RING_BASE_LO)
#define FSL_REG_DEC_BASE_HI       (FSL_RING_DEC + FSL_RING_BASE_HI)
#define FSL_REG_DEC_SIZE          (FSL_RING_DEC + FSL_RING_SIZE)
#define FSL_REG_DEC_PROD          (FSL_RING_DEC + FSL_RING_PROD)
#define FSL_REG_DEC_CONS          (FSL_RING_DEC + FSL_RING_CONS)
#define FSL_REG_ENC_BASE_LO       (FSL_RING_ENC + FSL_RING_BASE_LO)
#define FSL_REG_ENC_BASE_HI       (FSL_RING_ENC + FSL_RING_BASE_HI)
#define FSL_REG_ENC_SIZE          (FSL_RING_ENC + FSL_RING_SIZE)
#define FSL_REG_ENC_PROD          (FSL_RING_ENC + FSL_RING_PROD)
#define FSL_REG_ENC_CONS          (FSL_RING_ENC + FSL_RING_CONS)
#define FSL_REG_CPL_BASE_LO       (FSL_RING_CPL + FSL_RING_BASE_LO)
#define FSL_REG_CPL_BASE_HI       (FSL_RING_CPL + FSL_RING_BASE_HI)
#define FSL_REG_CPL_SIZE          (FSL_RING_CPL + FSL_RING_SIZE)
#define FSL_REG_CPL_PROD          (FSL_RING_CPL + FSL_RING_PROD)
#define FSL_REG_CPL_CONS          (FSL_RING_CPL + FSL_RING_CONS)

/* reset values */
#define FSL_ID_VALUE              0x46530100u
#define FSL_BUILD_UE              0x00080902u
#define FSL_BUILD_GNB             0x01080A01u
#define FSL_CREDITS_RESET         0x10401040u
#define FSL_IRQ_COUNT_RESET       1u

/* ID */
#define FSL_ID_MAGIC_SHIFT        16
#define FSL_ID_MAGIC_MASK         0xFFFF0000u
#define FSL_ID_MAJOR_SHIFT        8
#define FSL_ID_MAJOR_MASK         0x0000FF00u
#define FSL_ID_MINOR_SHIFT        0
#define FSL_ID_MINOR_MASK         0x000000FFu

/* BUILD */
#define FSL_BUILD_ENGINES_SHIFT   0
#define FSL_BUILD_ENGINES_MASK    0x000000FFu
#define FSL_BUILD_N_LOG_MAX_SHIFT 8
#define FSL_BUILD_N_LOG_MAX_MASK  0x0000FF00u
#define FSL_BUILD_LIST_SIZE_SHIFT 16
#define FSL_BUILD_LIST_SIZE_MASK  0x00FF0000u
#define FSL_BUILD_UPLINK          (1u << 24)

/* CTRL */
#define FSL_CTRL_DEC_EN           (1u << 0)
#define FSL_CTRL_ENC_EN           (1u << 1)
#define FSL_CTRL_CPL_EN           (1u << 2)

/* STATUS */
#define FSL_STAT_DEC_HALTED       (1u << 0)
#define FSL_STAT_ENC_HALTED       (1u << 1)
#define FSL_STAT_DEC_BUSY         (1u << 2)
#define FSL_STAT_ENC_BUSY         (1u << 3)
#define FSL_STAT_CPL_BUSY         (1u << 4)
#define FSL_STAT_STROBE_SEEN      (1u << 5)

/* ERROR, sticky, write one to clear */
#define FSL_ERROR_DEC_FETCH       (1u << 0)
#define FSL_ERROR_ENC_FETCH       (1u << 1)
#define FSL_ERROR_RECORD_WRITE    (1u << 2)
#define FSL_ERROR_DOORBELL        (1u << 3)
#define FSL_ERROR_LLR_OVERFLOW    (1u << 4)
#define FSL_ERROR_TIMING          (1u << 5)
#define FSL_ERROR_ALL             0x0000003Fu

/* IRQ_STATUS and IRQ_ENABLE */
#define FSL_IRQ_CPL               (1u << 0)
#define FSL_IRQ_ERR               (1u << 1)

/* IRQ_COUNT and IRQ_TIMEOUT */
#define FSL_IRQ_COUNT_MASK        0x0000FFFFu
#define FSL_IRQ_TIMEOUT_MASK      0x0000FFFFu

/* CREDITS */
#define FSL_CREDITS_DEC_QUEUE_SHIFT   0
#define FSL_CREDITS_DEC_QUEUE_MASK    0x000000FFu
#define FSL_CREDITS_ENC_QUEUE_SHIFT   8
#define FSL_CREDITS_ENC_QUEUE_MASK    0x0000FF00u
#define FSL_CREDITS_DEC_RESULT_SHIFT  16
#define FSL_CREDITS_DEC_RESULT_MASK   0x00FF0000u
#define FSL_CREDITS_ENC_RESULT_SHIFT  24
#define FSL_CREDITS_ENC_RESULT_MASK   0xFF000000u
#define FSL_CPL_FREE_MASK             0x0000FFFFu

/* ring registers */
#define FSL_RING_BASE_LO_MASK     0xFFFFFFC0u
#define FSL_RING_SIZE_MASK        0x0000000Fu
#define FSL_RING_SIZE_LOG_MAX     15
#define FSL_RING_INDEX_MASK       0x0000FFFFu
#define FSL_RING_ENTRY_BYTES      64u

/* occasion registers */
#define FSL_OCC_SEQ_MASK          0x0000FFFFu
#define FSL_OCC_WATERMARK_VALID   (1u << 31)
#define FSL_OCC_SEQ_BUF0_SHIFT    0
#define FSL_OCC_SEQ_BUF1_SHIFT    16
#define FSL_OCC_STATUS_SHIFT(b)   (4 * (b))
#define FSL_OCC_STATUS_HELD       (1u << 0)
#define FSL_OCC_STATUS_COMPLETE   (1u << 1)
#define FSL_OCC_STATUS_BAD        (1u << 2)

/* sizes */
#define FSL_DEC_QUEUE_ENTRIES     64u
#define FSL_ENC_QUEUE_ENTRIES     16u
#define FSL_DEC_RESULT_CREDITS    64u
#define FSL_ENC_RESULT_CREDITS    16u
#define FSL_READS_OUTSTANDING     8u
#define FSL_WRITES_OUTSTANDING    4u
#define FSL_OCC_BUFFERS           2u
#define FSL_OCC_BUFFER_LLRS       16384u
#define FSL_LLRS_PER_BEAT         16u
#define FSL_LLRS_PER_REG          18u
#define FSL_LLRS_PER_CCE          108u
#define FSL_ENC_BITS_PER_BEAT     64u
#define FSL_PAYLOAD_BITS_MAX      192u
#define FSL_PAYLOAD_READ_BYTES    32u
#define FSL_BUDGET_MAX            0x3FFFFFFFu

/* job status codes */
#define FSL_STATUS_FOUND          0u
#define FSL_STATUS_NOT_FOUND      1u
#define FSL_STATUS_DEADLINE       2u
#define FSL_STATUS_LATE           3u
#define FSL_STATUS_BAD_DESCRIPTOR 4u
#define FSL_STATUS_UNSUPPORTED    5u
#define FSL_STATUS_INPUT_MISSING  6u
#define FSL_STATUS_INPUT_ERROR    7u
#define FSL_STATUS_DONE           8u
#define FSL_STATUS_BUS_ERROR      9u

/* modes and opcodes */
#define FSL_MODE_DCI              0u
#define FSL_MODE_BCH              1u
#define FSL_MODE_UCI              2u
#define FSL_OPCODE_DECODE         0x01u
#define FSL_OPCODE_ENCODE         0x02u

/* decode descriptor */
#define FSL_DESC_BYTES                64u
#define FSL_DDESC_CTRL                0x00u
#define FSL_DDESC_OPCODE_SHIFT        0
#define FSL_DDESC_OPCODE_MASK         0x000000FFu
#define FSL_DDESC_MODE_SHIFT          8
#define FSL_DDESC_MODE_MASK           0x00000300u
#define FSL_DDESC_LAST_OF_OCCASION    (1u << 10)
#define FSL_DDESC_DESCRAMBLE          (1u << 11)
#define FSL_DDESC_PDCCH               (1u << 12)
#define FSL_DDESC_TAG_SHIFT           16
#define FSL_DDESC_TAG_MASK            0xFFFF0000u
#define FSL_DDESC_CODE                0x04u
#define FSL_DDESC_A_SHIFT             0
#define FSL_DDESC_A_MASK              0x000000FFu
#define FSL_DDESC_E_SHIFT             8
#define FSL_DDESC_E_MASK              0x003FFF00u
#define FSL_DDESC_START               0x08u
#define FSL_DDESC_BUDGET              0x0Cu
#define FSL_DDESC_BUDGET_MASK         0x3FFFFFFFu
#define FSL_DDESC_OCC                 0x10u
#define FSL_DDESC_OCCASION_SHIFT      0
#define FSL_DDESC_OCCASION_MASK       0x0000FFFFu
#define FSL_DDESC_RNTI_COUNT_SHIFT    16
#define FSL_DDESC_RNTI_COUNT_MASK     0x00070000u
#define FSL_DDESC_LLR_OFFSET          0x14u
#define FSL_DDESC_LLR_OFFSET_MASK     0x00003FFFu
#define FSL_DDESC_CCE                 0x18u
#define FSL_DDESC_FIRST_CCE_SHIFT     0
#define FSL_DDESC_FIRST_CCE_MASK      0x000000FFu
#define FSL_DDESC_CORESET_CCES_SHIFT  8
#define FSL_DDESC_CORESET_CCES_MASK   0x0000FF00u
#define FSL_DDESC_AL_LOG2_SHIFT       16
#define FSL_DDESC_AL_LOG2_MASK        0x00070000u
#define FSL_DDESC_DURATION_SHIFT      20
#define FSL_DDESC_DURATION_MASK       0x00300000u
#define FSL_DDESC_INTERLEAVED         (1u << 22)
#define FSL_DDESC_BUNDLE_SHIFT        24
#define FSL_DDESC_BUNDLE_MASK         0x03000000u
#define FSL_DDESC_IL_SIZE_SHIFT       26
#define FSL_DDESC_IL_SIZE_MASK        0x0C000000u
#define FSL_DDESC_SHIFT_INDEX         0x1Cu
#define FSL_DDESC_SHIFT_INDEX_MASK    0x000001FFu
#define FSL_DDESC_C_INIT              0x20u
#define FSL_DDESC_C_INIT_MASK         0x7FFFFFFFu
#define FSL_DDESC_RNTI01              0x24u
#define FSL_DDESC_RNTI23              0x28u
#define FSL_DDESC_RNTI_LOW_SHIFT      0
#define FSL_DDESC_RNTI_HIGH_SHIFT     16
#define FSL_DDESC_RNTI_MASK           0x0000FFFFu

/* REG bundle and interleaver size codes */
#define FSL_PDCCH_SIZE_2              0u
#define FSL_PDCCH_SIZE_3              1u
#define FSL_PDCCH_SIZE_6              2u

/* encode descriptor */
#define FSL_EDESC_CTRL                0x00u
#define FSL_EDESC_OPCODE_SHIFT        0
#define FSL_EDESC_OPCODE_MASK         0x000000FFu
#define FSL_EDESC_MODE_SHIFT          8
#define FSL_EDESC_MODE_MASK           0x00000300u
#define FSL_EDESC_TAG_SHIFT           16
#define FSL_EDESC_TAG_MASK            0xFFFF0000u
#define FSL_EDESC_CODE                0x04u
#define FSL_EDESC_A_SHIFT             0
#define FSL_EDESC_A_MASK              0x000000FFu
#define FSL_EDESC_E_SHIFT             8
#define FSL_EDESC_E_MASK              0x003FFF00u
#define FSL_EDESC_START               0x08u
#define FSL_EDESC_LATEST_START        0x0Cu
#define FSL_EDESC_LATEST_START_MASK   0x3FFFFFFFu
#define FSL_EDESC_PAYLOAD_LO          0x10u
#define FSL_EDESC_PAYLOAD_HI          0x14u
#define FSL_EDESC_PAYLOAD_ALIGN       32u
#define FSL_EDESC_RNTI                0x18u
#define FSL_EDESC_RNTI_MASK           0x0000FFFFu

/* record */
#define FSL_RECORD_BYTES              64u
#define FSL_REC_HEAD                  0x00u
#define FSL_REC_STATUS_SHIFT          0
#define FSL_REC_STATUS_MASK           0x0000000Fu
#define FSL_REC_KIND_ENCODE           (1u << 4)
#define FSL_REC_CRC_OK                (1u << 5)
#define FSL_REC_RNTI_INDEX_SHIFT      6
#define FSL_REC_RNTI_INDEX_MASK       0x000000C0u
#define FSL_REC_ENGINE_SHIFT          8
#define FSL_REC_ENGINE_MASK           0x00000300u
#define FSL_REC_TAG_SHIFT             16
#define FSL_REC_TAG_MASK              0xFFFF0000u
#define FSL_REC_METRIC                0x04u
#define FSL_REC_METRIC_MASK           0x00000FFFu
#define FSL_REC_TICK_SLOT             0x08u
#define FSL_REC_PREDICTED             0x0Cu
#define FSL_REC_OBSERVED              0x10u
#define FSL_REC_DONE_SLOT             0x14u
#define FSL_REC_START_OFFSET          0x18u
#define FSL_REC_PAYLOAD               0x20u
#define FSL_REC_PAYLOAD_BYTES         24u

/* admission timing in cycles */
#define FSL_C_ADM                     4u
#define FSL_D_ADM                     4u
#define FSL_COST_INIT                 1u
#define FSL_COST_FG_FIXED             2u
#define FSL_COST_SRAM_BEAT            3u
#define FSL_COST_C                    1u
#define FSL_COST_R0                   3u
#define FSL_COST_PC                   3u
#define FSL_COST_SPLIT                4u
#define FSL_COST_LEAF_PRE             1u
#define FSL_COST_REP_PRE              2u
#define FSL_COST_R1_PRE               1u
#define FSL_COST_SPC_PRE              3u
#define FSL_COST_FOLD_FIXED           1u
#define FSL_FOLD_LEAVES               8u
#define FSL_PE_COUNT                  64u
#define FSL_NODE_LOG_MAX              6u
#define FSL_SRAM_STAGE_LOG            7u
#define FSL_T_OUT_FIXED               6u
#define FSL_T_OUT_BITS_PER_CYCLE      8u

/* load durations in cycles */
#define FSL_T_CRC_FIXED               26u
#define FSL_T_CONS_FIXED              151u
#define FSL_T_CONS_LEAVES_PER_CYCLE   8u
#define FSL_T_RR_FIXED                10u
#define FSL_T_RR_LLRS_PER_CYCLE       16u
#define FSL_T_RR_WALK_MIN             32u
#define FSL_T_RR_REG_CYCLES_PER_CCE   12u
#define FSL_T_RR_BUNDLE_ORDER         64u

#endif
