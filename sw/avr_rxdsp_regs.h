#ifndef AVR_RXDSP_REGS_H
#define AVR_RXDSP_REGS_H

#include <stdint.h>

/* identification */
#define AVR_ID                      0x000u
#define AVR_ID_VALUE                0x41565258u
#define AVR_BUILD                   0x004u
#define AVR_BUILD_SYMBOLS_SHIFT     0u
#define AVR_BUILD_SYMBOLS_MASK      0x000000FFu
#define AVR_BUILD_SUB_ADCS_SHIFT    8u
#define AVR_BUILD_SUB_ADCS_MASK     0x0000FF00u
#define AVR_BUILD_TAPS_SHIFT        16u
#define AVR_BUILD_TAPS_MASK         0x00FF0000u
#define AVR_BUILD_LANES_SHIFT       24u
#define AVR_BUILD_LANES_MASK        0x0F000000u

/* control */
#define AVR_CTRL                    0x008u
#define AVR_CTRL_RESET              0x00000000u
#define AVR_CTRL_DP_RESET           (1u << 0)

#define AVR_CMD                     0x00Cu
#define AVR_CMD_FFE_SWAP            (1u << 0)
#define AVR_CMD_CDR_STEP_UP         (1u << 1)
#define AVR_CMD_CDR_STEP_DOWN       (1u << 2)
#define AVR_CMD_HUNT_RESTART        (1u << 3)
#define AVR_CMD_START_LOAD          (1u << 4)

#define AVR_STATUS                  0x010u
#define AVR_STATUS_DP_RESET_ACTIVE  (1u << 0)
#define AVR_STATUS_CDR_LOCK         (1u << 1)
#define AVR_STATUS_CW_LOCK          (1u << 2)
#define AVR_STATUS_FFE_BANK         (1u << 3)
#define AVR_STATUS_AUTO             (1u << 4)
#define AVR_STATUS_SIGNAL_LOW       (1u << 5)
#define AVR_STATUS_CDR_EYE_LOCK     (1u << 6)
#define AVR_STATUS_STEP_SHIFT       8u
#define AVR_STATUS_STEP_MASK        0x00000700u

#define AVR_ENABLE                  0x014u
#define AVR_ENABLE_RESET            0x00000000u
#define AVR_ENABLE_CDR_EN           (1u << 0)
#define AVR_ENABLE_HUNT_EN          (1u << 1)
#define AVR_ENABLE_OUTPUT_EN        (1u << 2)
#define AVR_ENABLE_EYE_ARM          (1u << 3)
#define AVR_ENABLE_ADAPT_TAPS       (1u << 4)
#define AVR_ENABLE_ADAPT_ESTIMATES  (1u << 5)
#define AVR_ENABLE_ADAPT_LEVELS     (1u << 6)
#define AVR_ENABLE_ADAPT_TRIMS      (1u << 7)
#define AVR_ENABLE_ADAPT_SLOPES     (1u << 8)

#define AVR_DEC_CFG                 0x018u
#define AVR_DEC_CFG_RESET           0x00000000u
#define AVR_DEC_CFG_CHASE_EN        (1u << 0)
#define AVR_DEC_CFG_PRECODE_EN      (1u << 1)

#define AVR_DEC_STATUS              0x01Cu
#define AVR_DEC_STATUS_CHASE        (1u << 0)
#define AVR_DEC_STATUS_PRECODE      (1u << 1)

/* sample correction */
#define AVR_TRIM(k)                 (0x100u + 4u * (uint32_t)(k))
#define AVR_TRIM_RESET              0x01000000u
#define AVR_TRIM_OFFSET_SHIFT       0u
#define AVR_TRIM_OFFSET_MASK        0x000000FFu
#define AVR_TRIM_GAIN_SHIFT         16u
#define AVR_TRIM_GAIN_MASK          0x01FF0000u

