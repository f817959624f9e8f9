/* =============================================================================
 * kcf_regs.h
 * Kohima-CFR register offsets, fields and reset values
 * ============================================================================= */

#ifndef KCF_REGS_H
#define KCF_REGS_H

/* -----------------------------------------------------------------------------
 * Build parameters
 * ----------------------------------------------------------------------------- */

#ifdef KCF_BUILD_SMALL
#define KCF_LANES                       1u
#define KCF_CARRIERS                    4u
#define KCF_ITERATIONS                  2u
#define KCF_GENERATORS                  6u
#define KCF_SLOTS                       8u
#define KCF_LATENCY_BEATS               478u
#define KCF_BUILD_RESET                 0x00084621u
#else
#define KCF_LANES                       2u
#define KCF_CARRIERS                    8u
#define KCF_ITERATIONS                  3u
#define KCF_GENERATORS                  8u
#define KCF_SLOTS                       16u
#define KCF_LATENCY_BEATS               480u
#define KCF_BUILD_RESET                 0x00108832u
#endif

#define KCF_PROTO_WORDS                 128u
#define KCF_GUARD_MIN                   4u
#define KCF_GUARD_MAX                   64u

/* -----------------------------------------------------------------------------
 * Register offsets
 * ----------------------------------------------------------------------------- */

#define KCF_ID                          0x000u
#define KCF_BUILD                       0x004u
#define KCF_LATENCY                     0x008u
#define KCF_CTRL                        0x010u
#define KCF_STATUS                      0x014u
#define KCF_FLAGS                       0x018u
#define KCF_DP_ENABLE                   0x020u
#define KCF_DP_THRESHOLD                0x024u
#define KCF_DP_GUARD                    0x028u
#define KCF_ACT_ENABLE                  0x030u
#define KCF_ACT_THRESHOLD               0x034u
#define KCF_ACT_GUARD                   0x038u
#define KCF_FAIR_STEP                   0x040u
#define KCF_FAIR_FLOOR                  0x044u
#define KCF_FAIR_CEILING                0x048u
#define KCF_PROTO_ADDR                  0x050u
#define KCF_PROTO_DATA                  0x054u
#define KCF_PULSE_CENTER                0x060u
#define KCF_WINDOW_COUNT                0x064u

/* Carrier k, 0 to KCF_CARRIERS - 1 */
#define KCF_CAR_OFFSET(k)               (0x100u + 16u * (unsigned)(k))
#define KCF_CAR_CONFIG(k)               (0x104u + 16u * (unsigned)(k))
#define KCF_CAR_BUDGET(k)               (0x108u + 16u * (unsigned)(k))
#define KCF_ACT_OFFSET(k)               (0x200u + 16u * (unsigned)(k))
#define KCF_ACT_CONFIG(k)               (0x204u + 16u * (unsigned)(k))
#define KCF_ACT_BUDGET(k)               (0x208u + 16u * (unsigned)(k))
#define KCF_CAR_POWER(k)                (0x400u + 16u * (unsigned)(k))
#define KCF_CAR_EVM(k)                  (0x404u + 16u * (unsigned)(k))
#define KCF_CAR_WEIGHT(k)               (0x408u + 16u * (unsigned)(k))
#define KCF_CAR_LOGW(k)                 (0x40Cu + 16u * (unsigned)(k))

/* Prototype slot s, 0 to KCF_SLOTS - 1 */
#define KCF_SLOT_ENERGY(s)              (0x300u + 4u * (unsigned)(s))
#define KCF_SLOT_WIDTH(s)               (0x340u + 4u * (unsigned)(s))

/* Iteration i, 0 to KCF_ITERATIONS - 1 */
#define KCF_DP_LEVEL(i)                 (0x070u + 4u * (unsigned)(i))
#define KCF_ACT_LEVEL(i)                (0x080u + 4u * (unsigned)(i))
#define KCF_ACCEPTED_LAST(i)            (0x500u + 32u * (unsigned)(i))
#define KCF_MERGED_LAST(i)              (0x504u + 32u * (unsigned)(i))
#define KCF_DROPPED_LAST(i)             (0x508u + 32u * (unsigned)(i))
#define KCF_ACCEPTED_TOTAL(i)           (0x510u + 32u * (unsigned)(i))
#define KCF_MERGED_TOTAL(i)             (0x514u + 32u * (unsigned)(i))
#define KCF_DROPPED_TOTAL(i)            (0x518u + 32u * (unsigned)(i))

#define KCF_RESIDUAL_LAST               0x580u
#define KCF_RESIDUAL_TOTAL              0x584u

/* -----------------------------------------------------------------------------
 * Fields
 * ----------------------------------------------------------------------------- */

