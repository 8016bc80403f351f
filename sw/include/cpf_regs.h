#ifndef CPF_REGS_H
#define CPF_REGS_H

#include <stdint.h>

/* register offsets in bytes */
#define CPF_REG_ID                 0x000u
#define CPF_REG_CTRL               0x004u
#define CPF_REG_THETA              0x008u
#define CPF_REG_EPOCH              0x00Cu
#define CPF_REG_EXTRACT            0x010u
#define CPF_REG_CONF               0x014u
#define CPF_REG_TRACKER            0x018u
#define CPF_REG_ARBITER            0x01Cu
#define CPF_REG_BASELINE           0x020u
#define CPF_REG_COUNTER_CLEAR      0x024u
#define CPF_REG_WIN_BASE_LO(w)     (0x040u + 0x10u * (uint32_t)(w))
#define CPF_REG_WIN_BASE_HI(w)     (0x044u + 0x10u * (uint32_t)(w))
#define CPF_REG_WIN_LIMIT_LO(w)    (0x048u + 0x10u * (uint32_t)(w))
#define CPF_REG_WIN_LIMIT_HI(w)    (0x04Cu + 0x10u * (uint32_t)(w))
#define CPF_REG_EVENT(e)           (0x100u + 0x4u * (uint32_t)(e))

#define CPF_NUM_WINDOWS            4u
#define CPF_NUM_EVENTS             37u

/* ID */
#define CPF_ID_VALUE               0x43504601u
#define CPF_ID_RESET               CPF_ID_VALUE

/* CTRL */
#define CPF_CTRL_ENABLE_SHIFT             0u
#define CPF_CTRL_ENABLE_MASK              0x00000001u
#define CPF_CTRL_ENGINE_ENABLE_SHIFT      1u
#define CPF_CTRL_ENGINE_ENABLE_MASK       0x0000001Eu
#define CPF_CTRL_PAGE_CROSS_ALLOW_SHIFT   8u
#define CPF_CTRL_PAGE_CROSS_ALLOW_MASK    0x00000100u
#define CPF_CTRL_RESET                    0x0000001Fu

/* THETA */
#define CPF_THETA_MISS_L1_SHIFT    0u
#define CPF_THETA_MISS_L1_MASK     0x0000003Fu
#define CPF_THETA_MISS_L2_SHIFT    8u
#define CPF_THETA_MISS_L2_MASK     0x00003F00u
#define CPF_THETA_COV_SHIFT        16u
#define CPF_THETA_COV_MASK         0x00FF0000u
#define CPF_THETA_RESET            0x00200404u

/* EPOCH */
#define CPF_EPOCH_LENGTH_SHIFT     0u
#define CPF_EPOCH_LENGTH_MASK      0x0000FFFFu
#define CPF_EPOCH_USE_COUNT_SHIFT  16u
#define CPF_EPOCH_USE_COUNT_MASK   0x000F0000u
#define CPF_EPOCH_RESET            0x00040800u

/* EXTRACT */
#define CPF_EXTRACT_OFFSET_DIV_SHIFT  0u
#define CPF_EXTRACT_OFFSET_DIV_MASK   0x0000000Fu
#define CPF_EXTRACT_RESET             0x0000000Au

/* CONF */
#define CPF_CONF_INIT_SHIFT              0u
#define CPF_CONF_INIT_MASK               0x00000003u
#define CPF_CONF_PROBATION_PERIOD_SHIFT  4u
#define CPF_CONF_PROBATION_PERIOD_MASK   0x000000F0u
#define CPF_CONF_RESET                   0x000000F2u

/* TRACKER */
#define CPF_TRACKER_AGE_SHIFT      0u
#define CPF_TRACKER_AGE_MASK       0x00000FFFu
#define CPF_TRACKER_RESET          0x00000400u

/* ARBITER */
#define CPF_ARBITER_PRIORITY_CORR_SHIFT     0u
#define CPF_ARBITER_PRIORITY_CORR_MASK      0x00000003u
#define CPF_ARBITER_PRIORITY_STRIDE_SHIFT   2u
#define CPF_ARBITER_PRIORITY_STRIDE_MASK    0x0000000Cu
#define CPF_ARBITER_PRIORITY_STREAM_SHIFT   4u
#define CPF_ARBITER_PRIORITY_STREAM_MASK    0x00000030u
#define CPF_ARBITER_PRIORITY_SPATIAL_SHIFT  6u
#define CPF_ARBITER_PRIORITY_SPATIAL_MASK   0x000000C0u
#define CPF_ARBITER_ACCURACY_HIGH_SHIFT     8u
#define CPF_ARBITER_ACCURACY_HIGH_MASK      0x0000FF00u
#define CPF_ARBITER_ACCURACY_LOW_SHIFT      16u
#define CPF_ARBITER_ACCURACY_LOW_MASK       0x00FF0000u
#define CPF_ARBITER_RESET                   0x00409A57u

