/* =============================================================================
 * kcf_dpd_regs.h
 * Kohima DPD register offsets, fields and reset values
 * ============================================================================= */

#ifndef KCF_DPD_REGS_H
#define KCF_DPD_REGS_H

/* -----------------------------------------------------------------------------
 * Build parameters
 * ----------------------------------------------------------------------------- */

#ifdef KCF_DPD_BUILD_SMALL
#define KCF_DPD_LANES                           1u
#define KCF_DPD_BRANCHES                        8u
#define KCF_DPD_BUILD_RESET                     0x00007081u
#else
#define KCF_DPD_LANES                           2u
#define KCF_DPD_BRANCHES                        12u
#define KCF_DPD_BUILD_RESET                     0x000070C2u
#endif

#define KCF_DPD_LATENCY_BEATS                   24u
#define KCF_DPD_MAX_DELAY                       7u
#define KCF_DPD_ENTRIES                         65u
#define KCF_DPD_CAP_SAMPLES                     4096u
#define KCF_DPD_LAG_COUNT_MIN                   3u
#define KCF_DPD_LAG_COUNT_MAX                   512u
#define KCF_DPD_LAG_LAST_MAX                    1023

/* -----------------------------------------------------------------------------
 * Register offsets
 * ----------------------------------------------------------------------------- */

#define KCF_DPD_ID                              0x0000u
#define KCF_DPD_BUILD                           0x0004u
#define KCF_DPD_LATENCY                         0x0008u
#define KCF_DPD_CTRL                            0x0010u
#define KCF_DPD_CMD                             0x0014u
#define KCF_DPD_STATUS                          0x0018u
#define KCF_DPD_IRQ_STATUS                      0x0020u
#define KCF_DPD_IRQ_MASK                        0x0024u
#define KCF_DPD_IRQ_CLEAR                       0x0028u
#define KCF_DPD_STAT_SATURATED                  0x0030u
#define KCF_DPD_STAT_CAPTURES                   0x0034u
#define KCF_DPD_STAT_ABORTS                     0x0038u
#define KCF_DPD_STAT_SWAPS                      0x003Cu
#define KCF_DPD_CAP_CTRL                        0x0100u
#define KCF_DPD_CAP_LEVEL                       0x0104u
#define KCF_DPD_CAP_DELAY                       0x0108u
#define KCF_DPD_CAP_GAIN_I                      0x010Cu
#define KCF_DPD_CAP_GAIN_Q                      0x0110u
#define KCF_DPD_ALIGN_CTRL                      0x0140u
#define KCF_DPD_ALIGN_RANGE                     0x0144u
#define KCF_DPD_ALIGN_FLOOR                     0x0148u
#define KCF_DPD_ALIGN_LAG                       0x0150u
#define KCF_DPD_ALIGN_GAIN_I                    0x0154u
#define KCF_DPD_ALIGN_GAIN_Q                    0x0158u
#define KCF_DPD_ALIGN_METRIC                    0x015Cu

/* Branch b, 0 to KCF_DPD_BRANCHES - 1, shadow bank */
#define KCF_DPD_BRANCH(b)                       (0x0040u + 4u * (unsigned)(b))

/* Entry k of branch b, k 0 to 64, shadow bank */
#define KCF_DPD_TABLE_I(b, k)                   (0x4000u + 0x400u * (unsigned)(b) + 8u * (unsigned)(k))
#define KCF_DPD_TABLE_Q(b, k)                   (0x4004u + 0x400u * (unsigned)(b) + 8u * (unsigned)(k))

/* Capture sample n, 0 to 4095 */
#define KCF_DPD_CAP_TX(n)                       (0x8000u + 4u * (unsigned)(n))
#define KCF_DPD_CAP_OBS(n)                      (0xC000u + 4u * (unsigned)(n))

/* -----------------------------------------------------------------------------
 * Fields
 * ----------------------------------------------------------------------------- */

/* BUILD */
#define KCF_DPD_BUILD_LANES_SHIFT               0u
#define KCF_DPD_BUILD_LANES_MASK                0x0000000Fu
#define KCF_DPD_BUILD_BRANCHES_SHIFT            4u
#define KCF_DPD_BUILD_BRANCHES_MASK             0x00000FF0u
#define KCF_DPD_BUILD_MAX_DELAY_SHIFT           12u
#define KCF_DPD_BUILD_MAX_DELAY_MASK            0x0000F000u

