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

/* training polynomial of each role; the monitor detects the partner's */
#define APD_PRBS_MASTER_POLY           0x0000C001u  /* x^15 + x^14 + 1 */
#define APD_PRBS_SLAVE_POLY            0x0000C421u  /* x^15 + x^14 + x^10 + x^5 + 1 */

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
#define APD_STATE_READY_SHIFT          12u
#define APD_STATE_READY_MASK           0x00001000u

#define APD_ST_SILENT                  0u
#define APD_ST_ECHO                    1u
#define APD_ST_XTALK                   2u
#define APD_ST_EQUALIZER               3u
#define APD_ST_DFE_EXPORT              4u
#define APD_ST_DATA                    5u
#define APD_ST_RETRAIN                 6u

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
#define APD_AGC_CTRL_RESET             0x01006008u
#define APD_AGC_CTRL_AGC_SHIFT_SHIFT   0u
#define APD_AGC_CTRL_AGC_SHIFT_MASK    0x0000001Fu
#define APD_AGC_CTRL_RESTART_SHIFT     5u
#define APD_AGC_CTRL_RESTART_MASK      0x0000FFE0u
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
#define APD_STATUS_READY_TIMEOUT_SHIFT 17u
#define APD_STATUS_READY_TIMEOUT_MASK  0x00020000u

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

/* =============================================================================
 * Training reference
 * ============================================================================= */
#define APD_REF_CTRL_OFFSET            0x0D0u
#define APD_REF_CTRL_RESET             0x40080800u
#define APD_REF_CTRL_ENABLE_SHIFT      0u
#define APD_REF_CTRL_ENABLE_MASK       0x00000001u
#define APD_REF_CTRL_WINDOW_SHIFT      8u
#define APD_REF_CTRL_WINDOW_MASK       0x00000F00u
#define APD_REF_CTRL_LOCK_LEVEL_SHIFT  16u
#define APD_REF_CTRL_LOCK_LEVEL_MASK   0x00FF0000u
#define APD_REF_CTRL_LOSS_LEVEL_SHIFT  24u
#define APD_REF_CTRL_LOSS_LEVEL_MASK   0xFF000000u

/* one bit per pair, pair 0 in the lowest */
#define APD_STATE_REF_LOCK_SHIFT       16u
#define APD_STATE_REF_LOCK_MASK        0x000F0000u
#define APD_STATUS_REF_LOSS_SHIFT      20u
#define APD_STATUS_REF_LOSS_MASK       0x00F00000u

/* =============================================================================
 * Readiness and canceller gate
 * ============================================================================= */
#define APD_READY_CTRL_OFFSET          0x0D4u
#define APD_READY_CTRL_RESET           0x00400000u
#define APD_READY_CTRL_ENABLE_SHIFT    0u
#define APD_READY_CTRL_ENABLE_MASK     0x00000001u
#define APD_READY_CTRL_FRAMES_SHIFT    16u
#define APD_READY_CTRL_FRAMES_MASK     0xFFFF0000u

/* MSE levels in 2^-16 unit^2, as MSEp */
#define APD_READY_MSE_OFFSET           0x0D8u
#define APD_READY_MSE_RESET            0x00004000u
#define APD_READY_MSE_MSE_SHIFT        0u
#define APD_READY_MSE_MSE_MASK         0x000FFFFFu

/* frames after the equalizer entry, 0 is off */
#define APD_READY_LIMIT_OFFSET         0x0DCu
#define APD_READY_LIMIT_RESET          0x00000000u
#define APD_READY_LIMIT_FRAMES_SHIFT   0u
#define APD_READY_LIMIT_FRAMES_MASK    0x0000FFFFu

/* SHIFT 0 turns the gate off */
#define APD_GATE_CTRL_OFFSET           0x0E0u
#define APD_GATE_CTRL_RESET            0x00000000u
#define APD_GATE_CTRL_SHIFT_SHIFT      0u
#define APD_GATE_CTRL_SHIFT_MASK       0x0000000Fu

#define APD_GATE_MSE_OFFSET            0x0E4u
#define APD_GATE_MSE_RESET             0x000FFFFFu
#define APD_GATE_MSE_MSE_SHIFT         0u
#define APD_GATE_MSE_MSE_MASK          0x000FFFFFu

