#ifndef IB_MVDR_REGS_H
#define IB_MVDR_REGS_H

/* REGISTER OFFSETS */
#define IB_MVDR_ID_OFFSET            0x000u
#define IB_MVDR_VERSION_OFFSET       0x004u
#define IB_MVDR_CTRL_OFFSET          0x008u
#define IB_MVDR_STATUS_OFFSET        0x00Cu
#define IB_MVDR_MODE0_OFFSET         0x010u
#define IB_MVDR_MODE1_OFFSET         0x014u
#define IB_MVDR_MODE_CMD_OFFSET      0x018u
#define IB_MVDR_MODE_STATUS_OFFSET   0x01Cu
#define IB_MVDR_ACTIVE0_OFFSET       0x020u
#define IB_MVDR_ACTIVE1_OFFSET       0x024u
#define IB_MVDR_WCOMMIT_OFFSET       0x028u
#define IB_MVDR_WSTATUS_OFFSET       0x02Cu
#define IB_MVDR_FREEZE_OFFSET        0x030u
#define IB_MVDR_OVERRIDE_OFFSET      0x034u
#define IB_MVDR_EFFECTIVE_OFFSET     0x038u
#define IB_MVDR_TBL_SEL_OFFSET       0x040u
#define IB_MVDR_TBL_ADDR_OFFSET      0x044u
#define IB_MVDR_TBL_DATA_OFFSET      0x048u
#define IB_MVDR_IRQ_STATUS_OFFSET    0x050u
#define IB_MVDR_IRQ_ENABLE_OFFSET    0x054u
#define IB_MVDR_SYNC_ERR_CNT_OFFSET  0x060u
#define IB_MVDR_IN_FRAME_CNT_OFFSET  0x064u
#define IB_MVDR_OUT_FRAME_CNT_OFFSET 0x068u
#define IB_MVDR_DROP_CNT_OFFSET(lane) (0x070u + 4u * (unsigned)(lane))
#define IB_MVDR_UPDATE_PERIOD_OFFSET    0x080u
#define IB_MVDR_LAMBDA_OFFSET           0x084u
#define IB_MVDR_EPS_OFFSET              0x088u
#define IB_MVDR_S_FLOOR_OFFSET          0x08Cu
#define IB_MVDR_FC_FS_OFFSET            0x090u
#define IB_MVDR_SCAN_CTRL_OFFSET        0x094u
#define IB_MVDR_SCAN_BASE_OFFSET        0x098u
#define IB_MVDR_DUMP_CTRL_OFFSET        0x09Cu
#define IB_MVDR_WDUMP_BASE_OFFSET       0x0A0u
#define IB_MVDR_JOB_STATUS_OFFSET       0x0A4u
#define IB_MVDR_REFRESH_SKIP_CNT_OFFSET 0x0A8u
#define IB_MVDR_TRAIN_SKIP_CNT_OFFSET   0x0ACu
#define IB_MVDR_TRAIN_ROW_CNT_OFFSET    0x0B0u
#define IB_MVDR_REFRESH_CNT_OFFSET      0x0B4u
#define IB_MVDR_REFRESH_CYCLES_OFFSET   0x0B8u
#define IB_MVDR_SDUMP_BASE_OFFSET       0x0BCu
#define IB_MVDR_SCAN_CNT_OFFSET         0x0C0u
#define IB_MVDR_SCAN_CYCLES_OFFSET      0x0C4u

/* FIXED VALUES */
#define IB_MVDR_ID_VALUE      0x49424D56u
#define IB_MVDR_VERSION_VALUE 0x00010000u
#define IB_MVDR_LANES         4u
#define IB_MVDR_BEAMS         8u
#define IB_MVDR_LAMBDA_RESET  0x0000FF00u
#define IB_MVDR_EPS_RESET     0x00000010u
#define IB_MVDR_S_FLOOR_RESET 0x00000001u

/* CTRL */
#define IB_MVDR_CTRL_ENABLE_SHIFT     0u
#define IB_MVDR_CTRL_ENABLE_MASK      0x00000001u
#define IB_MVDR_CTRL_SOFT_RESET_SHIFT 1u
#define IB_MVDR_CTRL_SOFT_RESET_MASK  0x00000002u
#define IB_MVDR_CTRL_TRAIN_EN_SHIFT   2u
#define IB_MVDR_CTRL_TRAIN_EN_MASK    0x00000004u