#define AVR_CAP_STAT_CFG            0x180u
#define AVR_CAP_STAT_CFG_RESET      0x0000000Au
#define AVR_CAP_STAT_CFG_WINDOW_SHIFT 0u
#define AVR_CAP_STAT_CFG_WINDOW_MASK  0x0000000Fu
#define AVR_CAP_STAT_CFG_SELECT_SHIFT 8u
#define AVR_CAP_STAT_CFG_SELECT_MASK  0x00001F00u
#define AVR_CAP_STAT_SUM            0x184u
#define AVR_CAP_STAT_MAG            0x188u

/* equalizer */
#define AVR_FFE_SHADOW(t)           (0x200u + 4u * (uint32_t)(t))
#define AVR_FFE_ACTIVE(t)           (0x280u + 4u * (uint32_t)(t))
#define AVR_FFE_COEF_MASK           0x000000FFu
#define AVR_FFE_MAIN_TAP            4u
#define AVR_FFE_MAIN_RESET          0x00000040u

/* clock recovery */
#define AVR_CDR_CFG                 0x300u
#define AVR_CDR_CFG_RESET_LARGE     0x00000F07u
#define AVR_CDR_CFG_RESET_SMALL     0x00001008u
#define AVR_CDR_CFG_KP_SHIFT_SHIFT  0u
#define AVR_CDR_CFG_KP_SHIFT_MASK   0x0000001Fu
#define AVR_CDR_CFG_KI_SHIFT_SHIFT  8u
#define AVR_CDR_CFG_KI_SHIFT_MASK   0x00001F00u
#define AVR_CDR_CFG_HOLD            (1u << 16)

#define AVR_CDR_LOCK_CFG            0x304u
#define AVR_CDR_LOCK_CFG_RESET      0x08232008u
#define AVR_CDR_LOCK_CFG_WINDOW_SHIFT    0u
#define AVR_CDR_LOCK_CFG_WINDOW_MASK     0x0000000Fu
#define AVR_CDR_LOCK_CFG_THRESHOLD_SHIFT 8u
#define AVR_CDR_LOCK_CFG_THRESHOLD_MASK  0x0000FF00u
#define AVR_CDR_LOCK_CFG_LOCK_WINDOWS_SHIFT   16u
#define AVR_CDR_LOCK_CFG_LOCK_WINDOWS_MASK    0x000F0000u
#define AVR_CDR_LOCK_CFG_UNLOCK_WINDOWS_SHIFT 20u
#define AVR_CDR_LOCK_CFG_UNLOCK_WINDOWS_MASK  0x00F00000u
#define AVR_CDR_LOCK_CFG_SAT_MAX_SHIFT   24u
#define AVR_CDR_LOCK_CFG_SAT_MAX_MASK    0xFF000000u

#define AVR_CDR_STATUS              0x308u
#define AVR_CDR_STATUS_CODE_SHIFT   0u
#define AVR_CDR_STATUS_CODE_MASK    0x0000003Fu
#define AVR_CDR_STATUS_LOCK         (1u << 8)
#define AVR_CDR_STATUS_EYE_LOCK     (1u << 9)
#define AVR_CDR_STATUS_ACQUIRE      (1u << 10)
#define AVR_CDR_STATUS_ROTATION     (1u << 11)
#define AVR_CDR_INTEG               0x30Cu
#define AVR_CDR_PHASE               0x310u

#define AVR_CDR_ACQ_CFG             0x314u
#define AVR_CDR_ACQ_CFG_RESET_LARGE 0x01160323u
#define AVR_CDR_ACQ_CFG_RESET_SMALL 0x01150324u
#define AVR_CDR_ACQ_CFG_WINDOW_SHIFT     0u
#define AVR_CDR_ACQ_CFG_WINDOW_MASK      0x00000007u
#define AVR_CDR_ACQ_CFG_FAST_LOG2_SHIFT  4u
#define AVR_CDR_ACQ_CFG_FAST_LOG2_MASK   0x00000030u
#define AVR_CDR_ACQ_CFG_STEP_SHIFT_SHIFT 8u
#define AVR_CDR_ACQ_CFG_STEP_SHIFT_MASK  0x00001F00u
#define AVR_CDR_ACQ_CFG_ROT_LOG2_SHIFT   16u
#define AVR_CDR_ACQ_CFG_ROT_LOG2_MASK    0x00070000u
#define AVR_CDR_ACQ_CFG_KI_EXTRA_SHIFT   20u
#define AVR_CDR_ACQ_CFG_KI_EXTRA_MASK    0x00300000u
#define AVR_CDR_ACQ_CFG_FD_EN            (1u << 24)

