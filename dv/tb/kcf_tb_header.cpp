// =============================================================================
// kcf_tb_header.cpp
// Register header checked against the testbench map
// =============================================================================

#include <cstdint>

#include "kcf_tb_bench.h"

// The header selects its build by the RTL's define
#ifdef KCF_TB_BUILD_SMALL
#define KCF_BUILD_SMALL
#endif
#include "../../sw/kcf_regs.h"

namespace kcf_tb {
namespace {

// -----------------------------------------------------------------------------
// Register offsets
// -----------------------------------------------------------------------------

static_assert(KCF_ID == reg::kId, "ID");
static_assert(KCF_BUILD == reg::kBuild, "BUILD");
static_assert(KCF_LATENCY == reg::kLatency, "LATENCY");
static_assert(KCF_CTRL == reg::kCtrl, "CTRL");
static_assert(KCF_STATUS == reg::kStatus, "STATUS");
static_assert(KCF_FLAGS == reg::kFlags, "FLAGS");
static_assert(KCF_DP_ENABLE == reg::kDpEnable, "DP_ENABLE");
static_assert(KCF_DP_THRESHOLD == reg::kDpThreshold, "DP_THRESHOLD");
static_assert(KCF_DP_GUARD == reg::kDpGuard, "DP_GUARD");
static_assert(KCF_ACT_ENABLE == reg::kActEnable, "ACT_ENABLE");
static_assert(KCF_ACT_THRESHOLD == reg::kActThreshold, "ACT_THRESHOLD");
static_assert(KCF_ACT_GUARD == reg::kActGuard, "ACT_GUARD");
static_assert(KCF_FAIR_STEP == reg::kFairStep, "FAIR_STEP");
static_assert(KCF_FAIR_FLOOR == reg::kFairFloor, "FAIR_FLOOR");
static_assert(KCF_FAIR_CEILING == reg::kFairCeiling, "FAIR_CEILING");
static_assert(KCF_PROTO_ADDR == reg::kProtoAddr, "PROTO_ADDR");
static_assert(KCF_PROTO_DATA == reg::kProtoData, "PROTO_DATA");
static_assert(KCF_PULSE_CENTER == reg::kPulseCenter, "PULSE_CENTER");
static_assert(KCF_WINDOW_COUNT == reg::kWindowCount, "WINDOW_COUNT");
static_assert(KCF_RESIDUAL_LAST == reg::kResidualLast, "RESIDUAL_LAST");
static_assert(KCF_RESIDUAL_TOTAL == reg::kResidualTotal, "RESIDUAL_TOTAL");

constexpr bool carriers_match() {
  for (int k = 0; k < static_cast<int>(KCF_CARRIERS); ++k) {
    if (KCF_CAR_OFFSET(k) != reg::car_offset(k) || KCF_CAR_CONFIG(k) != reg::car_config(k) ||
        KCF_CAR_BUDGET(k) != reg::car_budget(k) || KCF_ACT_OFFSET(k) != reg::act_offset(k) ||
        KCF_ACT_CONFIG(k) != reg::act_config(k) || KCF_ACT_BUDGET(k) != reg::act_budget(k) ||
        KCF_CAR_POWER(k) != reg::car_power(k) || KCF_CAR_EVM(k) != reg::car_evm(k) ||
        KCF_CAR_WEIGHT(k) != reg::car_weight(k) || KCF_CAR_LOGW(k) != reg::car_logw(k)) {
      return false;
    }
  }
  return true;
}

constexpr bool slots_match() {
  for (int s = 0; s < static_cast<int>(KCF_SLOTS); ++s) {
    if (KCF_SLOT_ENERGY(s) != reg::slot_energy(s) || KCF_SLOT_WIDTH(s) != reg::slot_width(s)) {
      return false;
    }
  }
  return true;
}

// The register test also touches the level of the first iteration beyond
// the build, up to four, so the levels are compared that far
constexpr bool iterations_match() {
  for (int i = 0; i < 4; ++i) {
    if (KCF_DP_LEVEL(i) != reg::dp_level(i) || KCF_ACT_LEVEL(i) != reg::act_level(i)) {
      return false;
    }
  }
  for (int i = 0; i < static_cast<int>(KCF_ITERATIONS); ++i) {
    if (KCF_ACCEPTED_LAST(i) != reg::accepted_last(i) ||
        KCF_MERGED_LAST(i) != reg::merged_last(i) ||
        KCF_DROPPED_LAST(i) != reg::dropped_last(i) ||
        KCF_ACCEPTED_TOTAL(i) != reg::accepted_total(i) ||
        KCF_MERGED_TOTAL(i) != reg::merged_total(i) ||
        KCF_DROPPED_TOTAL(i) != reg::dropped_total(i)) {
      return false;
    }
  }
  return true;
}

static_assert(carriers_match(), "carrier table, active table or carrier statistics");
static_assert(slots_match(), "SLOT_ENERGY or SLOT_WIDTH");
static_assert(iterations_match(), "levels or peak counts");

// -----------------------------------------------------------------------------
// Fields
// -----------------------------------------------------------------------------

static_assert(KCF_CTRL_COMMIT_MASK == reg::kCommit, "CTRL.COMMIT");
static_assert(KCF_CTRL_STATS_CLEAR_MASK == reg::kStatsClear, "CTRL.STATS_CLEAR");

static_assert(KCF_STATUS_BANK_VALID_MASK == reg::kBankValid, "STATUS.BANK_VALID");
static_assert(KCF_STATUS_BUILDING_MASK == reg::kBuilding, "STATUS.BUILDING");
static_assert(KCF_STATUS_PULSE_READY_MASK == reg::kPulseReady, "STATUS.PULSE_READY");
static_assert(KCF_STATUS_ACTIVE_BANK_MASK == reg::kActiveBank, "STATUS.ACTIVE_BANK");

static_assert(KCF_FLAGS_OVERRUN_MASK == reg::kFlagOverrun, "FLAGS.OVERRUN");
static_assert(KCF_FLAGS_MISSING_REPORT_MASK == reg::kFlagMissing, "FLAGS.MISSING_REPORT");
static_assert(KCF_FLAGS_ZERO_POWER_MASK == reg::kFlagZeroPower, "FLAGS.ZERO_POWER");
static_assert(KCF_FLAGS_PROTO_REFUSED_MASK == reg::kFlagRefused, "FLAGS.PROTO_REFUSED");
static_assert(KCF_FLAGS_SIDEBAND_INDEX_MASK == reg::kFlagSideband, "FLAGS.SIDEBAND_INDEX");
static_assert(KCF_FLAGS_SHORT_WINDOW_MASK == reg::kFlagShort, "FLAGS.SHORT_WINDOW");
static_assert(KCF_FLAGS_QUIET_WINDOW_MASK == reg::kFlagQuiet, "FLAGS.QUIET_WINDOW");
static_assert(KCF_FLAGS_EMPTY_BAND_MASK == reg::kFlagEmptyBand, "FLAGS.EMPTY_BAND");

static_assert(KCF_BUILD_LANES_SHIFT == 0, "BUILD lanes");
static_assert(KCF_BUILD_ITERATIONS_SHIFT == reg::kBuildIterationsShift, "BUILD iterations");
static_assert(KCF_BUILD_GENERATORS_SHIFT == reg::kBuildGeneratorsShift, "BUILD generators");
static_assert(KCF_BUILD_CARRIERS_SHIFT == reg::kBuildCarriersShift, "BUILD carriers");
static_assert(KCF_BUILD_SLOTS_SHIFT == reg::kBuildSlotsShift, "BUILD slots");
static_assert(KCF_BUILD_RESET == (KCF_LANES | KCF_ITERATIONS << reg::kBuildIterationsShift |
                                  KCF_GENERATORS << reg::kBuildGeneratorsShift |
                                  KCF_CARRIERS << reg::kBuildCarriersShift |
                                  KCF_SLOTS << reg::kBuildSlotsShift),
              "BUILD reset value");

static_assert(KCF_CAR_CONFIG_ENABLE_MASK == reg::kConfigEnable, "CAR_CONFIG enable");
static_assert(KCF_CAR_CONFIG_SLOT_SHIFT == reg::kSlotShift, "CAR_CONFIG slot");
static_assert(KCF_PROTO_ADDR_SLOT_SHIFT == reg::kSlotShift, "PROTO_ADDR slot");
static_assert(KCF_PROTO_ADDR_WORD_SHIFT == 0, "PROTO_ADDR word");
static_assert(KCF_SLOT_WIDTH_SHIFT == 0 && KCF_SLOT_WIDTH_MASK == reg::kSlotWidthMask,
              "SLOT_WIDTH field");

// -----------------------------------------------------------------------------
// Reset values
// -----------------------------------------------------------------------------

static_assert(KCF_ID_RESET == reg::kIdValue, "ID reset");
static_assert(KCF_DP_THRESHOLD_RESET == reg::kThresholdReset, "DP_THRESHOLD reset");
static_assert(KCF_ACT_THRESHOLD_RESET == reg::kThresholdReset, "ACT_THRESHOLD reset");
static_assert(KCF_DP_GUARD_RESET == reg::kGuardReset, "DP_GUARD reset");
static_assert(KCF_ACT_GUARD_RESET == reg::kGuardReset, "ACT_GUARD reset");
static_assert(KCF_FAIR_STEP_RESET == reg::kFairStepReset, "FAIR_STEP reset");
static_assert(KCF_FAIR_FLOOR_RESET == reg::kFairFloorReset, "FAIR_FLOOR reset");
static_assert(KCF_FAIR_CEILING_RESET == reg::kFairCeilingReset, "FAIR_CEILING reset");
static_assert(KCF_CAR_BUDGET_RESET == reg::kBudgetReset, "CAR_BUDGET reset");
static_assert(KCF_ACT_BUDGET_RESET == reg::kBudgetReset, "ACT_BUDGET reset");

// The register test expects zero from every other register it reads
static_assert((KCF_CTRL_RESET | KCF_STATUS_RESET | KCF_FLAGS_RESET | KCF_DP_ENABLE_RESET |
               KCF_ACT_ENABLE_RESET | KCF_PROTO_ADDR_RESET | KCF_PULSE_CENTER_RESET |
               KCF_WINDOW_COUNT_RESET | KCF_CAR_OFFSET_RESET | KCF_CAR_CONFIG_RESET |
               KCF_ACT_OFFSET_RESET | KCF_ACT_CONFIG_RESET | KCF_SLOT_ENERGY_RESET |
               KCF_SLOT_WIDTH_RESET |
               KCF_CAR_POWER_RESET | KCF_CAR_EVM_RESET | KCF_CAR_WEIGHT_RESET |
               KCF_CAR_LOGW_RESET | KCF_COUNT_RESET) == 0,
              "zero reset values");

}  // namespace
}  // namespace kcf_tb
