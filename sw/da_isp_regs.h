#ifndef DA_ISP_REGS_H
#define DA_ISP_REGS_H

/* CONTROL AND STATUS */
#define DA_ISP_ID                     0x0000u
#define DA_ISP_CTRL                   0x0004u
#define DA_ISP_STATUS                 0x0008u
#define DA_ISP_IRQ_ENABLE             0x000Cu
#define DA_ISP_ERR_STATUS             0x0010u
#define DA_ISP_ERR_CAUSE              0x0014u
#define DA_ISP_ERR_FRAME              0x0018u
#define DA_ISP_ERR_LINE               0x001Cu
#define DA_ISP_WATCHDOG               0x0020u
#define DA_ISP_ABORT_LIMIT            0x0024u
#define DA_ISP_BUS_TIMEOUT            0x0028u
#define DA_ISP_RESULT_FRAME           0x002Cu
#define DA_ISP_CRC_Y                  0x0030u
#define DA_ISP_CRC_UV                 0x0034u
#define DA_ISP_CRC_IR                 0x0038u

#define DA_ISP_ID_VALUE               0xDA150002u

/* CAMERA WINDOWS
 * Camera c's commit, busy, results, shadow set, tables and statistics sit at
 * DA_ISP_CAMERA(c) plus the offsets below. Global registers exist in camera 0's
 * window only. */
#define DA_ISP_CAMERAS                2u
#define DA_ISP_CAMERA_WINDOW          0x10000u
#define DA_ISP_CAMERA(c)              (DA_ISP_CAMERA_WINDOW * (c))
#define DA_ISP_APB_ADDR_BITS          17u

/* Field masks are given in place, not shifted. */
#define DA_ISP_CTRL_ENABLE_SHIFT      0u
#define DA_ISP_CTRL_ENABLE_MASK       0x00000001u
#define DA_ISP_CTRL_COMMIT_SHIFT      1u
#define DA_ISP_CTRL_COMMIT_MASK       0x00000002u

#define DA_ISP_STATUS_IDLE_SHIFT      0u
#define DA_ISP_STATUS_IDLE_MASK       0x00000001u
#define DA_ISP_STATUS_BUSY_SHIFT      1u
#define DA_ISP_STATUS_BUSY_MASK       0x00000002u
#define DA_ISP_STATUS_INIT_DONE_SHIFT 2u
#define DA_ISP_STATUS_INIT_DONE_MASK  0x00000004u
#define DA_ISP_STATUS_ABORTING_SHIFT  3u
#define DA_ISP_STATUS_ABORTING_MASK   0x00000008u
#define DA_ISP_STATUS_IN_FLIGHT_SHIFT 4u
#define DA_ISP_STATUS_IN_FLIGHT_MASK  0x00000030u
#define DA_ISP_STATUS_BUS_HANG_SHIFT  6u
#define DA_ISP_STATUS_BUS_HANG_MASK   0x00000040u
#define DA_ISP_STATUS_RESULTS_VALID_SHIFT 7u
#define DA_ISP_STATUS_RESULTS_VALID_MASK  0x00000080u
#define DA_ISP_STATUS_SCRUBBING_SHIFT 8u
#define DA_ISP_STATUS_SCRUBBING_MASK  0x00000100u

#define DA_ISP_WATCHDOG_RESET         0x02000000u
#define DA_ISP_ABORT_LIMIT_RESET      0x00010000u
#define DA_ISP_BUS_TIMEOUT_RESET      4096u
#define DA_ISP_BUS_TIMEOUT_MASK       0x0000FFFFu

/* BUS_TIMEOUT faults log the master in the exposure field and the channel in
   the line field. */
#define DA_ISP_MASTER_OUT             0u
#define DA_ISP_MASTER_REF             1u
#define DA_ISP_CHANNEL_AW             0u
#define DA_ISP_CHANNEL_W              1u
#define DA_ISP_CHANNEL_B              2u
#define DA_ISP_CHANNEL_AR             3u
#define DA_ISP_CHANNEL_R              4u