/* BUILD */
#define KCF_BUILD_LANES_SHIFT           0u
#define KCF_BUILD_LANES_MASK            0x0000000Fu
#define KCF_BUILD_ITERATIONS_SHIFT      4u
#define KCF_BUILD_ITERATIONS_MASK       0x000000F0u
#define KCF_BUILD_GENERATORS_SHIFT      8u
#define KCF_BUILD_GENERATORS_MASK       0x00000F00u
#define KCF_BUILD_CARRIERS_SHIFT        12u
#define KCF_BUILD_CARRIERS_MASK         0x0000F000u
#define KCF_BUILD_SLOTS_SHIFT           16u
#define KCF_BUILD_SLOTS_MASK            0x001F0000u

/* CTRL */
#define KCF_CTRL_COMMIT_SHIFT           0u
#define KCF_CTRL_COMMIT_MASK            0x00000001u
#define KCF_CTRL_STATS_CLEAR_SHIFT      1u
#define KCF_CTRL_STATS_CLEAR_MASK       0x00000002u

/* STATUS */
#define KCF_STATUS_BANK_VALID_SHIFT     0u
#define KCF_STATUS_BANK_VALID_MASK      0x00000001u
#define KCF_STATUS_BUILDING_SHIFT       1u
#define KCF_STATUS_BUILDING_MASK        0x00000002u
#define KCF_STATUS_PULSE_READY_SHIFT    2u
#define KCF_STATUS_PULSE_READY_MASK     0x00000004u
#define KCF_STATUS_ACTIVE_BANK_SHIFT    3u
#define KCF_STATUS_ACTIVE_BANK_MASK     0x00000008u

/* FLAGS */
#define KCF_FLAGS_OVERRUN_SHIFT         0u
#define KCF_FLAGS_OVERRUN_MASK          0x00000001u
#define KCF_FLAGS_MISSING_REPORT_SHIFT  1u
#define KCF_FLAGS_MISSING_REPORT_MASK   0x00000002u
#define KCF_FLAGS_ZERO_POWER_SHIFT      2u
#define KCF_FLAGS_ZERO_POWER_MASK       0x00000004u
#define KCF_FLAGS_PROTO_REFUSED_SHIFT   3u
#define KCF_FLAGS_PROTO_REFUSED_MASK    0x00000008u
#define KCF_FLAGS_SIDEBAND_INDEX_SHIFT  4u
#define KCF_FLAGS_SIDEBAND_INDEX_MASK   0x00000010u
#define KCF_FLAGS_SHORT_WINDOW_SHIFT    5u
#define KCF_FLAGS_SHORT_WINDOW_MASK     0x00000020u
#define KCF_FLAGS_QUIET_WINDOW_SHIFT    6u
#define KCF_FLAGS_QUIET_WINDOW_MASK     0x00000040u
#define KCF_FLAGS_EMPTY_BAND_SHIFT      7u
#define KCF_FLAGS_EMPTY_BAND_MASK       0x00000080u
#define KCF_FLAGS_ALL_MASK              0x000000FFu

/* DP_ENABLE and ACT_ENABLE */
#define KCF_ENABLE_SHIFT                0u
#define KCF_ENABLE_MASK                 0x00000001u

/* DP_THRESHOLD and ACT_THRESHOLD, Q0.16 */
#define KCF_THRESHOLD_SHIFT             0u
#define KCF_THRESHOLD_MASK              0x0000FFFFu

/* DP_GUARD and ACT_GUARD, detection samples */
#define KCF_GUARD_SHIFT                 0u
#define KCF_GUARD_MASK                  0x0000007Fu

/* DP_LEVEL and ACT_LEVEL, Q1.15 */
#define KCF_LEVEL_SHIFT                 0u
#define KCF_LEVEL_MASK                  0x0000FFFFu

/* FAIR_STEP Q0.16, FAIR_FLOOR and FAIR_CEILING Q5.11 signed */
#define KCF_FAIR_STEP_SHIFT             0u
#define KCF_FAIR_STEP_MASK              0x0000FFFFu
#define KCF_FAIR_FLOOR_SHIFT            0u
#define KCF_FAIR_FLOOR_MASK             0x0000FFFFu
#define KCF_FAIR_CEILING_SHIFT          0u
#define KCF_FAIR_CEILING_MASK           0x0000FFFFu

/* PROTO_ADDR */
#define KCF_PROTO_ADDR_WORD_SHIFT       0u
#define KCF_PROTO_ADDR_WORD_MASK        0x0000007Fu
#define KCF_PROTO_ADDR_SLOT_SHIFT       8u
#define KCF_PROTO_ADDR_SLOT_MASK        0x00000F00u

/* PROTO_DATA, two Q1.15 coefficients per word */
#define KCF_PROTO_DATA_ODD_SHIFT        0u
#define KCF_PROTO_DATA_ODD_MASK         0x0000FFFFu
#define KCF_PROTO_DATA_EVEN_SHIFT       16u
#define KCF_PROTO_DATA_EVEN_MASK        0xFFFF0000u