/* CTRL */
#define KCF_DPD_CTRL_BYPASS_SHIFT               0u
#define KCF_DPD_CTRL_BYPASS_MASK                0x00000001u
#define KCF_DPD_CTRL_TX_TAP_SHIFT               1u
#define KCF_DPD_CTRL_TX_TAP_MASK                0x00000002u

/* CMD, one command bit per write */
#define KCF_DPD_CMD_SWAP_SHIFT                  0u
#define KCF_DPD_CMD_SWAP_MASK                   0x00000001u
#define KCF_DPD_CMD_ARM_SHIFT                   1u
#define KCF_DPD_CMD_ARM_MASK                    0x00000002u
#define KCF_DPD_CMD_TRIGGER_SHIFT               2u
#define KCF_DPD_CMD_TRIGGER_MASK                0x00000004u
#define KCF_DPD_CMD_ALIGN_SHIFT                 3u
#define KCF_DPD_CMD_ALIGN_MASK                  0x00000008u
#define KCF_DPD_CMD_STATS_CLEAR_SHIFT           4u
#define KCF_DPD_CMD_STATS_CLEAR_MASK            0x00000010u
#define KCF_DPD_CMD_DISARM_SHIFT                5u
#define KCF_DPD_CMD_DISARM_MASK                 0x00000020u

/* STATUS */
#define KCF_DPD_STATUS_ACTIVE_BANK_SHIFT        0u
#define KCF_DPD_STATUS_ACTIVE_BANK_MASK         0x00000001u
#define KCF_DPD_STATUS_SWAP_PENDING_SHIFT       1u
#define KCF_DPD_STATUS_SWAP_PENDING_MASK        0x00000002u
#define KCF_DPD_STATUS_SWAP_REFUSED_SHIFT       2u
#define KCF_DPD_STATUS_SWAP_REFUSED_MASK        0x00000004u
#define KCF_DPD_STATUS_ARMED_SHIFT              4u
#define KCF_DPD_STATUS_ARMED_MASK               0x00000010u
#define KCF_DPD_STATUS_CAPTURING_SHIFT          5u
#define KCF_DPD_STATUS_CAPTURING_MASK           0x00000020u
#define KCF_DPD_STATUS_CAPTURE_VALID_SHIFT      6u
#define KCF_DPD_STATUS_CAPTURE_VALID_MASK       0x00000040u
#define KCF_DPD_STATUS_CAPTURE_ABORTED_SHIFT    7u
#define KCF_DPD_STATUS_CAPTURE_ABORTED_MASK     0x00000080u
#define KCF_DPD_STATUS_ALIGN_BUSY_SHIFT         8u
#define KCF_DPD_STATUS_ALIGN_BUSY_MASK          0x00000100u
#define KCF_DPD_STATUS_ALIGN_VALID_SHIFT        9u
#define KCF_DPD_STATUS_ALIGN_VALID_MASK         0x00000200u
#define KCF_DPD_STATUS_ALIGN_NOT_FOUND_SHIFT    10u
#define KCF_DPD_STATUS_ALIGN_NOT_FOUND_MASK     0x00000400u

/* IRQ_STATUS, IRQ_MASK and IRQ_CLEAR */
#define KCF_DPD_IRQ_CAPTURE_DONE_SHIFT          0u
#define KCF_DPD_IRQ_CAPTURE_DONE_MASK           0x00000001u
#define KCF_DPD_IRQ_ALIGN_DONE_SHIFT            1u
#define KCF_DPD_IRQ_ALIGN_DONE_MASK             0x00000002u
#define KCF_DPD_IRQ_ERROR_SHIFT                 2u
#define KCF_DPD_IRQ_ERROR_MASK                  0x00000004u
#define KCF_DPD_IRQ_ALL_MASK                    0x00000007u

/* BRANCH */
#define KCF_DPD_BRANCH_ENABLE_SHIFT             0u
#define KCF_DPD_BRANCH_ENABLE_MASK              0x00000001u
#define KCF_DPD_BRANCH_DATA_DELAY_SHIFT         4u
#define KCF_DPD_BRANCH_DATA_DELAY_MASK          0x00000070u
#define KCF_DPD_BRANCH_ENV_DELAY_SHIFT          8u
#define KCF_DPD_BRANCH_ENV_DELAY_MASK           0x00000700u

/* TABLE entries, Q2.16, read back sign-extended */
#define KCF_DPD_TABLE_SHIFT                     0u
#define KCF_DPD_TABLE_MASK                      0x0003FFFFu

