// =============================================================================
// kcf_fair_loop_pkg.sv
// Weight loop phases, coefficients and shared widths
// =============================================================================

package kcf_fair_loop_pkg;

  // A sum over the carriers stays below 2^26 in magnitude, so the sums take
  // the width of the log values.
  localparam int unsigned LOOP_VAL_W = 28;
  localparam int unsigned LOOP_CYC_W = 6;
  localparam int unsigned LOOP_OP_W = 3;

  typedef enum logic [4:0] {
    LOOP_IDLE,
    U_COMMON,
    U_CARRIER,
    U_RANGE,
    U_MID,
    U_MOVE,
    U_DIV_MOVE,
    U_TRIAL,
    U_DIV_SHIFT,
    U_FINAL,
    C_CARRIER,
    C_SUMS,
    C_DIV_RESIDUAL,
    C_DIV_OLD,
    C_PLACE,
    C_DIV_PLACED,
    C_RECENTRE,
    C_FINAL,
    LOOP_DONE
  } kcf_loop_phase_e;

  // Logarithm operands, kcf_fair_loop to kcf_fair_operand
  typedef enum logic [3:0] {
    LOG_INJECTED,
    LOG_BEATS,
    LOG_TOTAL,
    LOG_BAND,
    LOG_POWER,
    LOG_BUDGET,
    LOG_BUDGET_OLD,
    LOG_ENERGY_OLD,
    LOG_BUDGET_NEW,
    LOG_ENERGY_NEW
  } kcf_log_operand_e;

  // Coefficients of a log result for the two accumulators
  typedef enum logic [2:0] {
    COEF_ZERO,
    COEF_PLUS,
    COEF_PLUS2,
    COEF_MINUS,
    COEF_MINUS2
  } kcf_loop_coef_e;

endpackage
