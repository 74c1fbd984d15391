/* Popayan-BB registers, commands and ring records as seen by software */
#ifndef PPY_REGS_H
#define PPY_REGS_H

/* Register offsets */
#define PPY_ID                   0x0000u
#define PPY_VERSION              0x0004u
#define PPY_PARAMS               0x0008u
#define PPY_CTRL                 0x0010u
#define PPY_STATUS               0x0014u
#define PPY_SAMPLE_TIME_LO       0x0018u
#define PPY_SAMPLE_TIME_HI       0x001Cu
#define PPY_IRQ_STATUS           0x0020u
#define PPY_IRQ_MASK             0x0024u
#define PPY_CMD_ARG(n)           (0x0030u + 4u * (n))
#define PPY_CMD_PUSH             0x0048u
#define PPY_CMD_STATUS           0x004Cu
#define PPY_RING_BASE_LO         0x0060u
#define PPY_RING_BASE_HI         0x0064u
#define PPY_RING_SIZE_LOG2       0x0068u
#define PPY_RING_DONE            0x006Cu
#define PPY_RING_READ            0x0070u
#define PPY_RING_WATERMARK       0x0074u
#define PPY_DROP_COUNT           0x0078u
#define PPY_RING_CTRL            0x007Cu
#define PPY_SNAP_THRESHOLD       0x0080u
#define PPY_BLOCK_CLOCKS         0x0088u
#define PPY_CODE_ADDR            0x0090u
#define PPY_CODE_DATA_LO         0x0094u
#define PPY_CODE_DATA_HI         0x0098u
#define PPY_BOC_MASK_LO          0x00A0u
#define PPY_BOC_MASK_HI          0x00A4u
#define PPY_DESC_CFG(n)          (0x0100u + 32u * (n))
#define PPY_DESC_CHIP_RATE(n)    (0x0104u + 32u * (n))
#define PPY_DESC_IF(n)           (0x0108u + 32u * (n))
#define PPY_DESC_RATIO(n)        (0x010Cu + 32u * (n))
#define PPY_DESC_SUBCARRIER(n)   (0x0110u + 32u * (n))

#define PPY_NUM_CMD_ARGS         6u
#define PPY_NUM_DESCRIPTORS      8u

/* Fixed values */
#define PPY_ID_VALUE             0x50505942u
#define PPY_VERSION_VALUE        0x00010000u

/* PARAMS */
#define PPY_PARAMS_NUM_CHANNELS_SHIFT   0
#define PPY_PARAMS_NUM_CHANNELS_MASK    0x000000FFu
#define PPY_PARAMS_NUM_LANES_SHIFT      8
#define PPY_PARAMS_NUM_LANES_MASK       0x00FFFF00u

/* CTRL */
#define PPY_CTRL_TWO_BIT                (1u << 0)
#define PPY_CTRL_UPDATE_RECORDS         (1u << 1)

/* STATUS */
#define PPY_STATUS_QUEUE_OVERFLOW       (1u << 0)
#define PPY_STATUS_WRITE_ERROR          (1u << 1)
#define PPY_STATUS_WRITER_RUNNING       (1u << 2)
#define PPY_STATUS_SNAPSHOT_VALID       (1u << 3)

/* SAMPLE_TIME_HI */
#define PPY_SAMPLE_TIME_HI_MASK         0x0000FFFFu

/* IRQ_STATUS and IRQ_MASK */
#define PPY_IRQ_RING_WATERMARK          (1u << 0)
#define PPY_IRQ_CMD_REJECTED            (1u << 1)
#define PPY_IRQ_QUEUE_OVERFLOW          (1u << 2)
#define PPY_IRQ_WRITE_ERROR             (1u << 3)
#define PPY_IRQ_RECORD_DROP             (1u << 4)
#define PPY_IRQ_ACQ_DONE                (1u << 5)
#define PPY_IRQ_SYNC_DONE               (1u << 6)
#define PPY_IRQ_ALL                     0x0000007Fu

/* CMD_PUSH and CMD_STATUS */
#define PPY_CMD_PUSH_OPCODE_MASK        0x000000FFu
#define PPY_CMD_STATUS_LEVEL_SHIFT      0
#define PPY_CMD_STATUS_LEVEL_MASK       0x0000001Fu
#define PPY_CMD_STATUS_LAST_ID_SHIFT    16
#define PPY_CMD_STATUS_LAST_ID_MASK     0xFFFF0000u
#define PPY_CMD_QUEUE_DEPTH             16u

