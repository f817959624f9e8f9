// =============================================================================
// kcf_dpd_tb_header.cpp
// Register header against the testbench register map
// =============================================================================

#include "kcf_dpd_model.h"
#include "kcf_dpd_regs.h"

namespace {

namespace reg = kcf_dpd::reg;

#ifdef KCF_DPD_BUILD_SMALL
constexpr kcf_dpd::Config kBuild{1, 8, kcf_dpd::kLatency};
#else
constexpr kcf_dpd::Config kBuild{2, 12, kcf_dpd::kLatency};
#endif

// Build parameters
static_assert(KCF_DPD_LANES == kBuild.lanes, "lanes");
static_assert(KCF_DPD_BRANCHES == kBuild.branches, "branches");
static_assert(KCF_DPD_BUILD_RESET ==
                  (kBuild.lanes | (kBuild.branches << 4) | (kcf_dpd::kMaxDelay << 12)),
              "BUILD");
static_assert(KCF_DPD_LATENCY_BEATS == kcf_dpd::kLatency, "latency");
static_assert(KCF_DPD_MAX_DELAY == kcf_dpd::kMaxDelay, "maximum delay");
static_assert(KCF_DPD_ENTRIES == kcf_dpd::kEntries, "entries");

// Offsets
static_assert(KCF_DPD_ID == reg::kId, "ID");
static_assert(KCF_DPD_BUILD == reg::kBuild, "BUILD offset");
static_assert(KCF_DPD_LATENCY == reg::kLatency, "LATENCY");
static_assert(KCF_DPD_CTRL == reg::kCtrl, "CTRL");
static_assert(KCF_DPD_CMD == reg::kCmd, "CMD");
static_assert(KCF_DPD_STATUS == reg::kStatus, "STATUS");
static_assert(KCF_DPD_IRQ_STATUS == reg::kIrqStatus, "IRQ_STATUS");
static_assert(KCF_DPD_IRQ_MASK == reg::kIrqMask, "IRQ_MASK");
static_assert(KCF_DPD_IRQ_CLEAR == reg::kIrqClear, "IRQ_CLEAR");
static_assert(KCF_DPD_STAT_SATURATED == reg::kStatSaturated, "STAT_SATURATED");
static_assert(KCF_DPD_STAT_CAPTURES == reg::kStatCaptures, "STAT_CAPTURES");
static_assert(KCF_DPD_STAT_ABORTS == reg::kStatAborts, "STAT_ABORTS");
static_assert(KCF_DPD_STAT_SWAPS == reg::kStatSwaps, "STAT_SWAPS");
static_assert(KCF_DPD_CAP_CTRL == reg::kCapCtrl, "CAP_CTRL");
static_assert(KCF_DPD_CAP_LEVEL == reg::kCapLevel, "CAP_LEVEL");
static_assert(KCF_DPD_CAP_DELAY == reg::kCapDelay, "CAP_DELAY");
static_assert(KCF_DPD_CAP_GAIN_I == reg::kCapGainI, "CAP_GAIN_I");
static_assert(KCF_DPD_CAP_GAIN_Q == reg::kCapGainQ, "CAP_GAIN_Q");
static_assert(KCF_DPD_ALIGN_CTRL == reg::kAlignCtrl, "ALIGN_CTRL");
static_assert(KCF_DPD_ALIGN_RANGE == reg::kAlignRange, "ALIGN_RANGE");
static_assert(KCF_DPD_ALIGN_FLOOR == reg::kAlignFloor, "ALIGN_FLOOR");
static_assert(KCF_DPD_ALIGN_LAG == reg::kAlignLag, "ALIGN_LAG");
static_assert(KCF_DPD_ALIGN_GAIN_I == reg::kAlignGainI, "ALIGN_GAIN_I");
static_assert(KCF_DPD_ALIGN_GAIN_Q == reg::kAlignGainQ, "ALIGN_GAIN_Q");
static_assert(KCF_DPD_ALIGN_METRIC == reg::kAlignMetric, "ALIGN_METRIC");
static_assert(KCF_DPD_BRANCH(5) == reg::branch(5), "BRANCH");
static_assert(KCF_DPD_TABLE_I(7, 64) == reg::table_i(7, 64), "TABLE I");
static_assert(KCF_DPD_TABLE_Q(11, 3) == reg::table_q(11, 3), "TABLE Q");
static_assert(KCF_DPD_CAP_TX(4095) == reg::cap_tx(4095), "CAP_TX");
static_assert(KCF_DPD_CAP_OBS(17) == reg::cap_obs(17), "CAP_OBS");

// Fields
static_assert(KCF_DPD_CTRL_BYPASS_MASK == reg::kCtrlBypass, "BYPASS");
static_assert(KCF_DPD_CTRL_TX_TAP_MASK == reg::kCtrlTxTap, "TX_TAP");
static_assert(KCF_DPD_CMD_SWAP_MASK == reg::kCmdSwap, "SWAP");
static_assert(KCF_DPD_CMD_ARM_MASK == reg::kCmdArm, "ARM");
static_assert(KCF_DPD_CMD_TRIGGER_MASK == reg::kCmdTrigger, "TRIGGER");
static_assert(KCF_DPD_CMD_ALIGN_MASK == reg::kCmdAlign, "ALIGN");
static_assert(KCF_DPD_CMD_STATS_CLEAR_MASK == reg::kCmdStatsClear, "STATS_CLEAR");
static_assert(KCF_DPD_CMD_DISARM_MASK == reg::kCmdDisarm, "DISARM");
static_assert(KCF_DPD_STATUS_ACTIVE_BANK_MASK == reg::kStatusActiveBank, "ACTIVE_BANK");
static_assert(KCF_DPD_STATUS_SWAP_PENDING_MASK == reg::kStatusSwapPending, "SWAP_PENDING");
static_assert(KCF_DPD_STATUS_SWAP_REFUSED_MASK == reg::kStatusSwapRefused, "SWAP_REFUSED");
static_assert(KCF_DPD_STATUS_ARMED_MASK == reg::kStatusArmed, "ARMED");
static_assert(KCF_DPD_STATUS_CAPTURING_MASK == reg::kStatusCapturing, "CAPTURING");
static_assert(KCF_DPD_STATUS_CAPTURE_VALID_MASK == reg::kStatusCaptureValid, "CAPTURE_VALID");
static_assert(KCF_DPD_STATUS_CAPTURE_ABORTED_MASK == reg::kStatusCaptureAborted,
              "CAPTURE_ABORTED");
static_assert(KCF_DPD_STATUS_ALIGN_BUSY_MASK == reg::kStatusAlignBusy, "ALIGN_BUSY");
static_assert(KCF_DPD_STATUS_ALIGN_VALID_MASK == reg::kStatusAlignValid, "ALIGN_VALID");
static_assert(KCF_DPD_STATUS_ALIGN_NOT_FOUND_MASK == reg::kStatusAlignNotFound,
              "ALIGN_NOT_FOUND");
static_assert(KCF_DPD_IRQ_CAPTURE_DONE_MASK == reg::kIrqCaptureDone, "CAPTURE_DONE");
static_assert(KCF_DPD_IRQ_ALIGN_DONE_MASK == reg::kIrqAlignDone, "ALIGN_DONE");
static_assert(KCF_DPD_IRQ_ERROR_MASK == reg::kIrqError, "ERROR");
static_assert(KCF_DPD_IRQ_ALL_MASK == reg::kIrqMaskAll, "IRQ all");
static_assert((KCF_DPD_BRANCH_ENABLE_MASK | KCF_DPD_BRANCH_DATA_DELAY_MASK |
               KCF_DPD_BRANCH_ENV_DELAY_MASK) == reg::kBranchMask,
              "BRANCH fields");
static_assert(KCF_DPD_BRANCH_DATA_DELAY_SHIFT == reg::kBranchDataDelayShift, "DATA_DELAY");
static_assert(KCF_DPD_BRANCH_ENV_DELAY_SHIFT == reg::kBranchEnvDelayShift, "ENV_DELAY");

// Reset values
static_assert(KCF_DPD_ID_RESET == reg::kIdValue, "ID value");
static_assert(KCF_DPD_CTRL_RESET == reg::kCtrlBypass, "CTRL reset");
static_assert(KCF_DPD_CAP_LEVEL_RESET == 0xFFFF, "CAP_LEVEL reset");
static_assert(KCF_DPD_CAP_GAIN_I_RESET == 0x10000, "CAP_GAIN_I reset");
static_assert(KCF_DPD_ALIGN_RANGE_RESET == 0x00400000, "ALIGN_RANGE reset");
static_assert(KCF_DPD_ALIGN_FLOOR_RESET == 0x1000, "ALIGN_FLOOR reset");

}  // namespace