/* PULSE_CENTER, Q2.14 */
#define KCF_PULSE_CENTER_I_SHIFT        0u
#define KCF_PULSE_CENTER_I_MASK         0x0000FFFFu
#define KCF_PULSE_CENTER_Q_SHIFT        16u
#define KCF_PULSE_CENTER_Q_MASK         0xFFFF0000u

/* CAR_OFFSET and ACT_OFFSET, signed, Fs / 2^32 */
#define KCF_CAR_OFFSET_SHIFT            0u
#define KCF_CAR_OFFSET_MASK             0xFFFFFFFFu

/* CAR_CONFIG and ACT_CONFIG */
#define KCF_CAR_CONFIG_ENABLE_SHIFT     0u
#define KCF_CAR_CONFIG_ENABLE_MASK      0x00000001u
#define KCF_CAR_CONFIG_SLOT_SHIFT       8u
#define KCF_CAR_CONFIG_SLOT_MASK        0x00000F00u

/* CAR_BUDGET and ACT_BUDGET, LSB 2^-16 */
#define KCF_CAR_BUDGET_SHIFT            0u
#define KCF_CAR_BUDGET_MASK             0x0000FFFFu

/* SLOT_ENERGY, LSB 2^-16 */
#define KCF_SLOT_ENERGY_SHIFT           0u
#define KCF_SLOT_ENERGY_MASK            0x00FFFFFFu

/* SLOT_WIDTH, occupied width of the slot's carrier, Fs / 2^16 */
#define KCF_SLOT_WIDTH_SHIFT            0u
#define KCF_SLOT_WIDTH_MASK             0x0000FFFFu

/* CAR_POWER LSB 2^-30, CAR_EVM Q8.8 signed, CAR_WEIGHT Q1.17, CAR_LOGW Q5.11 signed */
#define KCF_CAR_POWER_SHIFT             0u
#define KCF_CAR_POWER_MASK              0xFFFFFFFFu
#define KCF_CAR_EVM_SHIFT               0u
#define KCF_CAR_EVM_MASK                0x0000FFFFu
#define KCF_CAR_WEIGHT_SHIFT            0u
#define KCF_CAR_WEIGHT_MASK             0x0003FFFFu
#define KCF_CAR_LOGW_SHIFT              0u
#define KCF_CAR_LOGW_MASK               0x0000FFFFu

/* -----------------------------------------------------------------------------
 * Reset values
 * ----------------------------------------------------------------------------- */

#define KCF_ID_RESET                    0x4B434601u
#define KCF_LATENCY_RESET               KCF_LATENCY_BEATS
#define KCF_CTRL_RESET                  0x00000000u
#define KCF_STATUS_RESET                0x00000000u
#define KCF_FLAGS_RESET                 0x00000000u
#define KCF_DP_ENABLE_RESET             0x00000000u
#define KCF_DP_THRESHOLD_RESET          0x00008000u
#define KCF_DP_GUARD_RESET              0x00000010u
#define KCF_ACT_ENABLE_RESET            0x00000000u
#define KCF_ACT_THRESHOLD_RESET         0x00008000u
#define KCF_ACT_GUARD_RESET             0x00000010u
#define KCF_DP_LEVEL_RESET(i)           ((unsigned)(i) < 2u ? 0x0000799Au : 0x00008000u)
#define KCF_ACT_LEVEL_RESET(i)          KCF_DP_LEVEL_RESET(i)
#define KCF_FAIR_STEP_RESET             0x00002000u
#define KCF_FAIR_FLOOR_RESET            0x0000E000u
#define KCF_FAIR_CEILING_RESET          0x00002000u
#define KCF_PROTO_ADDR_RESET            0x00000000u
#define KCF_PULSE_CENTER_RESET          0x00000000u
#define KCF_WINDOW_COUNT_RESET          0x00000000u
#define KCF_CAR_OFFSET_RESET            0x00000000u
#define KCF_CAR_CONFIG_RESET            0x00000000u
#define KCF_CAR_BUDGET_RESET            0x00001000u
#define KCF_ACT_OFFSET_RESET            0x00000000u
#define KCF_ACT_CONFIG_RESET            0x00000000u
#define KCF_ACT_BUDGET_RESET            0x00001000u
#define KCF_SLOT_ENERGY_RESET           0x00000000u
#define KCF_SLOT_WIDTH_RESET            0x00000000u
#define KCF_CAR_POWER_RESET             0x00000000u
#define KCF_CAR_EVM_RESET               0x00000000u
#define KCF_CAR_WEIGHT_RESET            0x00000000u
#define KCF_CAR_LOGW_RESET              0x00000000u
#define KCF_COUNT_RESET                 0x00000000u

#endif /* KCF_REGS_H */