#define DA_ISP_ERR_CAUSE_CAUSE_SHIFT    0u
#define DA_ISP_ERR_CAUSE_CAUSE_MASK     0x0000000Fu
#define DA_ISP_ERR_CAUSE_EXPOSURE_SHIFT 8u
#define DA_ISP_ERR_CAUSE_EXPOSURE_MASK  0x00000300u
#define DA_ISP_ERR_CAUSE_CAMERA_SHIFT   16u
#define DA_ISP_ERR_CAUSE_CAMERA_MASK    0x00010000u
#define DA_ISP_ERR_CAUSE_VALID_SHIFT    31u
#define DA_ISP_ERR_CAUSE_VALID_MASK     0x80000000u
#define DA_ISP_ERR_LINE_LINE_SHIFT      0u
#define DA_ISP_ERR_LINE_LINE_MASK       0x00000FFFu

/* CAUSES, ONE BIT EACH IN ERR_STATUS AND IRQ_ENABLE */
#define DA_ISP_CAUSE_LINE_LENGTH       0u
#define DA_ISP_CAUSE_LINE_ORDER        1u
#define DA_ISP_CAUSE_EXPOSURE_INDEX    2u
#define DA_ISP_CAUSE_CAMERA_INDEX      3u
#define DA_ISP_CAUSE_FRAME_START       4u
#define DA_ISP_CAUSE_BEAT_GAP          5u
#define DA_ISP_CAUSE_POOL_OVERFLOW     6u
#define DA_ISP_CAUSE_OUT_WRITE         7u
#define DA_ISP_CAUSE_TABLE_FATAL       8u
#define DA_ISP_CAUSE_BUFFER_UNCORRECTABLE 9u
#define DA_ISP_CAUSE_WATCHDOG          10u
#define DA_ISP_CAUSE_BUS_TIMEOUT       11u
#define DA_ISP_CAUSE_BUS_HANG          12u
#define DA_ISP_CAUSE_PIXEL_CORRECTED   13u
#define DA_ISP_CAUSE_PIXEL_LOST        14u
#define DA_ISP_CAUSE_TABLE_CORRECTED   15u
#define DA_ISP_CAUSE_TABLE_UNUSED_BANK 16u
#define DA_ISP_CAUSE_REF_READ          17u
#define DA_ISP_CAUSE_REF_WRITE         18u
#define DA_ISP_CAUSE_SCRUB_READ        19u
#define DA_ISP_CAUSE_SCRUB_WRITE       20u

#define DA_ISP_CAUSE_FATAL_MASK        0x00001FFFu
#define DA_ISP_CAUSE_ALL_MASK          0x001FFFFFu

/* EVENT COUNTERS */
#define DA_ISP_CNT_FRAME_START          0x0040u
#define DA_ISP_CNT_FRAME_DONE           0x0044u
#define DA_ISP_CNT_FRAME_ABORT          0x0048u
#define DA_ISP_CNT_ALIGN_CORRECTED      0x004Cu
#define DA_ISP_CNT_ALIGN_UNCORRECTABLE  0x0050u
#define DA_ISP_CNT_FE_CORRECTED         0x0054u
#define DA_ISP_CNT_FE_UNCORRECTABLE     0x0058u
#define DA_ISP_CNT_DPC_REPLACED         0x005Cu
#define DA_ISP_CNT_TABLE_CORRECTED      0x0060u
#define DA_ISP_CNT_GHOST                0x0064u
#define DA_ISP_CNT_SDN_CORRECTED        0x0068u
#define DA_ISP_CNT_SDN_CONCEALED        0x006Cu
#define DA_ISP_CNT_SDN_INVALID          0x0070u
#define DA_ISP_CNT_DMS_CORRECTED        0x0074u
#define DA_ISP_CNT_DMS_CONCEALED        0x0078u
#define DA_ISP_CNT_DMS_INVALID          0x007Cu
#define DA_ISP_CNT_CHROMA_CORRECTED     0x0080u
#define DA_ISP_CNT_CHROMA_UNCORRECTABLE 0x0084u
#define DA_ISP_CNT_BUFFER_CORRECTED     0x0088u
#define DA_ISP_CNT_TNR_CORRECTED        0x008Cu
#define DA_ISP_CNT_TNR_CONCEALED        0x0090u
#define DA_ISP_CNT_TNR_INVALID          0x0094u
#define DA_ISP_CNT_REF_CORRECTED        0x0098u
#define DA_ISP_CNT_REF_FLAGGED          0x009Cu
#define DA_ISP_CNT_REF_FALLBACK         0x00A0u
#define DA_ISP_CNT_REF_READ_ERROR       0x00A4u
#define DA_ISP_CNT_REF_WRITE_ERROR      0x00A8u