/* STATUS */
#define IB_MVDR_STATUS_MODE_BUSY_SHIFT    0u
#define IB_MVDR_STATUS_MODE_BUSY_MASK     0x00000001u
#define IB_MVDR_STATUS_PREPARED_SHIFT     1u
#define IB_MVDR_STATUS_PREPARED_MASK      0x00000002u
#define IB_MVDR_STATUS_SRST_BUSY_SHIFT    2u
#define IB_MVDR_STATUS_SRST_BUSY_MASK     0x00000004u
#define IB_MVDR_STATUS_LOCKED_SHIFT       3u
#define IB_MVDR_STATUS_LOCKED_MASK        0x00000008u
#define IB_MVDR_STATUS_LAYOUT_READY_SHIFT 4u
#define IB_MVDR_STATUS_LAYOUT_READY_MASK  0x00000010u
#define IB_MVDR_STATUS_TRAIN_BUSY_SHIFT   5u
#define IB_MVDR_STATUS_TRAIN_BUSY_MASK    0x00000020u
#define IB_MVDR_STATUS_GEN_SHIFT          8u
#define IB_MVDR_STATUS_GEN_MASK           0x00000100u

/* MODE0 AND ACTIVE0 */
#define IB_MVDR_MODE0_N_SHIFT       0u
#define IB_MVDR_MODE0_N_MASK        0x0000001Fu
#define IB_MVDR_MODE0_K_LOG2_SHIFT  8u
#define IB_MVDR_MODE0_K_LOG2_MASK   0x00000700u
#define IB_MVDR_MODE0_M_SHIFT       16u
#define IB_MVDR_MODE0_M_MASK        0x000F0000u
#define IB_MVDR_MODE0_TRAIN_SHIFT   24u
#define IB_MVDR_MODE0_TRAIN_MASK    0x01000000u
#define IB_MVDR_ACTIVE0_TBL_SEL_SHIFT 31u
#define IB_MVDR_ACTIVE0_TBL_SEL_MASK  0x80000000u

/* MODE1 AND ACTIVE1 */
#define IB_MVDR_MODE1_P_SHIFT  0u
#define IB_MVDR_MODE1_P_MASK   0x00001FFFu
#define IB_MVDR_MODE1_R_SHIFT  16u
#define IB_MVDR_MODE1_R_MASK   0x1FFF0000u

#define IB_MVDR_MODE0_VALUE(n, k_log2, m, train)                            \
  ((((unsigned)(n) << IB_MVDR_MODE0_N_SHIFT) & IB_MVDR_MODE0_N_MASK) |      \
   (((unsigned)(k_log2) << IB_MVDR_MODE0_K_LOG2_SHIFT) &                    \
    IB_MVDR_MODE0_K_LOG2_MASK) |                                            \
   (((unsigned)(m) << IB_MVDR_MODE0_M_SHIFT) & IB_MVDR_MODE0_M_MASK) |      \
   (((unsigned)(train) << IB_MVDR_MODE0_TRAIN_SHIFT) &                      \
    IB_MVDR_MODE0_TRAIN_MASK))

#define IB_MVDR_MODE1_VALUE(p, r)                                           \
  ((((unsigned)(p) << IB_MVDR_MODE1_P_SHIFT) & IB_MVDR_MODE1_P_MASK) |      \
   (((unsigned)(r) << IB_MVDR_MODE1_R_SHIFT) & IB_MVDR_MODE1_R_MASK))

/* MODE_CMD */
#define IB_MVDR_MODE_CMD_PREPARE    0x00000001u
#define IB_MVDR_MODE_CMD_COMMIT     0x00000002u
#define IB_MVDR_MODE_CMD_TABLE_SWAP 0x00000004u

/* MODE_STATUS REASON CODES */
#define IB_MVDR_MODE_STATUS_REASON_SHIFT 0u
#define IB_MVDR_MODE_STATUS_REASON_MASK  0x0000000Fu