#define AVR_CDR_LIMIT_CFG           0x318u
#define AVR_CDR_LIMIT_CFG_RESET     0x000020F8u
#define AVR_CDR_LIMIT_CFG_INTEG_LIMIT_SHIFT 0u
#define AVR_CDR_LIMIT_CFG_INTEG_LIMIT_MASK  0x000000FFu
#define AVR_CDR_LIMIT_CFG_WRAP_MIN_SHIFT    8u
#define AVR_CDR_LIMIT_CFG_WRAP_MIN_MASK     0x0000FF00u

#define AVR_CDR_EYE_CFG             0x31Cu
#define AVR_CDR_EYE_CFG_RESET       0x00006017u
#define AVR_CDR_EYE_CFG_FRACTION_SHIFT  0u
#define AVR_CDR_EYE_CFG_FRACTION_MASK   0x0000003Fu
#define AVR_CDR_EYE_CFG_EYE_LIMIT_SHIFT 8u
#define AVR_CDR_EYE_CFG_EYE_LIMIT_MASK  0x0000FF00u

#define AVR_CDR_EYE_COUNT           0x320u
#define AVR_CDR_EYE_COUNT_MASK      0x007FFFFFu
#define AVR_CDR_FD_COUNT            0x324u
#define AVR_CDR_FD_COUNT_MASK       0x0000FFFFu

#define AVR_CDR_ROT_CFG             0x328u
#define AVR_CDR_ROT_CFG_RESET_LARGE 0x0D950C82u
#define AVR_CDR_ROT_CFG_RESET_SMALL 0x0D8B0CA8u
#define AVR_CDR_ROT_CFG_FAST_MANT_SHIFT 0u
#define AVR_CDR_ROT_CFG_FAST_MANT_MASK  0x000000FFu
#define AVR_CDR_ROT_CFG_FAST_EXP_SHIFT  8u
#define AVR_CDR_ROT_CFG_FAST_EXP_MASK   0x00001F00u
#define AVR_CDR_ROT_CFG_ROT_MANT_SHIFT  16u
#define AVR_CDR_ROT_CFG_ROT_MANT_MASK   0x00FF0000u
#define AVR_CDR_ROT_CFG_ROT_EXP_SHIFT   24u
#define AVR_CDR_ROT_CFG_ROT_EXP_MASK    0x1F000000u
#define AVR_CDR_ROT_SUM             0x32Cu

#define AVR_CDR_MAG_CFG             0x330u
#define AVR_CDR_MAG_CFG_RESET       0x00010421u
#define AVR_CDR_MAG_CFG_MARGIN_SHIFT 0u
#define AVR_CDR_MAG_CFG_MARGIN_MASK  0x00000007u
#define AVR_CDR_MAG_CFG_RISE_SHIFT   4u
#define AVR_CDR_MAG_CFG_RISE_MASK    0x00000070u
#define AVR_CDR_MAG_CFG_CREEP_SHIFT  8u
#define AVR_CDR_MAG_CFG_CREEP_MASK   0x00000700u
#define AVR_CDR_MAG_CFG_ENABLE       (1u << 16)
#define AVR_CDR_MAG_SUM             0x334u
#define AVR_CDR_MAG_FLOOR           0x338u