#define DA_ISP_CNT_BASE                 0x0040u
#define DA_ISP_CNT_COUNT                27u

/* Rest scrub counters, per camera, in the window of the swept camera */
#define DA_ISP_CNT_SCRUB_CORRECTED      0x00B0u
#define DA_ISP_CNT_SCRUB_SWEEPS         0x00B4u
#define DA_ISP_CNT_SCRUB_READ_ERROR     0x00B8u
#define DA_ISP_CNT_SCRUB_WRITE_ERROR    0x00BCu

/* SHADOW SET */
#define DA_ISP_CFG_BASE               0x0100u
#define DA_ISP_CFG_WORDS              61u
#define DA_ISP_CFG_ADDR(word)         (DA_ISP_CFG_BASE + 4u * (word))

#define DA_ISP_FRAME_SIZE             0x0100u
#define DA_ISP_STAGGER                0x0104u
#define DA_ISP_GAP_LIMIT              0x0108u
#define DA_ISP_BLACK_0_01             0x010Cu
#define DA_ISP_BLACK_0_23             0x0110u
#define DA_ISP_BLACK_1_01             0x0114u
#define DA_ISP_BLACK_1_23             0x0118u
#define DA_ISP_BLACK_2_01             0x011Cu
#define DA_ISP_BLACK_2_23             0x0120u
#define DA_ISP_WHITE_01               0x0124u
#define DA_ISP_WHITE_2                0x0128u
#define DA_ISP_DPC                    0x012Cu
#define DA_ISP_LSC                    0x0130u
#define DA_ISP_MERGE_RATIO            0x0134u
#define DA_ISP_MERGE_KNEE0            0x0138u
#define DA_ISP_MERGE_KNEE1            0x013Cu
#define DA_ISP_MERGE_CTRL             0x0140u
#define DA_ISP_SDN_CTRL               0x0144u
#define DA_ISP_CCM_0                  0x0148u
#define DA_ISP_CCM_1                  0x014Cu
#define DA_ISP_CCM_2                  0x0150u
#define DA_ISP_CCM_3                  0x0154u
#define DA_ISP_CCM_4                  0x0158u
#define DA_ISP_CCM_OFF_0              0x015Cu
#define DA_ISP_CCM_OFF_1              0x0160u
#define DA_ISP_TONE_CTRL              0x0164u
#define DA_ISP_YUV_0                  0x0168u
#define DA_ISP_YUV_1                  0x016Cu
#define DA_ISP_YUV_2                  0x0170u
#define DA_ISP_YUV_3                  0x0174u
#define DA_ISP_YUV_4                  0x0178u
#define DA_ISP_YUV_OFF_0              0x017Cu
#define DA_ISP_YUV_OFF_1              0x0180u
#define DA_ISP_Y_BASE_LO              0x0184u
#define DA_ISP_Y_BASE_HI              0x0188u
#define DA_ISP_UV_BASE_LO             0x018Cu
#define DA_ISP_UV_BASE_HI             0x0190u
#define DA_ISP_STRIDE                 0x0194u
#define DA_ISP_TNR_CTRL               0x0198u
#define DA_ISP_TNR_RAMP               0x019Cu
#define DA_ISP_REF_BASE_0_LO          0x01A0u
#define DA_ISP_REF_BASE_0_HI          0x01A4u
#define DA_ISP_REF_BASE_1_LO          0x01A8u
#define DA_ISP_REF_BASE_1_HI          0x01ACu
#define DA_ISP_REF_STRIDE             0x01B0u
#define DA_ISP_TONE_GRID              0x01B4u
#define DA_ISP_LTM_TARGET             0x01B8u
#define DA_ISP_LTM_LIMIT              0x01BCu
#define DA_ISP_STATS_AWB              0x01C0u
#define DA_ISP_EXPOSURES              0x01C4u
#define DA_ISP_MERGE_RATIO3           0x01C8u
#define DA_ISP_BLACK_3_01             0x01CCu
#define DA_ISP_BLACK_3_23             0x01D0u
#define DA_ISP_WHITE_3                0x01D4u
#define DA_ISP_MERGE_KNEE2            0x01D8u
#define DA_ISP_PATTERN                0x01DCu
#define DA_ISP_CCM_IR_0               0x01E0u
#define DA_ISP_CCM_IR_1               0x01E4u
#define DA_ISP_IR_BASE_LO             0x01E8u
#define DA_ISP_IR_BASE_HI             0x01ECu
#define DA_ISP_IR_PLANE               0x01F0u