/* =============================================================================
 * Window placer
 * ============================================================================= */
#define APD_PLACER_CTRL_OFFSET                0x200u
#define APD_PLACER_CTRL_RESET                 0x40082000u
#define APD_PLACER_CTRL_ENABLE_SHIFT          0u
#define APD_PLACER_CTRL_ENABLE_MASK           0x00000001u
#define APD_PLACER_CTRL_DWELL_SHIFT           8u
#define APD_PLACER_CTRL_DWELL_MASK            0x0000FF00u
#define APD_PLACER_CTRL_SWEEP_DWELL_SHIFT     16u
#define APD_PLACER_CTRL_SWEEP_DWELL_MASK      0x00FF0000u
#define APD_PLACER_CTRL_SHADOW_DWELL_SHIFT    24u
#define APD_PLACER_CTRL_SHADOW_DWELL_MASK     0xFF000000u

#define APD_PLACER_THRESH_OFFSET              0x204u
#define APD_PLACER_THRESH_RESET               0x00001000u
#define APD_PLACER_THRESH_ENERGY_SHIFT        0u
#define APD_PLACER_THRESH_ENERGY_MASK         0x00FFFFFFu

#define APD_PLACER_KEEP_OFFSET                0x208u
#define APD_PLACER_KEEP_RESET                 0x00000100u
#define APD_PLACER_KEEP_MAGNITUDE_SHIFT       0u
#define APD_PLACER_KEEP_MAGNITUDE_MASK        0x0000FFFFu

#define APD_PLACER_MISC_OFFSET                0x20Cu
#define APD_PLACER_MISC_RESET                 0x00000206u
#define APD_PLACER_MISC_SHIFT_SHIFT           0u
#define APD_PLACER_MISC_SHIFT_MASK            0x0000000Fu
#define APD_PLACER_MISC_HOLD_SHIFT            8u
#define APD_PLACER_MISC_HOLD_MASK             0x00000F00u

/* kept bins of the last pass; ENERGY saturates at 2^24 - 1 */
#define APD_PLACER_BIN_OFFSET(pair, kept)     (0x260u + 0x40u * (uint32_t)(pair) + 4u * (uint32_t)(kept))
#define APD_PLACER_BIN_BIN_SHIFT              0u
#define APD_PLACER_BIN_BIN_MASK               0x0000003Fu
#define APD_PLACER_BIN_ENERGY_SHIFT           8u
#define APD_PLACER_BIN_ENERGY_MASK            0xFFFFFF00u
#define APD_PLACER_KEPT                       4u

/* =============================================================================
 * Floating echo windows
 * ============================================================================= */
#define APD_WIN_CMD_OFFSET                    0x210u
#define APD_WIN_CMD_RESET                     0x00000000u
#define APD_WIN_CMD_DST_SHIFT                 0u
#define APD_WIN_CMD_DST_MASK                  0x00000007u
#define APD_WIN_CMD_SRC_SHIFT                 4u
#define APD_WIN_CMD_SRC_MASK                  0x00000070u
#define APD_WIN_CMD_PAIR_SHIFT                8u
#define APD_WIN_CMD_PAIR_MASK                 0x00000300u
#define APD_WIN_CMD_OP_SHIFT                  12u
#define APD_WIN_CMD_OP_MASK                   0x00003000u
#define APD_WIN_CMD_GO_SHIFT                  31u
#define APD_WIN_CMD_GO_MASK                   0x80000000u

#define APD_WIN_OP_COPY                       1u
#define APD_WIN_OP_CLEAR                      2u

/* reads return the lag in use, a write requests a manual placement */
#define APD_WIN_LAG_OFFSET(pair, engine)      (0x240u + 0x40u * (uint32_t)(pair) + 4u * (uint32_t)(engine))
#define APD_WIN_LAG_RESET(engine)             (192u + 24u * (uint32_t)(engine))
#define APD_WIN_LAG_LAG_SHIFT                 0u
#define APD_WIN_LAG_LAG_MASK                  0x000003FFu
#define APD_WIN_LAG_MAX                       1000u