/* detector */
#define AVR_DET_TARGET              0x400u
#define AVR_DET_TARGET_RESET        0x00002040u
#define AVR_DET_TARGET_H0_SHIFT     0u
#define AVR_DET_TARGET_H0_MASK      0x000000FFu
#define AVR_DET_TARGET_H1_SHIFT     8u
#define AVR_DET_TARGET_H1_MASK      0x0000FF00u

#define AVR_DET_LEVELS              0x404u
#define AVR_DET_LEVELS_RESET        0x3C14ECC4u
#define AVR_DET_LEVELS_SHIFT(l)     (8u * (uint32_t)(l))

#define AVR_DET_CFG                 0x408u
#define AVR_DET_CFG_RESET           0x00000002u
#define AVR_DET_CFG_REL_SHIFT_MASK  0x0000000Fu

/* codeword lock */
#define AVR_CW_STATUS               0x500u
#define AVR_CW_STATUS_STATE_SHIFT   0u
#define AVR_CW_STATUS_STATE_MASK    0x00000003u
#define AVR_CW_STATUS_OFFSET_SHIFT  8u
#define AVR_CW_STATUS_OFFSET_MASK   0x0000FF00u
#define AVR_CW_STATUS_EPOCH_SHIFT   16u
#define AVR_CW_STATUS_EPOCH_MASK    0x00030000u
#define AVR_CW_STATE_HUNT           0u
#define AVR_CW_STATE_CONFIRM        1u
#define AVR_CW_STATE_LOCKED         2u

#define AVR_CW_COUNT                0x504u
#define AVR_CW_COUNT_MOVES_SHIFT    0u
#define AVR_CW_COUNT_MOVES_MASK     0x0000FFFFu
#define AVR_CW_COUNT_LOSSES_SHIFT   16u
#define AVR_CW_COUNT_LOSSES_MASK    0xFFFF0000u

#define AVR_CW_COSET                0x508u
#define AVR_CW_COSET_A_MASK         0x0000FFFFu
#define AVR_CW_COSET_B_SHIFT        16u
#define AVR_CW_COSET_B_MASK         0xFFFF0000u

#define AVR_CW_PROGRESS                     0x50Cu
#define AVR_CW_PROGRESS_CANDIDATE_SHIFT     0u
#define AVR_CW_PROGRESS_CANDIDATE_MASK      0x000000FFu
#define AVR_CW_PROGRESS_CONFIRMED_SHIFT     8u
#define AVR_CW_PROGRESS_CONFIRMED_MASK      0x0000FF00u
#define AVR_CW_PROGRESS_WINDOW_ERRORS_SHIFT 16u
#define AVR_CW_PROGRESS_WINDOW_ERRORS_MASK  0x00FF0000u
#define AVR_CW_PROGRESS_SYNDROME_RUN_SHIFT  24u
#define AVR_CW_PROGRESS_SYNDROME_RUN_MASK   0xFF000000u

/* adaptation */
#define AVR_ADAPT_CTRL              0x600u
#define AVR_ADAPT_CTRL_RESET        0x00000000u
#define AVR_ADAPT_CTRL_MANUAL_SHIFT 0u
#define AVR_ADAPT_CTRL_MANUAL_MASK  0x0000001Fu
#define AVR_ADAPT_CTRL_FREEZE_SHIFT 8u
#define AVR_ADAPT_CTRL_FREEZE_MASK  0x00001F00u
#define AVR_ADAPT_GROUP_TAPS        (1u << 0)
#define AVR_ADAPT_GROUP_ESTIMATES   (1u << 1)
#define AVR_ADAPT_GROUP_LEVELS      (1u << 2)
#define AVR_ADAPT_GROUP_TRIMS       (1u << 3)
#define AVR_ADAPT_GROUP_SLOPES      (1u << 4)