/* BLACK_e_01 holds phases 0 and 1, BLACK_e_23 phases 2 and 3. Exposure 3's
   pair follows the older words. */
#define DA_ISP_BLACK_ADDR(exposure, phase) \
  (((exposure) == 3u ? DA_ISP_BLACK_3_01 : DA_ISP_BLACK_0_01 + 8u * (exposure)) + \
   4u * ((phase) >> 1))
#define DA_ISP_BLACK_SHIFT(phase)     (16u * ((phase) & 1u))

#define DA_ISP_FRAME_SIZE_WIDTH_SHIFT  0u
#define DA_ISP_FRAME_SIZE_WIDTH_MASK   0x00000FFFu
#define DA_ISP_FRAME_SIZE_HEIGHT_SHIFT 16u
#define DA_ISP_FRAME_SIZE_HEIGHT_MASK  0x0FFF0000u

#define DA_ISP_STAGGER_D1_SHIFT       0u
#define DA_ISP_STAGGER_D1_MASK        0x0000001Fu
#define DA_ISP_STAGGER_D2_SHIFT       8u
#define DA_ISP_STAGGER_D2_MASK        0x00001F00u
#define DA_ISP_STAGGER_CFA_SHIFT      16u
#define DA_ISP_STAGGER_CFA_MASK       0x00030000u
#define DA_ISP_STAGGER_D3_SHIFT       24u
#define DA_ISP_STAGGER_D3_MASK        0x1F000000u
#define DA_ISP_CFA_RGGB               0u
#define DA_ISP_CFA_GRBG               1u
#define DA_ISP_CFA_GBRG               2u
#define DA_ISP_CFA_BGGR               3u

#define DA_ISP_PATTERN_KIND_SHIFT     0u
#define DA_ISP_PATTERN_KIND_MASK      0x00000003u
#define DA_ISP_PATTERN_PHASE_SHIFT    8u
#define DA_ISP_PATTERN_PHASE_MASK     0x00000F00u
#define DA_ISP_PATTERN_BAYER          0u
#define DA_ISP_PATTERN_RGBIR_2X2      1u
#define DA_ISP_PATTERN_RGBIR_4X4      2u
/* 2x2: phase [0] column shift, [1] row shift, [2] R and B swapped.
   4x4: phase [1:0] column shift, [3:2] row shift. */
#define DA_ISP_PATTERN_PHASE_2X2(swap, row, col) \
  ((((swap) & 1u) << 2) | (((row) & 1u) << 1) | ((col) & 1u))