#define IB_MVDR_REASON_OK          0u
#define IB_MVDR_REASON_N_RANGE     1u  /* 2 <= N <= 16 */
#define IB_MVDR_REASON_K_RANGE     2u  /* 4 <= K_LOG2 <= 7 */
#define IB_MVDR_REASON_M_RANGE     3u  /* 1 <= M <= 8 */
#define IB_MVDR_REASON_P_RANGE     4u  /* 1 <= P <= 4096 */
#define IB_MVDR_REASON_R_RANGE     5u  /* 1 <= R <= 4096 */
#define IB_MVDR_REASON_INPUT_RATE  6u  /* P >= ceil(N / 4) */
#define IB_MVDR_REASON_MAC_RATE    7u  /* 2 N M <= 32 P */
#define IB_MVDR_REASON_WEIGHTS     8u  /* K N M <= 4096 */
#define IB_MVDR_REASON_STATE       9u  /* K N (N + 1) / 2 <= 8704 when training */
#define IB_MVDR_REASON_ROW_RATE    10u /* R P >= 2 ceil((N + 8) / 2) when training */
#define IB_MVDR_REASON_BUSY        11u
#define IB_MVDR_REASON_BASE_ALIGN  12u /* job base with bits 3:0 set */
#define IB_MVDR_REASON_JOB_REFUSED 13u /* START or STATE refused */

/* WCOMMIT AND WSTATUS */
#define IB_MVDR_WCOMMIT_MASK_SHIFT  0u
#define IB_MVDR_WCOMMIT_MASK_MASK   0x000000FFu
#define IB_MVDR_WSTATUS_READY_SHIFT 0u
#define IB_MVDR_WSTATUS_READY_MASK  0x000000FFu
#define IB_MVDR_WSTATUS_VALID_SHIFT 8u
#define IB_MVDR_WSTATUS_VALID_MASK  0x0000FF00u
#define IB_MVDR_WSTATUS_GEN_SHIFT   16u
#define IB_MVDR_WSTATUS_GEN_MASK    0x00FF0000u

/* FREEZE, OVERRIDE AND EFFECTIVE */
#define IB_MVDR_FREEZE_MASK_MASK              0x000000FFu
#define IB_MVDR_OVERRIDE_MASK_MASK            0x000000FFu
#define IB_MVDR_EFFECTIVE_FREEZE_SHIFT        0u
#define IB_MVDR_EFFECTIVE_FREEZE_MASK         0x000000FFu
#define IB_MVDR_EFFECTIVE_OVERRIDE_SHIFT      8u
#define IB_MVDR_EFFECTIVE_OVERRIDE_MASK       0x0000FF00u

/* TABLE PORT */
#define IB_MVDR_TBL_AFB_PROTO 0u
#define IB_MVDR_TBL_SFB_PROTO 1u
#define IB_MVDR_TBL_CAL       2u
#define IB_MVDR_TBL_WEIGHT    3u
#define IB_MVDR_TBL_DELAY     4u /* scan rows refused while a scan runs */
#define IB_MVDR_TBL_STATE     5u /* read only, refused while the array holds a row */

#define IB_MVDR_TBL_SEL_MASK          0x00000007u
#define IB_MVDR_TBL_ADDR_MASK         0x0001FFFFu
#define IB_MVDR_TBL_ADDR_ELEMENT_SHIFT 0u
#define IB_MVDR_TBL_ADDR_ELEMENT_MASK  0x0000000Fu
#define IB_MVDR_TBL_ADDR_BIN_SHIFT     4u
#define IB_MVDR_TBL_ADDR_BIN_MASK      0x000007F0u
#define IB_MVDR_TBL_ADDR_BEAM_SHIFT    11u
#define IB_MVDR_TBL_ADDR_BEAM_MASK     0x00003800u
#define IB_MVDR_TBL_ADDR_INDEX_SHIFT   0u
#define IB_MVDR_TBL_ADDR_INDEX_MASK    0x000003FFu

#define IB_MVDR_TBL_ADDR_VALUE(beam, bin, element)                          \
  ((((unsigned)(beam) << IB_MVDR_TBL_ADDR_BEAM_SHIFT) &                     \
    IB_MVDR_TBL_ADDR_BEAM_MASK) |                                           \
   (((unsigned)(bin) << IB_MVDR_TBL_ADDR_BIN_SHIFT) &                       \
    IB_MVDR_TBL_ADDR_BIN_MASK) |                                            \
   (((unsigned)(element) << IB_MVDR_TBL_ADDR_ELEMENT_SHIFT) &               \
    IB_MVDR_TBL_ADDR_ELEMENT_MASK))