/* CAP_CTRL */
#define KCF_DPD_CAP_CTRL_TRIGGER_SHIFT          0u
#define KCF_DPD_CAP_CTRL_TRIGGER_MASK           0x00000003u
#define KCF_DPD_TRIGGER_SOFTWARE                0u
#define KCF_DPD_TRIGGER_EXTERNAL                1u
#define KCF_DPD_TRIGGER_MARKER                  2u
#define KCF_DPD_TRIGGER_LEVEL                   3u

/* CAP_LEVEL, LSB 2^-16 */
#define KCF_DPD_CAP_LEVEL_SHIFT                 0u
#define KCF_DPD_CAP_LEVEL_MASK                  0x0000FFFFu

/* CAP_DELAY, samples and 1/64 sample */
#define KCF_DPD_CAP_DELAY_INT_SHIFT             0u
#define KCF_DPD_CAP_DELAY_INT_MASK              0x000003FFu
#define KCF_DPD_CAP_DELAY_FRAC_SHIFT            16u
#define KCF_DPD_CAP_DELAY_FRAC_MASK             0x003F0000u

/* CAP_GAIN_I, CAP_GAIN_Q, ALIGN_GAIN_I and ALIGN_GAIN_Q, Q2.16 signed */
#define KCF_DPD_GAIN_SHIFT                      0u
#define KCF_DPD_GAIN_MASK                       0x0003FFFFu

/* ALIGN_CTRL */
#define KCF_DPD_ALIGN_CTRL_WRITE_BACK_SHIFT     0u
#define KCF_DPD_ALIGN_CTRL_WRITE_BACK_MASK      0x00000001u

/* ALIGN_RANGE, first lag signed */
#define KCF_DPD_ALIGN_RANGE_FIRST_SHIFT         0u
#define KCF_DPD_ALIGN_RANGE_FIRST_MASK          0x000007FFu
#define KCF_DPD_ALIGN_RANGE_COUNT_SHIFT         16u
#define KCF_DPD_ALIGN_RANGE_COUNT_MASK          0x03FF0000u

/* ALIGN_FLOOR and ALIGN_METRIC, Q0.16 */
#define KCF_DPD_METRIC_SHIFT                    0u
#define KCF_DPD_METRIC_MASK                     0x0000FFFFu

/* ALIGN_LAG, integer lag signed, fraction 1/64 sample */
#define KCF_DPD_ALIGN_LAG_INT_SHIFT             0u
#define KCF_DPD_ALIGN_LAG_INT_MASK              0x000007FFu
#define KCF_DPD_ALIGN_LAG_FRAC_SHIFT            16u
#define KCF_DPD_ALIGN_LAG_FRAC_MASK             0x003F0000u

/* CAP_TX and CAP_OBS, Q1.15 */
#define KCF_DPD_CAP_I_SHIFT                     0u
#define KCF_DPD_CAP_I_MASK                      0x0000FFFFu
#define KCF_DPD_CAP_Q_SHIFT                     16u
#define KCF_DPD_CAP_Q_MASK                      0xFFFF0000u

/* -----------------------------------------------------------------------------
 * Reset values
 * ----------------------------------------------------------------------------- */

#define KCF_DPD_ID_RESET                        0x4B445002u
#define KCF_DPD_LATENCY_RESET                   KCF_DPD_LATENCY_BEATS
#define KCF_DPD_CTRL_RESET                      0x00000001u
#define KCF_DPD_STATUS_RESET                    0x00000000u
#define KCF_DPD_IRQ_STATUS_RESET                0x00000000u
#define KCF_DPD_IRQ_MASK_RESET                  0x00000000u
#define KCF_DPD_STAT_RESET                      0x00000000u
#define KCF_DPD_BRANCH_RESET                    0x00000000u
#define KCF_DPD_CAP_CTRL_RESET                  0x00000000u
#define KCF_DPD_CAP_LEVEL_RESET                 0x0000FFFFu
#define KCF_DPD_CAP_DELAY_RESET                 0x00000000u
#define KCF_DPD_CAP_GAIN_I_RESET                0x00010000u
#define KCF_DPD_CAP_GAIN_Q_RESET                0x00000000u
#define KCF_DPD_ALIGN_CTRL_RESET                0x00000000u
#define KCF_DPD_ALIGN_RANGE_RESET               0x00400000u
#define KCF_DPD_ALIGN_FLOOR_RESET               0x00001000u
#define KCF_DPD_ALIGN_RESULT_RESET              0x00000000u

#endif /* KCF_DPD_REGS_H */