#define DA_ISP_PATTERN_PHASE_4X4(row, col) ((((row) & 3u) << 2) | ((col) & 3u))

#define DA_ISP_CCM_IR_0_R_SHIFT       0u
#define DA_ISP_CCM_IR_0_G_SHIFT       16u
#define DA_ISP_CCM_IR_1_B_SHIFT       0u

#define DA_ISP_IR_PLANE_STRIDE_SHIFT  0u
#define DA_ISP_IR_PLANE_STRIDE_MASK   0x0000FFFFu
#define DA_ISP_IR_PLANE_ENABLE_SHIFT  31u
#define DA_ISP_IR_PLANE_ENABLE_MASK   0x80000000u

#define DA_ISP_GAP_LIMIT_CYCLES_SHIFT 0u
#define DA_ISP_GAP_LIMIT_CYCLES_MASK  0x0000FFFFu

#define DA_ISP_LEVEL_MASK             0x00000FFFu

#define DA_ISP_WHITE_01_EXP0_SHIFT    0u
#define DA_ISP_WHITE_01_EXP0_MASK     0x00000FFFu
#define DA_ISP_WHITE_01_EXP1_SHIFT    16u
#define DA_ISP_WHITE_01_EXP1_MASK     0x0FFF0000u
#define DA_ISP_WHITE_2_EXP2_SHIFT     0u
#define DA_ISP_WHITE_2_EXP2_MASK      0x00000FFFu
#define DA_ISP_WHITE_3_EXP3_SHIFT     0u
#define DA_ISP_WHITE_3_EXP3_MASK      0x00000FFFu

/* Exposures of a frame: 3 or 4; any value but 4 runs three exposures. */
#define DA_ISP_EXPOSURES_COUNT_SHIFT  0u
#define DA_ISP_EXPOSURES_COUNT_MASK   0x00000007u

#define DA_ISP_DPC_THRESHOLD_SHIFT    0u
#define DA_ISP_DPC_THRESHOLD_MASK     0x00000FFFu
#define DA_ISP_DPC_ENABLE_SHIFT       31u
#define DA_ISP_DPC_ENABLE_MASK        0x80000000u

#define DA_ISP_LSC_CELL_X_LOG2_SHIFT  0u
#define DA_ISP_LSC_CELL_X_LOG2_MASK   0x00000007u
#define DA_ISP_LSC_CELL_Y_LOG2_SHIFT  8u
#define DA_ISP_LSC_CELL_Y_LOG2_MASK   0x00000700u
#define DA_ISP_LSC_ENABLE_SHIFT       31u
#define DA_ISP_LSC_ENABLE_MASK        0x80000000u

/* Merge accuracy: ratios 0x0100 and up, ratio * largest LSC entry <= 1 << 26 */
#define DA_ISP_MERGE_RATIO_RATIO1_SHIFT 0u
#define DA_ISP_MERGE_RATIO_RATIO1_MASK  0x0000FFFFu
#define DA_ISP_MERGE_RATIO_RATIO2_SHIFT 16u
#define DA_ISP_MERGE_RATIO_RATIO2_MASK  0xFFFF0000u
#define DA_ISP_MERGE_RATIO3_RATIO3_SHIFT 0u
#define DA_ISP_MERGE_RATIO3_RATIO3_MASK  0x0000FFFFu

/* Merge accuracy: slopes 0 unless ghost detection is on */
#define DA_ISP_MERGE_KNEE_LEVEL_SHIFT 0u
#define DA_ISP_MERGE_KNEE_LEVEL_MASK  0x00000FFFu
#define DA_ISP_MERGE_KNEE_SLOPE_SHIFT 16u
#define DA_ISP_MERGE_KNEE_SLOPE_MASK  0xFFFF0000u