#define APD_WIN_CTRL_OFFSET(pair)             (0x254u + 0x40u * (uint32_t)(pair))
#define APD_WIN_CTRL_LOCK_SHIFT               0u
#define APD_WIN_CTRL_LOCK_MASK                0x0000001Fu
#define APD_WIN_CTRL_SHADOW_SHIFT             8u
#define APD_WIN_CTRL_SHADOW_MASK              0x00000700u
#define APD_WIN_CTRL_SETTLING_SHIFT           16u
#define APD_WIN_CTRL_SETTLING_MASK            0x001F0000u
#define APD_WIN_CTRL_MOVE_BUSY_SHIFT          24u
#define APD_WIN_CTRL_MOVE_BUSY_MASK           0x01000000u
#define APD_WIN_CTRL_VICTIM_SHIFT             28u
#define APD_WIN_CTRL_VICTIM_MASK              0x70000000u

#define APD_WIN_STATUS_OFFSET(pair)           (0x258u + 0x40u * (uint32_t)(pair))
#define APD_WIN_STATUS_RESET                  0x00000000u
#define APD_WIN_STATUS_CMD_ERR_SHIFT          0u
#define APD_WIN_STATUS_CMD_ERR_MASK           0x00000001u
#define APD_WIN_STATUS_MOVE_CANCEL_SHIFT      1u
#define APD_WIN_STATUS_MOVE_CANCEL_MASK       0x00000002u
#define APD_WIN_STATUS_MOVE_COUNT_SHIFT       16u
#define APD_WIN_STATUS_MOVE_COUNT_MASK        0xFFFF0000u

#define APD_WIN_ENGINES                       5u
#define APD_WIN_TAPS                          24u

/* COEF_ADDR TAP of tap k of engine w for the window class */
#define APD_COEF_WIN_TAP(engine, tap)         (32u * (uint32_t)(engine) + (uint32_t)(tap))

/* =============================================================================
 * FEXT canceller
 * ============================================================================= */
#define APD_FEXT_CTRL_OFFSET                  0x214u
#define APD_FEXT_CTRL_RESET                   0x00000100u
#define APD_FEXT_CTRL_DWELL_SHIFT             0u
#define APD_FEXT_CTRL_DWELL_MASK              0x0000FFFFu

#define APD_FEXT_TAPS                         16u

/* =============================================================================
 * Link monitor
 * ============================================================================= */
/* a write that strobes byte 1 with DETECT set restarts the detection */
#define APD_MON_CTRL_OFFSET                   0x220u
#define APD_MON_CTRL_RESET                    0x0040A20Au
#define APD_MON_CTRL_MSE_W_SHIFT              0u
#define APD_MON_CTRL_MSE_W_MASK               0x0000001Fu
#define APD_MON_CTRL_AUTO_SHIFT               8u
#define APD_MON_CTRL_AUTO_MASK                0x00000100u
#define APD_MON_CTRL_DETECT_SHIFT             9u
#define APD_MON_CTRL_DETECT_MASK              0x00000200u
#define APD_MON_CTRL_DET_W_SHIFT              12u
#define APD_MON_CTRL_DET_W_MASK               0x0000F000u
#define APD_MON_CTRL_DET_START_SHIFT          16u
#define APD_MON_CTRL_DET_START_MASK           0xFFFF0000u

/* reference MSE of the margin, LSB 2^-16 unit^2 */
#define APD_MON_REF_OFFSET                    0x224u
#define APD_MON_REF_RESET                     0x00002B6Bu
#define APD_MON_REF_MSE_SHIFT                 0u
#define APD_MON_REF_MSE_MASK                  0x000FFFFFu

#define APD_MON_STATUS_OFFSET                 0x228u
#define APD_MON_STATUS_RESET                  0x00000000u
#define APD_MON_STATUS_DONE_SHIFT             0u
#define APD_MON_STATUS_DONE_MASK              0x00000001u
#define APD_MON_STATUS_SKEW_ERR_SHIFT         1u
#define APD_MON_STATUS_SKEW_ERR_MASK          0x00000002u
#define APD_MON_STATUS_LANE_ERR_SHIFT         2u
#define APD_MON_STATUS_LANE_ERR_MASK          0x00000004u
#define APD_MON_STATUS_APPLIED_SHIFT          3u
#define APD_MON_STATUS_APPLIED_MASK           0x00000008u
#define APD_MON_STATUS_BUSY_SHIFT             4u
#define APD_MON_STATUS_BUSY_MASK              0x00000010u

