/* =============================================================================
 * apd_regs.h : Apus-DSP register offsets, fields and reset values
 * ============================================================================= */

#ifndef APD_REGS_H
#define APD_REGS_H

#include <stdint.h>

/* =============================================================================
 * Field helpers
 * ============================================================================= */
#define APD_FIELD_GET(reg, field, value) \
  (((uint32_t)(value) & reg##_##field##_MASK) >> reg##_##field##_SHIFT)
#define APD_FIELD_SET(reg, field, value) \
  (((uint32_t)(value) << reg##_##field##_SHIFT) & reg##_##field##_MASK)

/* =============================================================================
 * Identification and control
 * ============================================================================= */
#define APD_ID_OFFSET                  0x000u
#define APD_ID_RESET                   0x41500100u

#define APD_CTRL_OFFSET                0x004u
#define APD_CTRL_RESET                 0x00000000u
#define APD_CTRL_SOFT_RST_SHIFT        0u
#define APD_CTRL_SOFT_RST_MASK         0x00000001u
#define APD_CTRL_FREEZE_SHIFT          1u
#define APD_CTRL_FREEZE_MASK           0x00000002u
#define APD_CTRL_MODE_SHIFT            2u
#define APD_CTRL_MODE_MASK             0x0000000Cu
#define APD_CTRL_MASTER_SHIFT          4u
#define APD_CTRL_MASTER_MASK           0x00000010u

#define APD_MODE_10G                   0u
#define APD_MODE_5G                    1u
#define APD_MODE_2G5                   2u

#define APD_STATE_OFFSET               0x008u
#define APD_STATE_STATE_SHIFT          0u
#define APD_STATE_STATE_MASK           0x00000007u
#define APD_STATE_MODE_ACTIVE_SHIFT    4u
#define APD_STATE_MODE_ACTIVE_MASK     0x00000030u
#define APD_STATE_FLUSH_SHIFT          8u
#define APD_STATE_FLUSH_MASK           0x00000100u

#define APD_ST_SILENT                  0u
#define APD_ST_ECHO                    1u
#define APD_ST_XTALK                   2u
#define APD_ST_EQUALIZER               3u
#define APD_ST_DFE_EXPORT              4u
#define APD_ST_DATA                    5u

/* =============================================================================
 * Sequencer
 * ============================================================================= */
#define APD_CMD_OFFSET                 0x00Cu
#define APD_CMD_RESET                  0x00000000u
#define APD_CMD_TARGET_SHIFT           0u
#define APD_CMD_TARGET_MASK            0x00000007u
#define APD_CMD_GO_SHIFT               31u
#define APD_CMD_GO_MASK                0x80000000u

#define APD_SCHED_CTRL_OFFSET          0x010u
#define APD_SCHED_CTRL_RESET           0x00000000u
#define APD_SCHED_CTRL_TARGET_SHIFT    0u
#define APD_SCHED_CTRL_TARGET_MASK     0x00000007u
#define APD_SCHED_CTRL_ARMED_SHIFT     31u
#define APD_SCHED_CTRL_ARMED_MASK      0x80000000u

#define APD_SCHED_SYMBOL_OFFSET        0x014u
#define APD_SCHED_SYMBOL_RESET         0x00000000u

#define APD_SYMBOL_COUNT_OFFSET        0x018u

#define APD_DWELL_OFFSET(state)        (0x020u + 4u * (uint32_t)(state))
#define APD_DWELL_COUNT                6u
#define APD_DWELL_RESET                0x00000000u
#define APD_DWELL_FRAMES_SHIFT         0u
#define APD_DWELL_FRAMES_MASK          0x0000FFFFu

/* =============================================================================
 * Adaptation
 * ============================================================================= */
#define APD_STEP_OFFSET(cls)           (0x040u + 4u * (uint32_t)(cls))
#define APD_STEP_COUNT                 6u
#define APD_STEP_RESET                 0x00000C08u
#define APD_STEP_MU_TRAIN_SHIFT        0u
#define APD_STEP_MU_TRAIN_MASK         0x0000001Fu
#define APD_STEP_MU_TRACK_SHIFT        8u
#define APD_STEP_MU_TRACK_MASK         0x00001F00u
#define APD_STEP_LEAK_SHIFT            16u
#define APD_STEP_LEAK_MASK             0x001F0000u

#define APD_CLASS_ECHO                 0u
#define APD_CLASS_NEXT                 1u
#define APD_CLASS_FFE                  2u
#define APD_CLASS_DFE                  3u
#define APD_CLASS_WINDOW               4u
#define APD_CLASS_FEXT                 5u

#define APD_GAIN_INIT_OFFSET           0x060u
#define APD_GAIN_INIT_RESET            0x00000800u
#define APD_GAIN_INIT_GAIN_SHIFT       0u
#define APD_GAIN_INIT_GAIN_MASK        0x00003FFFu

#define APD_AGC_CTRL_OFFSET            0x064u
#define APD_AGC_CTRL_RESET             0x01000008u
#define APD_AGC_CTRL_AGC_SHIFT_SHIFT   0u
#define APD_AGC_CTRL_AGC_SHIFT_MASK    0x0000001Fu
#define APD_AGC_CTRL_AGC_DWELL_SHIFT   16u
#define APD_AGC_CTRL_AGC_DWELL_MASK    0xFFFF0000u

#define APD_OFFSET_CTRL_OFFSET         0x068u
#define APD_OFFSET_CTRL_RESET          0x0000000Au
#define APD_OFFSET_CTRL_SHIFT_SHIFT    0u
#define APD_OFFSET_CTRL_SHIFT_MASK     0x0000000Fu

#define APD_CLIP_WINDOW_OFFSET         0x06Cu
#define APD_CLIP_WINDOW_RESET          0x00000040u
#define APD_CLIP_WINDOW_CYCLES_SHIFT   0u
#define APD_CLIP_WINDOW_CYCLES_MASK    0x0000FFFFu

#define APD_SOFT_SCALE_OFFSET          0x070u
#define APD_SOFT_SCALE_RESET           0x00000040u
#define APD_SOFT_SCALE_SCALE_SHIFT     0u
#define APD_SOFT_SCALE_SCALE_MASK      0x000000FFu

#define APD_PI_CODE_OFFSET             0x074u
#define APD_PI_CODE_RESET              0x00000000u
#define APD_PI_CODE_CODE_SHIFT         0u
#define APD_PI_CODE_CODE_MASK          0x0000007Fu

/* =============================================================================
 * Pair alignment
 * ============================================================================= */
#define APD_DESKEW_OFFSET              0x078u
#define APD_DESKEW_RESET               0x00000000u
#define APD_DESKEW_PAIR_SHIFT(pair)    (8u * (uint32_t)(pair))
#define APD_DESKEW_PAIR_MASK(pair)     (0x0000001Fu << APD_DESKEW_PAIR_SHIFT(pair))

#define APD_LANE_MAP_OFFSET            0x07Cu
#define APD_LANE_MAP_RESET             0x000000E4u
#define APD_LANE_MAP_LANE_SHIFT(lane)  (2u * (uint32_t)(lane))
#define APD_LANE_MAP_LANE_MASK(lane)   (0x00000003u << APD_LANE_MAP_LANE_SHIFT(lane))

/* =============================================================================
 * Status and monitors
 * ============================================================================= */
#define APD_STATUS_OFFSET              0x080u
#define APD_STATUS_RESET               0x00000000u
#define APD_STATUS_CLIP_SHIFT          0u
#define APD_STATUS_CLIP_MASK           0x0000000Fu
#define APD_STATUS_SAT_SHIFT           8u
#define APD_STATUS_SAT_MASK            0x00003F00u
#define APD_STATUS_CMD_ERR_SHIFT       16u
#define APD_STATUS_CMD_ERR_MASK        0x00010000u

#define APD_CLIP_COUNT_OFFSET(pair)    (0x084u + 4u * (uint32_t)(pair))
#define APD_CLIP_COUNT_COUNT_SHIFT     0u
#define APD_CLIP_COUNT_COUNT_MASK      0x0000FFFFu

#define APD_GAIN_OFFSET(pair)          (0x0A0u + 4u * (uint32_t)(pair))
#define APD_GAIN_GAIN_SHIFT            0u
#define APD_GAIN_GAIN_MASK             0x00003FFFu

#define APD_OFFSET_OFFSET(pair)        (0x0B0u + 4u * (uint32_t)(pair))

#define APD_NUM_PAIRS                  4u

/* =============================================================================
 * Coefficient access
 * ============================================================================= */
#define APD_COEF_ADDR_OFFSET           0x0C0u
#define APD_COEF_ADDR_RESET            0x00000000u
#define APD_COEF_ADDR_CLASS_SHIFT      16u
#define APD_COEF_ADDR_CLASS_MASK       0x00070000u
#define APD_COEF_ADDR_PAIR_SHIFT       12u
#define APD_COEF_ADDR_PAIR_MASK        0x00003000u
#define APD_COEF_ADDR_PATH_SHIFT       10u
#define APD_COEF_ADDR_PATH_MASK        0x00000C00u
#define APD_COEF_ADDR_TAP_SHIFT        0u
#define APD_COEF_ADDR_TAP_MASK         0x000003FFu

/* reads return the 20-bit stored value sign-extended; writes saturate to it */
#define APD_COEF_DATA_OFFSET           0x0C4u
#define APD_COEF_DATA_MAX              ((int32_t)0x0007FFFF)
#define APD_COEF_DATA_MIN              ((int32_t)-0x00080000)

/* DFE taps are numbered 1 to 16 */
#define APD_DFE_TAP_OFFSET(pair, tap)  (0x100u + 4u * (16u * (uint32_t)(pair) + (uint32_t)(tap) - 1u))
#define APD_DFE_TAPS                   16u

#endif /* APD_REGS_H */