/* Merge accuracy: ghost detection off only with every slope 0 */
#define DA_ISP_MERGE_CTRL_GHOST_ENABLE_SHIFT 0u
#define DA_ISP_MERGE_CTRL_GHOST_ENABLE_MASK  0x00000001u
#define DA_ISP_SDN_CTRL_ENABLE_SHIFT  0u
#define DA_ISP_SDN_CTRL_ENABLE_MASK   0x00000001u
#define DA_ISP_TONE_CTRL_ENABLE_SHIFT 0u
#define DA_ISP_TONE_CTRL_ENABLE_MASK  0x00000001u
#define DA_ISP_TONE_CTRL_LOCAL_SHIFT  1u
#define DA_ISP_TONE_CTRL_LOCAL_MASK   0x00000002u

/* A zone is 32 << code pixels wide and 32 << code lines high. */
#define DA_ISP_TONE_GRID_WIDTH_SHIFT  0u
#define DA_ISP_TONE_GRID_WIDTH_MASK   0x00000003u
#define DA_ISP_TONE_GRID_HEIGHT_SHIFT 8u
#define DA_ISP_TONE_GRID_HEIGHT_MASK  0x00000300u
#define DA_ISP_LTM_TARGET_MASK        0x00000FFFu
#define DA_ISP_LTM_LIMIT_MIN_SHIFT    0u
#define DA_ISP_LTM_LIMIT_MIN_MASK     0x00000FFFu
#define DA_ISP_LTM_LIMIT_MAX_SHIFT    16u
#define DA_ISP_LTM_LIMIT_MAX_MASK     0x0FFF0000u
#define DA_ISP_GAIN_UNITY             256u
#define DA_ISP_STATS_AWB_MASK         0x0000FFFFu

/* Matrix coefficient [row][col] is number 3 * row + col, two to a word,
   the even-numbered one in the low half. */
#define DA_ISP_COEF_MASK              0x0000FFFFu
#define DA_ISP_CCM_COEF_ADDR(row, col) (DA_ISP_CCM_0 + 4u * ((3u * (row) + (col)) >> 1))
#define DA_ISP_YUV_COEF_ADDR(row, col) (DA_ISP_YUV_0 + 4u * ((3u * (row) + (col)) >> 1))
#define DA_ISP_COEF_SHIFT(row, col)   (16u * ((3u * (row) + (col)) & 1u))

#define DA_ISP_CCM_OFF_0_R_SHIFT      0u
#define DA_ISP_CCM_OFF_0_R_MASK       0x0000FFFFu
#define DA_ISP_CCM_OFF_0_G_SHIFT      16u
#define DA_ISP_CCM_OFF_0_G_MASK       0xFFFF0000u
#define DA_ISP_CCM_OFF_1_B_SHIFT      0u
#define DA_ISP_CCM_OFF_1_B_MASK       0x0000FFFFu

#define DA_ISP_YUV_OFF_0_Y_SHIFT      0u
#define DA_ISP_YUV_OFF_0_Y_MASK       0x000003FFu
#define DA_ISP_YUV_OFF_0_U_SHIFT      16u
#define DA_ISP_YUV_OFF_0_U_MASK       0x03FF0000u
#define DA_ISP_YUV_OFF_1_V_SHIFT      0u
#define DA_ISP_YUV_OFF_1_V_MASK       0x000003FFu

#define DA_ISP_BASE_HI_MASK           0x000000FFu

#define DA_ISP_STRIDE_Y_SHIFT         0u
#define DA_ISP_STRIDE_Y_MASK          0x0000FFFFu
#define DA_ISP_STRIDE_UV_SHIFT        16u
#define DA_ISP_STRIDE_UV_MASK         0xFFFF0000u

#define DA_ISP_TNR_CTRL_ENABLE_SHIFT   0u
#define DA_ISP_TNR_CTRL_ENABLE_MASK    0x00000001u
#define DA_ISP_TNR_CTRL_HMAX_SHIFT     8u
#define DA_ISP_TNR_CTRL_HMAX_MASK      0x00000700u