/* partner lane found on pair p */
#define APD_MON_LANES_OFFSET                  0x22Cu
#define APD_MON_LANES_RESET                   0x00000000u
#define APD_MON_LANES_SHIFT(pair)             (2u * (uint32_t)(pair))
#define APD_MON_LANES_MASK(pair)              (0x3u << APD_MON_LANES_SHIFT(pair))

/* deskew found for pair p, in the DESKEW layout */
#define APD_MON_SKEW_OFFSET                   0x230u
#define APD_MON_SKEW_RESET                    0x00000000u
#define APD_MON_SKEW_SHIFT(pair)              (8u * (uint32_t)(pair))
#define APD_MON_SKEW_MASK(pair)               (0x1Fu << APD_MON_SKEW_SHIFT(pair))

/* MSE in 2^-16 unit^2, margin in 1/8 dB sign-extended */
#define APD_MON_MSE_OFFSET(pair)              (0x340u + 8u * (uint32_t)(pair))
#define APD_MON_MSE_MASK                      0x000FFFFFu
#define APD_MON_MARGIN_OFFSET(pair)           (0x344u + 8u * (uint32_t)(pair))

/* =============================================================================
 * Timing recovery
 * ============================================================================= */
/* loop shifts reset to the slave's values, KP 2 and KI 10 */
#define APD_TIM_CTRL_OFFSET                   0x380u
#define APD_TIM_CTRL_RESET                    0x000A02F0u
#define APD_TIM_CTRL_ENABLE_SHIFT             0u
#define APD_TIM_CTRL_ENABLE_MASK              0x00000001u
#define APD_TIM_CTRL_FREEZE_SHIFT             1u
#define APD_TIM_CTRL_FREEZE_MASK              0x00000002u
#define APD_TIM_CTRL_INVERT_SHIFT             2u
#define APD_TIM_CTRL_INVERT_MASK              0x00000004u
#define APD_TIM_CTRL_PAIRS_SHIFT              4u
#define APD_TIM_CTRL_PAIRS_MASK               0x000000F0u
#define APD_TIM_CTRL_KP_SHIFT                 8u
#define APD_TIM_CTRL_KP_MASK                  0x00001F00u
#define APD_TIM_CTRL_KI_SHIFT                 16u
#define APD_TIM_CTRL_KI_MASK                  0x001F0000u

/* reference walk dwell in frames per sixteenth of a code, 0 stops the walk */
#define APD_TIM_WALK_OFFSET                   0x384u
#define APD_TIM_WALK_RESET                    0x00100001u
#define APD_TIM_WALK_TRAIN_SHIFT              0u
#define APD_TIM_WALK_TRAIN_MASK               0x0000FFFFu
#define APD_TIM_WALK_DATA_SHIFT               16u
#define APD_TIM_WALK_DATA_MASK                0xFFFF0000u

/* one-code step request, reads the pending request */
#define APD_TIM_STEP_OFFSET                   0x388u
#define APD_TIM_STEP_RESET                    0x00000000u
#define APD_TIM_STEP_UP_SHIFT                 0u
#define APD_TIM_STEP_UP_MASK                  0x00000001u
#define APD_TIM_STEP_DOWN_SHIFT               1u
#define APD_TIM_STEP_DOWN_MASK                0x00000002u

/* live values, two's complement fields */
#define APD_TIM_CODE_OFFSET                   0x38Cu
#define APD_TIM_CODE_CODE_SHIFT               0u
#define APD_TIM_CODE_CODE_MASK                0x0000007Fu
#define APD_TIM_CODE_WRAP_SHIFT               8u
#define APD_TIM_CODE_WRAP_MASK                0x0000FF00u

#define APD_TIM_PHASE_OFFSET                  0x390u
#define APD_TIM_PHASE_PHASE_SHIFT             0u
#define APD_TIM_PHASE_PHASE_MASK              0x0000FFFFu
/* REF holds the whole codes of the reference */
#define APD_TIM_PHASE_REF_SHIFT               16u
#define APD_TIM_PHASE_REF_MASK                0xFFFF0000u