#define AVR_ADAPT_STEP              0x604u
#define AVR_ADAPT_STEP_RESET        0x00654676u
#define AVR_ADAPT_STEP_TAPS_SHIFT   0u
#define AVR_ADAPT_STEP_TAPS_MASK    0x0000000Fu
#define AVR_ADAPT_STEP_ESTIMATES_SHIFT 4u
#define AVR_ADAPT_STEP_ESTIMATES_MASK  0x000000F0u
#define AVR_ADAPT_STEP_LEVELS_SHIFT 8u
#define AVR_ADAPT_STEP_LEVELS_MASK  0x00000F00u
#define AVR_ADAPT_STEP_TRIMS_SHIFT  12u
#define AVR_ADAPT_STEP_TRIMS_MASK   0x0000F000u
#define AVR_ADAPT_STEP_SLOPES_SHIFT 16u
#define AVR_ADAPT_STEP_SLOPES_MASK  0x000F0000u
#define AVR_ADAPT_STEP_TAPS_LOCK_SHIFT 20u
#define AVR_ADAPT_STEP_TAPS_LOCK_MASK  0x00F00000u

#define AVR_ADAPT_CFG               0x608u
#define AVR_ADAPT_CFG_RESET         0x00406005u
#define AVR_ADAPT_CFG_DECIM_SHIFT   0u
#define AVR_ADAPT_CFG_DECIM_MASK    0x0000000Fu
#define AVR_ADAPT_CFG_RATIO_SHIFT   8u
#define AVR_ADAPT_CFG_RATIO_MASK    0x0000FF00u
#define AVR_ADAPT_CFG_SLOPE_THRESHOLD_SHIFT 16u
#define AVR_ADAPT_CFG_SLOPE_THRESHOLD_MASK  0x00FF0000u

#define AVR_ADAPT_STATUS            0x60Cu
#define AVR_ADAPT_STATUS_OWNED_SHIFT   0u
#define AVR_ADAPT_STATUS_OWNED_MASK    0x0000001Fu
#define AVR_ADAPT_STATUS_ACTIVE_SHIFT  8u
#define AVR_ADAPT_STATUS_ACTIVE_MASK   0x00001F00u
#define AVR_ADAPT_STATUS_UPDATES_SHIFT 16u
#define AVR_ADAPT_STATUS_UPDATES_MASK  0xFFFF0000u

#define AVR_START_TARGET            0x610u
#define AVR_START_TARGET_RESET      0x00001428u
#define AVR_START_LEVELS            0x614u
#define AVR_START_LEVELS_RESET      0x3C14ECC4u
#define AVR_START_SLOPE(m)          (0x640u + 4u * (uint32_t)(m))
#define AVR_START_SLOPE_RESET_0     0x000000FBu
#define AVR_START_SLOPE_RESET_1     0x00000009u
#define AVR_START_SLOPE_RESET_2     0x000000ECu
#define AVR_START_SLOPE_RESET_3     0x0000003Eu
#define AVR_START_SLOPE_RESET_4     0x00000018u
#define AVR_START_SLOPE_RESET_5     0x000000C5u
#define AVR_START_SLOPE_RESET_6     0x000000F2u
#define AVR_START_SLOPE_TAP_MASK    0x000000FFu
#define AVR_START_TAP(t)            (0x680u + 4u * (uint32_t)(t))
#define AVR_START_TAP_PRE_RESET     0x000000F8u
#define AVR_START_TAP_MAIN_RESET    0x00000040u
#define AVR_START_TAP_POST_RESET    0x000000E8u
#define AVR_START_TRIM(k)           (0x700u + 4u * (uint32_t)(k))
#define AVR_START_TRIM_RESET        0x01000000u

/* sequencer */
#define AVR_SEQ_CTRL                0x800u
#define AVR_SEQ_CTRL_RESET          0x00000400u
#define AVR_SEQ_CTRL_AUTO           (1u << 0)
#define AVR_SEQ_CTRL_EYE_GATE       (1u << 1)
#define AVR_SEQ_CTRL_LOCK_LIMIT_SHIFT 8u
#define AVR_SEQ_CTRL_LOCK_LIMIT_MASK  0x00000F00u