#define DA_ISP_TNR_RAMP_STILL_SHIFT    0u
#define DA_ISP_TNR_RAMP_STILL_MASK     0x0000FFFFu
#define DA_ISP_TNR_RAMP_SLOPE_SHIFT    16u
#define DA_ISP_TNR_RAMP_SLOPE_MASK     0xFFFF0000u

/* Reference bases and the stride are multiples of 256 bytes: bits [7:0] of
 * REF_BASE_b_LO and REF_STRIDE read as zero and ignore writes. */
#define DA_ISP_REF_BASE_ADDR(buffer)  (DA_ISP_REF_BASE_0_LO + 8u * (buffer))
#define DA_ISP_REF_ALIGN              256u
#define DA_ISP_REF_STRIDE_MASK        0x0000FF00u

/* TABLE WINDOWS */
/* Merge accuracy: entries 0x400 and up */
#define DA_ISP_TBL_LSC_BASE           0x8000u
#define DA_ISP_TBL_LSC_ENTRIES        1156u
#define DA_ISP_TBL_LSC_ENTRY_MASK     0x00000FFFu
#define DA_ISP_TBL_LSC_NODES          17u
#define DA_ISP_TBL_LSC_INDEX(channel, j, i) \
  (DA_ISP_TBL_LSC_NODES * DA_ISP_TBL_LSC_NODES * (channel) + DA_ISP_TBL_LSC_NODES * (j) + (i))

/* Merge accuracy with ghost detection on: entries 0 and 12 <= 3, entry 13 <= 7 */
#define DA_ISP_TBL_GHOST_BASE         0xA000u
#define DA_ISP_TBL_GHOST_ENTRIES      32u
#define DA_ISP_TBL_GHOST_ENTRY_MASK   0x0000FFFFu

#define DA_ISP_TBL_SDN_BASE           0xA100u
#define DA_ISP_TBL_SDN_ENTRIES        16u
#define DA_ISP_TBL_SDN_ENTRY_MASK     0x000000FFu

#define DA_ISP_TBL_TONE_BASE          0xA200u
#define DA_ISP_TBL_TONE_ENTRIES       128u
#define DA_ISP_TBL_TONE_ENTRY_MASK    0x00000FFFu

#define DA_ISP_TBL_NOISE_BASE         0xA400u
#define DA_ISP_TBL_NOISE_ENTRIES      32u
#define DA_ISP_TBL_NOISE_ENTRY_MASK   0x0000FFFFu

#define DA_ISP_TBL_IR_BASE            0xA600u
#define DA_ISP_TBL_IR_ENTRIES         128u
#define DA_ISP_TBL_IR_ENTRY_MASK      0x00000FFFu

#define DA_ISP_TBL_ADDR(base, index)  ((base) + 4u * (index))

/* STATISTICS WINDOWS, READ ONLY, LAST COMPLETED FRAME */
#define DA_ISP_HIST_BASE              0xB000u
#define DA_ISP_HIST_BINS              256u
#define DA_ISP_HIST_COUNT_MASK        0x007FFFFFu

#define DA_ISP_ZONES_BASE             0xC000u
#define DA_ISP_ZONES_X                16u
#define DA_ISP_ZONES_Y                16u
#define DA_ISP_ZONE_WORDS             8u
#define DA_ISP_ZONE_RSUM              0u
#define DA_ISP_ZONE_GSUM              1u
#define DA_ISP_ZONE_BSUM              2u
#define DA_ISP_ZONE_AWB_COUNT         3u
#define DA_ISP_ZONE_YSUM              4u
#define DA_ISP_ZONE_PIXELS            5u
#define DA_ISP_ZONE_GAIN              6u
#define DA_ISP_ZONE_COUNT_MASK        0x0001FFFFu
#define DA_ISP_ZONE_GAIN_MASK         0x00000FFFu
#define DA_ISP_ZONE_ADDR(zy, zx, value) \
  (DA_ISP_ZONES_BASE + 4u * (DA_ISP_ZONE_WORDS * (DA_ISP_ZONES_X * (zy) + (zx)) + (value)))

#endif