/* Ring */
#define PPY_RING_BASE_LO_MASK           0xFFFFFFC0u
#define PPY_RING_BASE_HI_MASK           0x000000FFu
#define PPY_RING_SIZE_LOG2_MASK         0x0000001Fu
#define PPY_RING_SIZE_LOG2_MIN          4u
#define PPY_RING_SIZE_LOG2_MAX          20u
#define PPY_RING_CTRL_ENABLE            (1u << 0)
#define PPY_RECORD_BYTES                64u

/* BLOCK_CLOCKS */
#define PPY_BLOCK_CLOCKS_LAST_MASK      0x00003FFFu
#define PPY_BLOCK_CLOCKS_LAST_SHIFT     0u
#define PPY_BLOCK_CLOCKS_MAX_MASK       0x3FFF0000u
#define PPY_BLOCK_CLOCKS_MAX_SHIFT      16u

/* SNAP_THRESHOLD */
#define PPY_SNAP_THRESHOLD_MASK         0x0000FFFFu

/* CODE_ADDR */
#define PPY_CODE_ADDR_WORD_SHIFT        0
#define PPY_CODE_ADDR_WORD_MASK         0x00001FFFu
#define PPY_CODE_ADDR_SECONDARY         (1u << 16)

/* BOC_MASK_HI */
#define PPY_BOC_MASK_HI_BIT32           (1u << 0)

/* DESC_CFG */
#define PPY_DESC_CFG_SPC_SHIFT          0
#define PPY_DESC_CFG_SPC_MASK           0x0000003Fu
#define PPY_DESC_CFG_MOD_SHIFT          8
#define PPY_DESC_CFG_MOD_MASK           0x00000300u
#define PPY_DESC_CFG_PILOT              (1u << 12)
#define PPY_MOD_BPSK                    0u
#define PPY_MOD_BOC11                   1u
#define PPY_MOD_TMBOC                   2u

/* Opcodes */
#define PPY_OP_ACQ                      0x01u
#define PPY_OP_ABORT                    0x02u
#define PPY_OP_TRK                      0x03u
#define PPY_OP_SYNC                     0x04u
#define PPY_OP_RECFG                    0x05u
#define PPY_OP_STOP                     0x06u
#define PPY_OP_LATCH                    0x07u

/* Argument fields common to TRK, RECFG and SYNC */
#define PPY_ARG0_CHANNEL_SHIFT          0
#define PPY_ARG0_CHANNEL_MASK           0x0000003Fu
#define PPY_ARG1_EARLY_SHIFT            16
#define PPY_ARG1_EARLY_MASK             0x001F0000u
#define PPY_ARG1_VERY_EARLY_SHIFT       24
#define PPY_ARG1_VERY_EARLY_MASK        0x1F000000u
#define PPY_ARG5_TCOH_SHIFT             0
#define PPY_ARG5_TCOH_MASK              0x000000FFu
#define PPY_ARG5_PLL_BW_SHIFT           8
#define PPY_ARG5_PLL_BW_MASK            0x0000FF00u
#define PPY_ARG5_FLL_BW_SHIFT           16
#define PPY_ARG5_FLL_BW_MASK            0x00FF0000u
#define PPY_ARG5_DLL_BW_SHIFT           24
#define PPY_ARG5_DLL_BW_MASK            0xFF000000u

/* TRK */
#define PPY_TRK_ARG0_DESC_SHIFT         8
#define PPY_TRK_ARG0_DESC_MASK          0x00000700u
#define PPY_TRK_ARG0_FROM_ACQ           (1u << 11)
#define PPY_TRK_ARG0_CODE_SLOT_SHIFT    16
#define PPY_TRK_ARG0_CODE_SLOT_MASK     0x00FF0000u
#define PPY_TRK_ARG1_CODE_LEN_SHIFT     0
#define PPY_TRK_ARG1_CODE_LEN_MASK      0x00003FFFu
#define PPY_TRK_ARG2_CHIP_SHIFT         18
#define PPY_TRK_ARG2_CHIP_MASK          0xFFFC0000u
#define PPY_TRK_ARG2_FRAC_SHIFT         0
#define PPY_TRK_ARG2_FRAC_MASK          0x0003FFFFu
#define PPY_TRK_ARG2_TAG_SHIFT          0
#define PPY_TRK_ARG2_TAG_MASK           0x0000FFFFu
#define PPY_TRK_ARG2_PEAK_SHIFT         16
#define PPY_TRK_ARG2_PEAK_MASK          0x00030000u