/* State table address: bin, row j, column i and word */
#define IB_MVDR_TBL_ADDR_WORD_SHIFT      0u
#define IB_MVDR_TBL_ADDR_WORD_MASK       0x00000003u
#define IB_MVDR_TBL_ADDR_COLUMN_SHIFT    2u
#define IB_MVDR_TBL_ADDR_COLUMN_MASK     0x0000003Cu
#define IB_MVDR_TBL_ADDR_ROW_SHIFT       6u
#define IB_MVDR_TBL_ADDR_ROW_MASK        0x000003C0u
#define IB_MVDR_TBL_ADDR_STATE_BIN_SHIFT 10u
#define IB_MVDR_TBL_ADDR_STATE_BIN_MASK  0x0001FC00u

#define IB_MVDR_TBL_ADDR_STATE_VALUE(bin, row, column, word)                \
  ((((unsigned)(bin) << IB_MVDR_TBL_ADDR_STATE_BIN_SHIFT) &                 \
    IB_MVDR_TBL_ADDR_STATE_BIN_MASK) |                                      \
   (((unsigned)(row) << IB_MVDR_TBL_ADDR_ROW_SHIFT) &                       \
    IB_MVDR_TBL_ADDR_ROW_MASK) |                                            \
   (((unsigned)(column) << IB_MVDR_TBL_ADDR_COLUMN_SHIFT) &                 \
    IB_MVDR_TBL_ADDR_COLUMN_MASK) |                                         \
   (((unsigned)(word) << IB_MVDR_TBL_ADDR_WORD_SHIFT) &                     \
    IB_MVDR_TBL_ADDR_WORD_MASK))

#define IB_MVDR_TBL_DATA_PROTO_MASK 0x0000FFFFu
/* Calibration: I and Q in Q2.14 */
#define IB_MVDR_TBL_DATA_I_SHIFT    0u
#define IB_MVDR_TBL_DATA_I_MASK     0x0000FFFFu
#define IB_MVDR_TBL_DATA_Q_SHIFT    16u
#define IB_MVDR_TBL_DATA_Q_MASK     0xFFFF0000u

/* Weight word, also in the weight dump: (RE + j IM) 2^(EXP - 17) */
#define IB_MVDR_WGT_RE_SHIFT  0u
#define IB_MVDR_WGT_RE_MASK   0x00003FFFu
#define IB_MVDR_WGT_IM_SHIFT  14u
#define IB_MVDR_WGT_IM_MASK   0x0FFFC000u
#define IB_MVDR_WGT_EXP_SHIFT 28u
#define IB_MVDR_WGT_EXP_MASK  0xF0000000u
#define IB_MVDR_WGT_BIAS      17
#define IB_MVDR_WGT_ONE       0x50001000u

#define IB_MVDR_WGT_VALUE(re, im, exp)                                      \
  ((((unsigned)(re) << IB_MVDR_WGT_RE_SHIFT) & IB_MVDR_WGT_RE_MASK) |       \
   (((unsigned)(im) << IB_MVDR_WGT_IM_SHIFT) & IB_MVDR_WGT_IM_MASK) |       \
   (((unsigned)(exp) << IB_MVDR_WGT_EXP_SHIFT) & IB_MVDR_WGT_EXP_MASK))

/* IRQ_STATUS AND IRQ_ENABLE */
#define IB_MVDR_IRQ_CFG_REJECT  0x00000001u
#define IB_MVDR_IRQ_SYNC_ERR    0x00000002u
#define IB_MVDR_IRQ_EGRESS_DROP 0x00000004u
#define IB_MVDR_IRQ_MODE_DONE   0x00000008u
#define IB_MVDR_IRQ_COMMIT_DONE 0x00000010u
#define IB_MVDR_IRQ_SRST_DONE    0x00000020u
#define IB_MVDR_IRQ_REFRESH_DONE 0x00000100u
#define IB_MVDR_IRQ_REFRESH_SKIP 0x00000200u
#define IB_MVDR_IRQ_SCAN_DONE    0x00000400u
#define IB_MVDR_IRQ_AXI_ERROR    0x00000800u
#define IB_MVDR_IRQ_TRAIN_SKIP   0x00001000u
#define IB_MVDR_IRQ_SCAN_ERROR   0x00002000u
#define IB_MVDR_IRQ_DUMP_DONE    0x00004000u
#define IB_MVDR_IRQ_ALL          0x00007F3Fu