#define APD_TIM_SPLIT_OFFSET                  0x394u
#define APD_TIM_SPLIT_ORIGIN_SHIFT            0u
#define APD_TIM_SPLIT_ORIGIN_MASK             0x0000000Fu
#define APD_TIM_SPLIT_FRACTION_SHIFT          8u
#define APD_TIM_SPLIT_FRACTION_MASK           0x00007F00u
#define APD_TIM_SPLIT_SUB_SHIFT               16u
#define APD_TIM_SPLIT_SUB_MASK                0x000F0000u

/* integrator in 2^-16 code per frame, sign-extended */
#define APD_TIM_INTEG_OFFSET                  0x398u
#define APD_TIM_INTEG_MASK                    0x00FFFFFFu

#define APD_TIM_STATUS_OFFSET                 0x39Cu
#define APD_TIM_STATUS_RESET                  0x00000000u
#define APD_TIM_STATUS_RANGE_SHIFT            0u
#define APD_TIM_STATUS_RANGE_MASK             0x00000001u
#define APD_TIM_STATUS_PHASE_SAT_SHIFT        1u
#define APD_TIM_STATUS_PHASE_SAT_MASK         0x00000002u

/* reference in sixteenths of a code, sign-extended */
#define APD_TIM_REF_OFFSET                    0x3A0u
#define APD_TIM_REF_MASK                      0x000FFFFFu

/* =============================================================================
 * Save store and fast retrain
 * ============================================================================= */
#define APD_STORE_CMD_OFFSET                  0x3C0u
#define APD_STORE_CMD_RESET                   0x00000000u
#define APD_STORE_CMD_SAVE_GO_SHIFT           31u
#define APD_STORE_CMD_SAVE_GO_MASK            0x80000000u

#define APD_RETRAIN_CTRL_OFFSET               0x3C4u
#define APD_RETRAIN_CTRL_RESET                0x00400000u
#define APD_RETRAIN_CTRL_MODE_SHIFT           0u
#define APD_RETRAIN_CTRL_MODE_MASK            0x00000003u
#define APD_RETRAIN_CTRL_DWELL_SHIFT          16u
#define APD_RETRAIN_CTRL_DWELL_MASK           0xFFFF0000u

/* bank b holds the set of mode b */
#define APD_STORE_STATUS_OFFSET               0x3C8u
#define APD_STORE_STATUS_RESET                0x00000000u
#define APD_STORE_STATUS_VALID_SHIFT          0u
#define APD_STORE_STATUS_VALID_MASK           0x00000007u
#define APD_STORE_STATUS_SAVE_BUSY_SHIFT      4u
#define APD_STORE_STATUS_SAVE_BUSY_MASK       0x00000010u
#define APD_STORE_STATUS_RESTORE_BUSY_SHIFT   5u
#define APD_STORE_STATUS_RESTORE_BUSY_MASK    0x00000020u
#define APD_STORE_STATUS_EMPTY_ERR_SHIFT      8u
#define APD_STORE_STATUS_EMPTY_ERR_MASK       0x00000100u
#define APD_STORE_STATUS_SAVE_ABORT_SHIFT     9u
#define APD_STORE_STATUS_SAVE_ABORT_MASK      0x00000200u
#define APD_STORE_STATUS_RESTORE_ABORT_SHIFT  10u
#define APD_STORE_STATUS_RESTORE_ABORT_MASK   0x00000400u

#define APD_STORE_COUNT_OFFSET                0x3CCu
#define APD_STORE_COUNT_RESET                 0x00000000u
#define APD_STORE_COUNT_RETRAIN_SHIFT         0u
#define APD_STORE_COUNT_RETRAIN_MASK          0x0000FFFFu
#define APD_STORE_COUNT_SAVE_SHIFT            16u
#define APD_STORE_COUNT_SAVE_MASK             0xFFFF0000u

#define APD_STORE_CYCLES_OFFSET               0x3D0u
#define APD_STORE_CYCLES_RESET                0x00000000u
#define APD_STORE_CYCLES_SAVE_SHIFT           0u
#define APD_STORE_CYCLES_SAVE_MASK            0x0000FFFFu
#define APD_STORE_CYCLES_RESTORE_SHIFT        16u
#define APD_STORE_CYCLES_RESTORE_MASK         0xFFFF0000u

#endif /* APD_REGS_H */