/* BASELINE */
#define CPF_BASELINE_STRIDE_DEGREE_SHIFT    0u
#define CPF_BASELINE_STRIDE_DEGREE_MASK     0x00000007u
#define CPF_BASELINE_STRIDE_DISTANCE_SHIFT  4u
#define CPF_BASELINE_STRIDE_DISTANCE_MASK   0x000000F0u
#define CPF_BASELINE_STREAM_DEGREE_SHIFT    8u
#define CPF_BASELINE_STREAM_DEGREE_MASK     0x00000700u
#define CPF_BASELINE_STREAM_DISTANCE_SHIFT  12u
#define CPF_BASELINE_STREAM_DISTANCE_MASK   0x0000F000u
#define CPF_BASELINE_RESET                  0x000042C2u

/* COUNTER_CLEAR, write only, reads return 0 */
#define CPF_COUNTER_CLEAR_SHIFT    0u
#define CPF_COUNTER_CLEAR_MASK     0x00000001u
#define CPF_COUNTER_CLEAR_RESET    0x00000000u

/* WIN<w> */
#define CPF_WIN_BASE_LO_SHIFT      0u
#define CPF_WIN_BASE_LO_MASK       0xFFFFFFFFu
#define CPF_WIN_BASE_HI_SHIFT      0u
#define CPF_WIN_BASE_HI_MASK       0x00000FFFu
#define CPF_WIN_LIMIT_LO_SHIFT     0u
#define CPF_WIN_LIMIT_LO_MASK      0xFFFFFFFFu
#define CPF_WIN_LIMIT_HI_SHIFT     0u
#define CPF_WIN_LIMIT_HI_MASK      0x00000FFFu
/* window enable, in WIN_LIMIT_HI */
#define CPF_WIN_ENABLE_SHIFT       31u
#define CPF_WIN_ENABLE_MASK        0x80000000u

/* reset values, window 0 and windows 1 to 3 */
#define CPF_WIN0_BASE_LO_RESET     0x00000000u
#define CPF_WIN0_BASE_HI_RESET     0x00000000u
#define CPF_WIN0_LIMIT_LO_RESET    0xFFFFFFFFu
#define CPF_WIN0_LIMIT_HI_RESET    0x80000FFFu
#define CPF_WINN_BASE_LO_RESET     0x00000000u
#define CPF_WINN_BASE_HI_RESET     0x00000000u
#define CPF_WINN_LIMIT_LO_RESET    0x00000000u
#define CPF_WINN_LIMIT_HI_RESET    0x00000000u

/* EVENT<e>, e = 0 to CPF_NUM_EVENTS - 1 */
#define CPF_EVENT_RESET            0x00000000u

/* engine identifiers, CTRL engine_enable bit is 1 + id */
#define CPF_ENGINE_CORR            0u
#define CPF_ENGINE_STRIDE          1u
#define CPF_ENGINE_STREAM          2u
#define CPF_ENGINE_SPATIAL         3u

/* requester identifiers of requests, fill beats and feedback */
#define CPF_REQ_CORR_DEMAND        0u
#define CPF_REQ_STRIDE             1u
#define CPF_REQ_STREAM             2u
#define CPF_REQ_SPATIAL            3u
#define CPF_REQ_CORR_FRIENDLY      4u
#define CPF_REQ_CORR_HOP           5u

/* event codes, the index e of EVENT<e> */
#define CPF_EV_COMMIT_DROP         0u
#define CPF_EV_TREE_ABORT          1u
#define CPF_EV_TRIGGER_BUSY        2u
#define CPF_EV_POISON              3u
#define CPF_EV_START_FULL          4u
#define CPF_EV_SOURCE_UNCONFIDENT  5u
#define CPF_EV_TABLE_MISS          6u
#define CPF_EV_BUDGET              7u
#define CPF_EV_THROTTLED           8u
#define CPF_EV_NONCANONICAL        9u
#define CPF_EV_CONTEXT             10u
#define CPF_EV_PAGE_CROSS          11u
#define CPF_EV_DUP_QUEUE           12u
#define CPF_EV_DUP_FILTER          13u
#define CPF_EV_QUEUE_FULL          14u
#define CPF_EV_TLB_MISS            15u
#define CPF_EV_TLB_FAULT           16u
#define CPF_EV_WINDOW              17u
#define CPF_EV_TRACKER_FULL        18u
#define CPF_EV_HOP_DEMOTED         19u
#define CPF_EV_PROBATION           20u
#define CPF_EV_FLUSHED             21u
#define CPF_EV_FIRST_PAGE          22u
#define CPF_EV_ALIAS               23u
#define CPF_EV_ZERO_CONFIDENCE     24u
#define CPF_EV_DISABLED            25u
#define CPF_EV_ENGINE_FULL         26u
#define CPF_EV_ISSUED              27u
#define CPF_EV_CHAIN_START         28u
#define CPF_EV_TREE_RECORDED       29u
#define CPF_EV_EDGE_WRITTEN        30u
#define CPF_EV_HOP_ISSUED          31u
#define CPF_EV_LATE                32u
#define CPF_EV_LATE_HELD           33u
#define CPF_EV_SHADOW              34u
#define CPF_EV_SHADOW_USE          35u
#define CPF_EV_LOAD_SILENCED       36u

#endif /* CPF_REGS_H */