/* RECFG */
#define PPY_RECFG_ARG0_AT_SEC_EPOCH     (1u << 8)

/* LATCH: bit c of {ARG1[15:0], ARG0} selects channel c */
#define PPY_LATCH_ARG1_MASK             0x0000FFFFu

/* ACQ */
#define PPY_ACQ_ARG0_TAG_SHIFT          0
#define PPY_ACQ_ARG0_TAG_MASK           0x0000FFFFu
#define PPY_ACQ_ARG0_DESC_SHIFT         16
#define PPY_ACQ_ARG0_DESC_MASK          0x00070000u
#define PPY_ACQ_ARG0_CODE_SLOT_SHIFT    20
#define PPY_ACQ_ARG0_CODE_SLOT_MASK     0x0FF00000u
#define PPY_ACQ_ARG0_SPC_SHIFT          28
#define PPY_ACQ_ARG0_SPC_MASK           0x30000000u
#define PPY_ACQ_ARG0_FOLD_SHIFT         30
#define PPY_ACQ_ARG0_FOLD_MASK          0xC0000000u
#define PPY_ACQ_ARG1_CODE_LEN_SHIFT     0
#define PPY_ACQ_ARG1_CODE_LEN_MASK      0x00003FFFu
#define PPY_ACQ_ARG1_NNC_SHIFT          16
#define PPY_ACQ_ARG1_NNC_MASK           0x00FF0000u
#define PPY_ACQ_ARG1_TCOH_SHIFT         24
#define PPY_ACQ_ARG1_TCOH_MASK          0xFF000000u
#define PPY_ACQ_ARG4_BINS_SHIFT         0
#define PPY_ACQ_ARG4_BINS_MASK          0x000000FFu
#define PPY_ACQ_ARG4_SIDEBAND           (1u << 8)
#define PPY_ACQ_ARG4_REUSE_SNAPSHOT     (1u << 9)
#define PPY_ACQ_ARG4_WINDOW_ENABLE      (1u << 10)
#define PPY_ACQ_ARG5_WINDOW_START_SHIFT 0
#define PPY_ACQ_ARG5_WINDOW_START_MASK  0x00003FFFu
#define PPY_ACQ_ARG5_WINDOW_LEN_SHIFT   16
#define PPY_ACQ_ARG5_WINDOW_LEN_MASK    0x3FFF0000u

/* SYNC */
#define PPY_SYNC_ARG1_SEC_SLOT_SHIFT    0
#define PPY_SYNC_ARG1_SEC_SLOT_MASK     0x000003FFu
#define PPY_SYNC_ARG1_SEC_LEN_SHIFT     16
#define PPY_SYNC_ARG1_SEC_LEN_MASK      0x07FF0000u
#define PPY_SYNC_ARG1_K_SHIFT           28
#define PPY_SYNC_ARG1_K_MASK            0x70000000u

/* ACK statuses */
#define PPY_ACK_OK                      0x00u
#define PPY_ACK_OK_REPLACED             0x01u
#define PPY_ACK_BAD_OPCODE              0x10u
#define PPY_ACK_BAD_CHANNEL             0x11u
#define PPY_ACK_BAD_DESCRIPTOR          0x12u
#define PPY_ACK_BAD_CODE                0x13u
#define PPY_ACK_BAD_TCOH                0x14u
#define PPY_ACK_BAD_BANDWIDTH           0x15u
#define PPY_ACK_BAD_SPACING             0x16u
#define PPY_ACK_BAD_REF_TIME            0x17u
#define PPY_ACK_BAD_STATE               0x18u
#define PPY_ACK_NOT_WIPED               0x19u
#define PPY_ACK_TAG_NOT_FOUND           0x1Au
#define PPY_ACK_BUSY                    0x1Bu
#define PPY_ACK_SYNC_TCOH               0x1Cu
#define PPY_ACK_BAD_RATE                0x1Du
#define PPY_ACK_ABORTED                 0x1Eu
#define PPY_ACK_CAPTURE_ERROR           0x1Fu
#define PPY_ACK_UNSUPPORTED             0x20u
#define PPY_ACK_BAD_SEARCH              0x21u