/* LAMBDA */
#define IB_MVDR_LAMBDA_SHIFT 0u
#define IB_MVDR_LAMBDA_MASK  0x0000FFFFu

/* REFRESH PARAMETERS */
#define IB_MVDR_UPDATE_PERIOD_MASK 0x0000FFFFu /* frames, 0 stops refreshes */
#define IB_MVDR_EPS_MASK           0x0000FFFFu /* eps = EPS / 2^16 */
#define IB_MVDR_EPS_MIN            0x00000010u /* a write leaving less is refused */
#define IB_MVDR_S_FLOOR_MASK       0x0000FFFFu /* LSB 2^-36 */
#define IB_MVDR_FC_FS_MASK         0xFFFFFFFFu /* signed, LSB 2^-24 */

/* JOB_STATUS */
#define IB_MVDR_JOB_STATUS_REFRESH_BUSY_MASK 0x00000001u
#define IB_MVDR_JOB_STATUS_SCAN_BUSY_MASK    0x00000002u
#define IB_MVDR_JOB_STATUS_AXI_ERROR_MASK    0x00000004u /* write 1 to clear */
#define IB_MVDR_JOB_STATUS_WDUMP_BUSY_MASK   0x00000008u
#define IB_MVDR_JOB_STATUS_SDUMP_BUSY_MASK   0x00000010u

/* SCAN_CTRL */
#define IB_MVDR_SCAN_CTRL_START_MASK     0x00000001u
#define IB_MVDR_SCAN_CTRL_SUM_BINS_MASK  0x00000002u
#define IB_MVDR_SCAN_CTRL_LAST_DIR_SHIFT 8u
#define IB_MVDR_SCAN_CTRL_LAST_DIR_MASK  0x0000FF00u /* directions - 1 */
#define IB_MVDR_SCAN_CTRL_PERIOD_SHIFT   16u
#define IB_MVDR_SCAN_CTRL_PERIOD_MASK    0x00FF0000u /* boundaries, 0 for host starts only */

#define IB_MVDR_SCAN_CTRL_VALUE(start, sum_bins, last_dir, period)          \
  (((unsigned)(start) & IB_MVDR_SCAN_CTRL_START_MASK) |                     \
   (((unsigned)(sum_bins) << 1) & IB_MVDR_SCAN_CTRL_SUM_BINS_MASK) |        \
   (((unsigned)(last_dir) << IB_MVDR_SCAN_CTRL_LAST_DIR_SHIFT) &            \
    IB_MVDR_SCAN_CTRL_LAST_DIR_MASK) |                                      \
   (((unsigned)(period) << IB_MVDR_SCAN_CTRL_PERIOD_SHIFT) &                \
    IB_MVDR_SCAN_CTRL_PERIOD_MASK))

/* DUMP_CTRL */
#define IB_MVDR_DUMP_CTRL_WEIGHTS_MASK 0x00000001u
#define IB_MVDR_DUMP_CTRL_STATE_MASK   0x00000002u

/* JOB BASES: SCAN_BASE, WDUMP_BASE AND SDUMP_BASE, 16-byte aligned */
#define IB_MVDR_JOB_BASE_MASK  0xFFFFFFF0u
#define IB_MVDR_JOB_BASE_ALIGN 16u

/* DELAY TABLE ENTRY */
#define IB_MVDR_TBL_ADDR_ROW_DELAY_SHIFT 4u
#define IB_MVDR_TBL_ADDR_ROW_DELAY_MASK  0x00001FF0u
#define IB_MVDR_DELAY_BEAM_ROWS          8u /* shadow, copied at each refresh start */
#define IB_MVDR_DELAY_BEAM_ROW(set)      ((unsigned)(set))
#define IB_MVDR_DELAY_SCAN_ROW(dir)      (IB_MVDR_DELAY_BEAM_ROWS + (unsigned)(dir))
#define IB_MVDR_TBL_DATA_TAU_MASK        0x00FFFFFFu /* signed, LSB 2^-16 sample */

#endif /* IB_MVDR_REGS_H */