#define AVR_SEQ_CDR_TIMEOUT         0x804u
#define AVR_SEQ_CDR_TIMEOUT_RESET   0x00000200u
#define AVR_SEQ_EQ_DWELL            0x808u
#define AVR_SEQ_EQ_DWELL_RESET      0x00000020u
#define AVR_SEQ_EST_DWELL           0x80Cu
#define AVR_SEQ_EST_DWELL_RESET     0x00000200u
#define AVR_SEQ_EST_TIMEOUT         0x810u
#define AVR_SEQ_EST_TIMEOUT_RESET   0x00000400u
#define AVR_SEQ_LOCK_TIMEOUT        0x814u
#define AVR_SEQ_LOCK_TIMEOUT_RESET  0x00000080u
#define AVR_SEQ_TIME_MASK           0x0000FFFFu
#define AVR_SEQ_TIME_UNIT           16u

#define AVR_SEQ_LOS_CFG             0x818u
#define AVR_SEQ_LOS_CFG_RESET       0x00000806u
#define AVR_SEQ_LOS_CFG_WINDOW_SHIFT    0u
#define AVR_SEQ_LOS_CFG_WINDOW_MASK     0x0000000Fu
#define AVR_SEQ_LOS_CFG_THRESHOLD_SHIFT 8u
#define AVR_SEQ_LOS_CFG_THRESHOLD_MASK  0x0000FF00u

#define AVR_SEQ_STATUS              0x81Cu
#define AVR_SEQ_STATUS_STEP_SHIFT   0u
#define AVR_SEQ_STATUS_STEP_MASK    0x00000007u
#define AVR_SEQ_STATUS_CAUSE_SHIFT  4u
#define AVR_SEQ_STATUS_CAUSE_MASK   0x000000F0u
#define AVR_SEQ_STATUS_LOCK_TIMEOUTS_SHIFT 8u
#define AVR_SEQ_STATUS_LOCK_TIMEOUTS_MASK  0x00000F00u
#define AVR_SEQ_STATUS_SIGNAL_LOW   (1u << 12)
#define AVR_SEQ_STATUS_EYE_ARM      (1u << 13)

#define AVR_SEQ_STEP_IDLE           0u
#define AVR_SEQ_STEP_CDR_ACQUIRE    1u
#define AVR_SEQ_STEP_EQ_ADAPT       2u
#define AVR_SEQ_STEP_EST_ADAPT      3u
#define AVR_SEQ_STEP_CW_LOCK        4u
#define AVR_SEQ_STEP_DATA_VALID     5u

#define AVR_SEQ_CAUSE_NONE          0u
#define AVR_SEQ_CAUSE_LOS           1u
#define AVR_SEQ_CAUSE_PHASE_LOSS    2u
#define AVR_SEQ_CAUSE_EYE_LOSS      3u
#define AVR_SEQ_CAUSE_CW_LOSS       4u
#define AVR_SEQ_CAUSE_CDR_TIMEOUT   5u
#define AVR_SEQ_CAUSE_EST_TIMEOUT   6u
#define AVR_SEQ_CAUSE_LOCK_TIMEOUT  7u
#define AVR_SEQ_CAUSE_LOCK_LIMIT    8u

#define AVR_SEQ_LOS_STAT            0x820u
#define AVR_SEQ_LOS_STAT_MASK       0x3FFFFFFFu

/* restart counters, low half then high half of each register */
#define AVR_SEQ_RESTARTS_A          0x824u
#define AVR_SEQ_RESTARTS_B          0x828u
#define AVR_SEQ_RESTARTS_C          0x82Cu
#define AVR_SEQ_RESTARTS_D          0x830u
#define AVR_SEQ_RESTARTS_LOW_MASK   0x0000FFFFu
#define AVR_SEQ_RESTARTS_HIGH_SHIFT 16u
#define AVR_SEQ_RESTARTS_HIGH_MASK  0xFFFF0000u