/* Record types */
#define PPY_REC_ACK                     0x01u
#define PPY_REC_DUMP                    0x02u
#define PPY_REC_UPDATE                  0x03u
#define PPY_REC_SWAP                    0x04u
#define PPY_REC_LATCH                   0x05u
#define PPY_REC_OVERFLOW                0x06u
#define PPY_REC_ACQ                     0x07u
#define PPY_REC_SYNC                    0x08u

/* Record header, as 64-bit beats of the 64-byte record */
#define PPY_REC_TYPE_SHIFT              0
#define PPY_REC_TYPE_MASK               0x00000000000000FFull
#define PPY_REC_CHANNEL_SHIFT           8
#define PPY_REC_CHANNEL_MASK            0x000000000000FF00ull
#define PPY_REC_GENERATION_SHIFT        16
#define PPY_REC_GENERATION_MASK         0x00000000FFFF0000ull
#define PPY_REC_SEQ_SHIFT               32
#define PPY_REC_SEQ_MASK                0xFFFFFFFF00000000ull
#define PPY_REC_TIME_SHIFT              0
#define PPY_REC_TIME_MASK               0x0000FFFFFFFFFFFFull
#define PPY_REC_FLAGS_SHIFT             48
#define PPY_REC_FLAGS_MASK              0xFFFF000000000000ull
#define PPY_REC_FLAG_FIRST_OF_GEN       (1u << 0)
#define PPY_REC_FLAG_TRUNCATED          (1u << 1)
#define PPY_REC_FLAG_GAP                (1u << 2)
#define PPY_REC_FLAG_WIPED              (1u << 3)
#define PPY_REC_FLAG_FIRST_OF_TASK      (1u << 4)
#define PPY_REC_FLAG_LOOP_SKIPPED       (1u << 5)

/* ACK payload: beat 2 and beat 3 */
#define PPY_ACK_B2_CMD_ID_SHIFT         0
#define PPY_ACK_B2_CMD_ID_MASK          0x000000000000FFFFull
#define PPY_ACK_B2_OPCODE_SHIFT         16
#define PPY_ACK_B2_OPCODE_MASK          0x0000000000FF0000ull
#define PPY_ACK_B2_STATUS_SHIFT         24
#define PPY_ACK_B2_STATUS_MASK          0x00000000FF000000ull
#define PPY_ACK_B2_DETAIL_SHIFT         32
#define PPY_ACK_B2_DETAIL_MASK          0x0000FFFF00000000ull
#define PPY_ACK_B3_START_BLOCK_MASK     0x0000003FFFFFFFFFull

/* DUMP payload: beats 2 to 6 hold the taps, beat 7 the NCO words */
#define PPY_DUMP_BEAT_VE                2
#define PPY_DUMP_BEAT_E                 3
#define PPY_DUMP_BEAT_P                 4
#define PPY_DUMP_BEAT_L                 5
#define PPY_DUMP_BEAT_VL                6
#define PPY_DUMP_BEAT_NCO               7
#define PPY_DUMP_I_SHIFT                0
#define PPY_DUMP_Q_SHIFT                32
#define PPY_DUMP_CARRIER_SHIFT          0
#define PPY_DUMP_CODE_RATE_SHIFT        32

/* UPDATE payload */
#define PPY_UPDATE_BEAT_NCO             2
#define PPY_UPDATE_BEAT_PLL_FLL         3
#define PPY_UPDATE_BEAT_DLL             4
#define PPY_UPDATE_BEAT_BLOCK           5
#define PPY_UPDATE_CARRIER_SHIFT        0
#define PPY_UPDATE_CODE_RATE_SHIFT      32
#define PPY_UPDATE_PLL_SHIFT            0
#define PPY_UPDATE_FLL_SHIFT            32
#define PPY_UPDATE_DLL_SHIFT            0
#define PPY_UPDATE_BLOCK_MASK           0x0000003FFFFFFFFFull

/* SWAP payload, beat 2 */
#define PPY_SWAP_VERSION_MASK           0x000000000000000Full
#define PPY_SWAP_AT_SEC_EPOCH           (1ull << 4)

/* LATCH payload */
#define PPY_LATCH_BEAT_CARRIER          2
#define PPY_LATCH_BEAT_CODE             3
#define PPY_LATCH_BEAT_NCO              4
#define PPY_LATCH_BEAT_PERIODS          5
#define PPY_LATCH_PHASE_SHIFT           0
#define PPY_LATCH_CYCLES_SHIFT          32
#define PPY_LATCH_FRAC_SHIFT            0
#define PPY_LATCH_CHIP_SHIFT            32
#define PPY_LATCH_CHIP_MASK             0x00003FFF00000000ull
#define PPY_LATCH_SEC_INDEX_SHIFT       48
#define PPY_LATCH_SEC_INDEX_MASK        0x07FF000000000000ull
#define PPY_LATCH_CARRIER_SHIFT         0
#define PPY_LATCH_CODE_RATE_SHIFT       32
#define PPY_LATCH_PERIODS_MASK          0x00000000000000FFull

/* OVERFLOW payload, beat 2 */
#define PPY_OVERFLOW_COUNT_MASK         0x00000000FFFFFFFFull

/* ACQ payload: beats 2 to 5 hold peaks 0 to 3, beat 6 the noise, beat 7 the counts */
#define PPY_ACQ_BEAT_PEAK0              2
#define PPY_ACQ_BEAT_NOISE              6
#define PPY_ACQ_BEAT_COUNTS             7
#define PPY_ACQ_PEAK_RESOLVED_SHIFT     0
#define PPY_ACQ_PEAK_RESOLVED_MASK      0x000000000000FFFFull
#define PPY_ACQ_PEAK_FOLDED_SHIFT       16
#define PPY_ACQ_PEAK_FOLDED_MASK        0x00000000FFFF0000ull
#define PPY_ACQ_PEAK_BIN_SHIFT          32
#define PPY_ACQ_PEAK_BIN_MASK           0x000000FF00000000ull
#define PPY_ACQ_PEAK_OFFSET_SHIFT       40
#define PPY_ACQ_PEAK_OFFSET_MASK        0x00000F0000000000ull
#define PPY_ACQ_PEAK_VALID              (1ull << 44)
#define PPY_ACQ_PEAK_CODE_REFINE_SHIFT  45
#define PPY_ACQ_PEAK_CODE_REFINE_MASK   0x0000E00000000000ull
#define PPY_ACQ_PEAK_MANTISSA_SHIFT     48
#define PPY_ACQ_PEAK_MANTISSA_MASK      0x07FF000000000000ull
#define PPY_ACQ_PEAK_EXPONENT_SHIFT     59
#define PPY_ACQ_PEAK_EXPONENT_MASK      0xF800000000000000ull
#define PPY_ACQ_NOISE_SUM_MASK          0x000000FFFFFFFFFFull
#define PPY_ACQ_CELL_COUNT_SHIFT        40
#define PPY_ACQ_CELL_COUNT_MASK         0xFFFFFF0000000000ull
#define PPY_ACQ_TAG_MASK                0x000000000000FFFFull
#define PPY_ACQ_PASSES_SHIFT            16
#define PPY_ACQ_PASSES_MASK             0x00000003FFFF0000ull
#define PPY_ACQ_CYCLES_SHIFT            34
#define PPY_ACQ_CYCLES_MASK             0xFFFFFFFC00000000ull
#define PPY_ACQ_CYCLES_UNIT_LOG2        6

/* SYNC payload */
#define PPY_SYNC_BEAT_RESULT            2
#define PPY_SYNC_BEAT_PEAK              3
#define PPY_SYNC_BEAT_SECOND_PEAK       4
#define PPY_SYNC_DELAY_MASK             0x00000000000007FFull
#define PPY_SYNC_POLARITY               (1ull << 16)
#define PPY_SYNC_TASK_SHIFT             24
#define PPY_SYNC_TASK_MASK              0x00000000FF000000ull
#define PPY_SYNC_PEAK_MASK              0x00000000FFFFFFFFull

#endif /* PPY_REGS_H */