/* monitors */
#define AVR_MON_CFG                 0x900u
#define AVR_MON_CFG_RESET           0x00000000u
#define AVR_MON_CFG_PRBS_SEL_SHIFT  0u
#define AVR_MON_CFG_PRBS_SEL_MASK   0x00000003u
#define AVR_MON_CFG_PRBS_INVERT     (1u << 4)
#define AVR_MON_CFG_HIST_ENABLE     (1u << 8)
#define AVR_MON_CFG_HIST_DECIM_SHIFT 12u
#define AVR_MON_CFG_HIST_DECIM_MASK  0x0000F000u
#define AVR_MON_CFG_HIST_LOW_SHIFT  16u
#define AVR_MON_CFG_HIST_LOW_MASK   0x00FF0000u
#define AVR_MON_CFG_HIST_SHIFT_SHIFT 24u
#define AVR_MON_CFG_HIST_SHIFT_MASK  0x07000000u
#define AVR_MON_PRBS7               0u
#define AVR_MON_PRBS15              1u
#define AVR_MON_PRBS31              2u
#define AVR_MON_PRBS_IDLE           3u

#define AVR_MON_CMD                 0x904u
#define AVR_MON_CMD_SNAPSHOT        (1u << 0)
#define AVR_MON_CMD_CLEAR           (1u << 1)
#define AVR_MON_CMD_HIST_CLEAR      (1u << 2)
#define AVR_MON_CMD_PRBS_RESYNC     (1u << 3)

#define AVR_MON_STATUS              0x908u
#define AVR_MON_STATUS_PRBS_LOCK    (1u << 0)

/* counter snapshots */
#define AVR_MON_DISAGREE            0x910u
#define AVR_MON_COMPARED            0x914u
#define AVR_FEC_CODEWORDS(l)        (0x920u + 0x10u * (uint32_t)(l))
#define AVR_FEC_CORRECTED(l)        (0x924u + 0x10u * (uint32_t)(l))
#define AVR_FEC_UNCORRECTABLE(l)    (0x928u + 0x10u * (uint32_t)(l))
#define AVR_FEC_BITS(l)             (0x92Cu + 0x10u * (uint32_t)(l))
#define AVR_PRBS_ERRORS             0x940u
#define AVR_PRBS_BITS               0x944u

/* level histograms, 32 bins per slicer level */
#define AVR_HIST_LEVELS             4u
#define AVR_HIST_BINS               32u
#define AVR_HIST_INDEX              0x980u
#define AVR_HIST_INDEX_RESET        0x00000000u
#define AVR_HIST_INDEX_LEVEL_SHIFT  0u
#define AVR_HIST_INDEX_LEVEL_MASK   0x00000003u
#define AVR_HIST_INDEX_BIN_SHIFT    2u
#define AVR_HIST_INDEX_BIN_MASK     0x0000007Cu
#define AVR_HIST_DATA               0x984u
#define AVR_HIST_DATA_COUNT_MASK    0x0000FFFFu

/* timing correction */
#define AVR_TC_CFG                  0xA00u
#define AVR_TC_CFG_RESET            0x00008801u
#define AVR_TC_CFG_ENABLE           (1u << 0)
#define AVR_TC_CFG_GAIN_SHIFT       8u
#define AVR_TC_CFG_GAIN_MASK        0x0000FF00u
#define AVR_TC_SLOPE_TAPS           7u
#define AVR_TC_SLOPE_LEAD           4u
#define AVR_SLOPE(m)                (0xA40u + 4u * (uint32_t)(m))
#define AVR_SLOPE_RESET_0           0x000000FBu
#define AVR_SLOPE_RESET_1           0x00000009u
#define AVR_SLOPE_RESET_2           0x000000ECu
#define AVR_SLOPE_RESET_3           0x0000003Eu
#define AVR_SLOPE_RESET_4           0x00000018u
#define AVR_SLOPE_RESET_5           0x000000C5u
#define AVR_SLOPE_RESET_6           0x000000F2u
#define AVR_SLOPE_TAP_MASK          0x000000FFu

#endif
