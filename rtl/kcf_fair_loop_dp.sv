// =============================================================================
// kcf_fair_loop_dp.sv
// Weight loop log sums, weight step and placement
// =============================================================================

module kcf_fair_loop_dp #(
    parameter kcf_pkg::kcf_cfg_t CFG   = kcf_pkg::KCF_CFG,
    parameter int unsigned       LOG_W = 22
) (
    input logic clk,
    input logic rst_n,
    input logic start_update,
    input logic start_commit,
    input kcf_pkg::kcf_fairctl_t fairctl,
    input logic [CFG.carriers-1:0][kcf_pkg::LOGW_W-1:0] logw,
    input logic [CFG.carriers-1:0] measured,
    input logic [CFG.carriers-1:0] used,
    input logic [CFG.carriers-1:0] active,
    input logic [CFG.carriers-1:0] committed,
    input logic [CFG.carriers-1:0] retained,
    input logic [CFG.carriers-1:0] known,
    input logic [CFG.carriers-1:0] placed,
    input logic [$clog2(CFG.carriers):0] used_count,
    input logic [$clog2(CFG.carriers):0] active_count,
    input logic [$clog2(CFG.carriers):0] placed_count,
    input logic full,
    input kcf_fair_loop_pkg::kcf_loop_phase_e phase,
    input logic [$clog2(CFG.carriers)-1:0] carrier,
    input logic [kcf_fair_loop_pkg::LOOP_OP_W-1:0] op,
    input logic [kcf_fair_loop_pkg::LOOP_CYC_W-1:0] cyc,
    input logic wrap,
    input logic op_result,
    input kcf_fair_loop_pkg::kcf_loop_coef_e first_coef,
    input kcf_fair_loop_pkg::kcf_loop_coef_e second_coef,
    input logic [LOG_W-1:0] log_result,
    input logic div_start,
    input logic div_result,
    input logic signed [kcf_fair_loop_pkg::LOOP_VAL_W-1:0] div_quotient,
    output logic signed [kcf_fair_loop_pkg::LOOP_VAL_W-1:0] div_numerator,
    output logic [$clog2(CFG.carriers)+1:0] div_denominator,
    output logic [CFG.carriers-1:0] evm_mask,
    output logic [CFG.carriers-1:0][kcf_pkg::EVM_W-1:0] evm,
    output logic [CFG.carriers-1:0][kcf_pkg::LOGW_W-1:0] logw_out,
    output logic [CFG.carriers-1:0] use_mask,
    output logic [CFG.carriers-1:0] old_mask
);

  import kcf_pkg::*;
  import kcf_fair_loop_pkg::*;

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------

  localparam int unsigned CARRIERS = CFG.carriers;
  localparam int unsigned COUNT_W = $clog2(CARRIERS) + 1;
  localparam int unsigned VAL_W = LOOP_VAL_W;
  localparam int unsigned SUM_W = VAL_W;
  localparam int unsigned LOW_W = 24;
  localparam int unsigned HIGH_W = VAL_W - LOW_W;
  localparam int unsigned CLAMP_W = 24;
  localparam int unsigned STEP_E_W = 18;
  localparam int unsigned PRODUCT_W = 36;
  localparam int unsigned MOVE_W = 20;
  localparam int unsigned CYC_W = LOOP_CYC_W;

  // The remainder of a division by n is below n in magnitude, so its low bits
  // hold it whole.
  localparam int unsigned REM_W = COUNT_W + 1;

  localparam int unsigned BUDGET_OP = 2;

  localparam logic signed [VAL_W-1:0] COMMON_OFFSET = VAL_W'(((CFG.lanes == 2) ? 1 : 0) << 16);
  localparam logic signed [VAL_W-1:0] BUDGET_OFFSET = VAL_W'(32 << 16);

  // A sum of VAL_W bits whose low part passes its carry to the high part one
  // cycle later. The value is exact once the carry has settled.
  typedef struct packed {
    logic [VAL_W-1:0] value;
    logic             carry;
  } split_t;

  function automatic split_t split_add(split_t sum, logic [VAL_W-1:0] term, logic subtract);
    logic   [VAL_W-1:0] operand;
    logic   [  LOW_W:0] low_sum;
    split_t             result;
    operand = subtract ? ~term : term;
    low_sum = (LOW_W + 1)'(sum.value[LOW_W-1:0]) + (LOW_W + 1)'(operand[LOW_W-1:0])
            + (LOW_W + 1)'(subtract);
    result.value[LOW_W-1:0] = low_sum[LOW_W-1:0];
    result.value[VAL_W-1:LOW_W] = sum.value[VAL_W-1:LOW_W] + operand[VAL_W-1:LOW_W]
                                + HIGH_W'(sum.carry);
    result.carry = low_sum[LOW_W];
    return result;
  endfunction

  function automatic split_t split_settle(split_t sum);
    split_t result;
    result.value[LOW_W-1:0] = sum.value[LOW_W-1:0];
    result.value[VAL_W-1:LOW_W] = sum.value[VAL_W-1:LOW_W] + HIGH_W'(sum.carry);
    result.carry = 1'b0;
    return result;
  endfunction

  function automatic split_t accumulate(split_t sum, kcf_loop_coef_e coef, logic [LOG_W-1:0] value);
    logic [VAL_W-1:0] term;
    term = (coef inside {COEF_PLUS2, COEF_MINUS2}) ? VAL_W'(value) << 1 : VAL_W'(value);
    unique case (coef)
      COEF_PLUS, COEF_PLUS2:   return split_add(sum, term, 1'b0);
      COEF_MINUS, COEF_MINUS2: return split_add(sum, term, 1'b1);
      default:                 return split_settle(sum);
    endcase
  endfunction

  // Shifts and adds, low bits only
  function automatic logic [REM_W-1:0] times_count(logic [REM_W-1:0] value,
                                                   logic [COUNT_W:0] count);
    logic [REM_W-1:0] product;
    product = '0;
    for (int i = 0; i < REM_W; i++) begin
      if (count[i]) product = product + (value << i);
    end
    return product;
  endfunction

  function automatic logic [LOGW_W-1:0] clamp(logic signed [CLAMP_W-1:0] value,
                                              logic signed [LOGW_W-1:0] low,
                                              logic signed [LOGW_W-1:0] high);
    logic signed [CLAMP_W-1:0] raised;
    raised = (value < CLAMP_W'(low)) ? CLAMP_W'(low) : value;
    return (raised > CLAMP_W'(high)) ? high : LOGW_W'(raised);
  endfunction

  // ---------------------------------------------------------------------------
  // Datapath
  // ---------------------------------------------------------------------------

  kcf_fairctl_t                             fairctl_q;
  logic         [ CARRIERS-1:0]             used_q;
  logic         [ CARRIERS-1:0]             measured_q;
  logic         [ CARRIERS-1:0]             active_q;
  logic         [ CARRIERS-1:0]             committed_q;
  logic         [ CARRIERS-1:0]             retained_q;
  logic         [ CARRIERS-1:0]             known_q;
  logic         [ CARRIERS-1:0]             placed_q;
  logic         [  COUNT_W-1:0]             used_count_q;
  logic         [  COUNT_W-1:0]             active_count_q;
  logic         [  COUNT_W-1:0]             placed_count_q;

  logic signed  [ CARRIERS-1:0][ VAL_W-1:0] first_q;
  logic signed  [ CARRIERS-1:0][ VAL_W-1:0] second_q;
  logic         [ CARRIERS-1:0][ EVM_W-1:0] evm_q;
  logic         [ CARRIERS-1:0][LOGW_W-1:0] logw_q;

  split_t                                   acc_first_q;
  split_t                                   acc_second_q;
  logic signed  [    VAL_W-1:0]             common_q;
  logic signed  [    VAL_W-1:0]             high_q;
  logic signed  [    VAL_W-1:0]             low_q;
  logic                                     range_found_q;
  logic signed  [    VAL_W-1:0]             middle_q;
  logic signed  [    VAL_W-1:0]             work_q;
  logic signed  [ STEP_E_W-1:0]             error_q;
  logic signed  [PRODUCT_W-1:0]             product_q;
  logic signed  [   MOVE_W-1:0]             rounded_q;
  split_t                                   sum_first_q;
  split_t                                   sum_second_q;
  logic signed  [    SUM_W-1:0]             quotient_q;
  logic signed  [    VAL_W-1:0]             residual_q;
  logic signed  [    SUM_W-1:0]             old_mean_q;
  logic signed  [    VAL_W-1:0]             recentre_q;
  logic signed  [  CLAMP_W-1:0]             trial_q;
  logic         [   LOGW_W-1:0]             clamped_q;
  logic         [  COUNT_W-1:0]             spread_left_q;
  logic                                     spread_sign_q;

  logic signed  [    VAL_W-1:0]             rho;
  logic signed  [    VAL_W-1:0]             scaled_logw;
  logic signed  [   LOGW_W-1:0]             floor_lw;
  logic signed  [   LOGW_W-1:0]             ceiling_lw;
  logic signed  [    VAL_W-1:0]             estimate;
  logic         [    REM_W-1:0]             quotient_times_n;
  logic signed  [    REM_W-1:0]             remainder;
  logic         [  COUNT_W-1:0]             remainder_size;
  logic                                     spread;
  logic signed  [  CLAMP_W-1:0]             spread_lsb;

  assign rho = first_q[carrier];
  assign scaled_logw = VAL_W'(signed'(logw_q[carrier])) <<< 6;
  assign floor_lw = signed'(fairctl_q.floor_lw);
  assign ceiling_lw = signed'(fairctl_q.ceiling_lw);
  assign estimate = work_q >>> 8;

  // Remainder of the division in its result cycle
  assign quotient_times_n = times_count(div_quotient[REM_W-1:0], div_denominator);
  assign remainder = div_numerator[REM_W-1:0] - quotient_times_n;
  assign remainder_size = COUNT_W'((remainder < 0) ? -remainder : remainder);

  // One LSB of the remainder per carrier in use, lowest first
  assign spread = (phase inside {U_TRIAL, U_FINAL}) && cyc == '0 && used_q[carrier]
                && spread_left_q != '0;
  assign spread_lsb = !spread ? '0 : spread_sign_q ? -CLAMP_W'(1) : CLAMP_W'(1);

  always_comb begin
    div_numerator   = sum_first_q.value;
    div_denominator = {1'b0, used_count_q};
    unique case (phase)
      U_DIV_SHIFT:  div_numerator = sum_first_q.value - sum_second_q.value;
      C_DIV_OLD: begin
        div_numerator   = sum_second_q.value;
        div_denominator = {1'b0, active_count_q};
      end
      C_DIV_PLACED: div_denominator = {1'b0, placed_count_q};
      default: begin
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fairctl_q      <= '0;
      used_q         <= '0;
      measured_q     <= '0;
      active_q       <= '0;
      committed_q    <= '0;
      retained_q     <= '0;
      known_q        <= '0;
      placed_q       <= '0;
      used_count_q   <= '0;
      active_count_q <= '0;
      placed_count_q <= '0;
      first_q        <= '0;
      second_q       <= '0;
      evm_q          <= '0;
      logw_q         <= '0;
      acc_first_q    <= '0;
      acc_second_q   <= '0;
      common_q       <= '0;
      high_q         <= '0;
      low_q          <= '0;
      range_found_q  <= 1'b0;
      middle_q       <= '0;
      work_q         <= '0;
      error_q        <= '0;
      product_q      <= '0;
      rounded_q      <= '0;
      sum_first_q    <= '0;
      sum_second_q   <= '0;
      quotient_q     <= '0;
      residual_q     <= '0;
      old_mean_q     <= '0;
      recentre_q     <= '0;
      trial_q        <= '0;
      clamped_q      <= '0;
      spread_left_q  <= '0;
      spread_sign_q  <= 1'b0;
    end else if (start_commit || start_update) begin
      fairctl_q      <= fairctl;
      used_q         <= used;
      measured_q     <= measured;
      active_q       <= active;
      committed_q    <= committed;
      retained_q     <= retained;
      known_q        <= known;
      placed_q       <= placed;
      used_count_q   <= used_count;
      active_count_q <= active_count;
      placed_count_q <= placed_count;
      logw_q         <= logw;
      acc_first_q    <= '0;
      acc_second_q   <= '0;
      sum_first_q    <= '0;
      sum_second_q   <= '0;
      range_found_q  <= 1'b0;
      spread_left_q  <= '0;
    end else begin
      acc_first_q  <= split_settle(acc_first_q);
      acc_second_q <= split_settle(acc_second_q);
      sum_first_q  <= split_settle(sum_first_q);
      sum_second_q <= split_settle(sum_second_q);
      if (spread) spread_left_q <= spread_left_q - 1'b1;

      unique case (phase)

        // Log sums of the estimate and of the placement targets
        U_COMMON, U_CARRIER, C_CARRIER: begin
          if (op_result) begin
            acc_first_q  <= accumulate(acc_first_q, first_coef, log_result);
            acc_second_q <= accumulate(acc_second_q, second_coef, log_result);
          end
          if (phase == U_CARRIER && op == LOOP_OP_W'(BUDGET_OP) && cyc == '0) begin
            work_q <= acc_first_q.value + VAL_W'(128);
          end
          if (phase == U_CARRIER && op == LOOP_OP_W'(BUDGET_OP) && cyc == CYC_W'(1)) begin
            evm_q[carrier] <= (estimate > VAL_W'(32767)) ? EVM_W'(32767)
                              : (estimate < -VAL_W'(32768)) ? EVM_W'(-32768) : EVM_W'(estimate);
          end
          if (wrap) begin
            unique case (phase)
              U_COMMON: begin
                common_q    <= acc_first_q.value - COMMON_OFFSET;
                acc_first_q <= split_t'({acc_first_q.value - COMMON_OFFSET, 1'b0});
              end
              U_CARRIER: begin
                first_q[carrier] <= acc_first_q.value + BUDGET_OFFSET;
                acc_first_q      <= split_t'({common_q, 1'b0});
              end
              default: begin
                first_q[carrier]  <= acc_first_q.value;
                second_q[carrier] <= acc_second_q.value;
                acc_first_q       <= '0;
                acc_second_q      <= '0;
              end
            endcase
          end
        end

        // Midpoint of the carriers in use
        U_RANGE: begin
          if (used_q[carrier]) begin
            if (!range_found_q || rho > high_q) high_q <= rho;
            if (!range_found_q || rho < low_q) low_q <= rho;
            range_found_q <= 1'b1;
          end
        end

        U_MID: begin
          middle_q <= (high_q + low_q) >>> 1;
        end

        // Moves about the midpoint and their sum
        U_MOVE: begin
          unique case (cyc)
            CYC_W'(0): work_q <= rho - middle_q;
            CYC_W'(1): begin
              if ((work_q >>> 5) > VAL_W'(131071)) begin
                error_q <= STEP_E_W'(131071);
              end else if ((work_q >>> 5) < -VAL_W'(131072)) begin
                error_q <= STEP_E_W'(-131072);
              end else begin
                error_q <= STEP_E_W'(work_q >>> 5);
              end
            end
            CYC_W'(2):
            product_q <= PRODUCT_W'(signed'({1'b0, fairctl_q.step})) * PRODUCT_W'(error_q);
            CYC_W'(3): rounded_q <= MOVE_W'((product_q + PRODUCT_W'(32768)) >>> 16);
            default: begin
              if (used_q[carrier]) begin
                second_q[carrier] <= -VAL_W'(rounded_q);
                sum_first_q       <= split_add(sum_first_q, SUM_W'(rounded_q), 1'b1);
              end
            end
          endcase
        end

        U_DIV_MOVE, U_DIV_SHIFT, C_DIV_RESIDUAL, C_DIV_OLD, C_DIV_PLACED: begin
          if (div_result) begin
            unique case (phase)
              C_DIV_RESIDUAL: residual_q <= VAL_W'(div_quotient);
              C_DIV_OLD:      old_mean_q <= div_quotient;
              default:        quotient_q <= div_quotient;
            endcase
            if (phase inside {U_DIV_MOVE, C_DIV_OLD}) begin
              sum_first_q  <= '0;
              sum_second_q <= '0;
            end
            if (phase inside {U_DIV_MOVE, U_DIV_SHIFT}) begin
              spread_left_q <= remainder_size;
              spread_sign_q <= remainder < 0;
            end
          end
        end

        // Clamped trial weights and the sums before and after
        U_TRIAL: begin
          unique case (cyc)
            CYC_W'(0): begin
              trial_q <= CLAMP_W'(signed'(logw_q[carrier])) + CLAMP_W'(second_q[carrier])
                       - CLAMP_W'(quotient_q) - spread_lsb;
            end
            CYC_W'(1): clamped_q <= clamp(trial_q, floor_lw, ceiling_lw);
            default: begin
              if (used_q[carrier]) begin
                first_q[carrier] <= VAL_W'(signed'(clamped_q));
                sum_first_q <= split_add(sum_first_q, SUM_W'(signed'(logw_q[carrier])), 1'b0);
                sum_second_q <= split_add(sum_second_q, SUM_W'(signed'(clamped_q)), 1'b0);
              end
            end
          endcase
        end

        // Recentring shift, clamped again
        U_FINAL: begin
          if (cyc == '0) begin
            trial_q <= CLAMP_W'(first_q[carrier]) + CLAMP_W'(quotient_q) + spread_lsb;
          end else if (used_q[carrier]) begin
            logw_q[carrier] <= clamp(trial_q, floor_lw, ceiling_lw);
          end
        end

        // Residuals of the carriers in use and the old mean
        C_SUMS: begin
          if (cyc == '0) begin
            work_q <= scaled_logw - first_q[carrier];
          end else begin
            if (used_q[carrier]) begin
              sum_first_q <= split_add(sum_first_q, SUM_W'(work_q), 1'b0);
            end
            if (active_q[carrier]) begin
              sum_second_q <= split_add(sum_second_q, SUM_W'(scaled_logw), 1'b0);
            end
          end
        end

        // Shifted and seeded log weights, LSB 2^-17
        C_PLACE: begin
          unique case (cyc)
            CYC_W'(0): begin
              work_q <= known_q[carrier] ? second_q[carrier] - first_q[carrier] : '0;
            end
            CYC_W'(1): begin
              work_q <= retained_q[carrier] ? scaled_logw + work_q : residual_q + second_q[carrier];
            end
            default: begin
              if (placed_q[carrier]) begin
                first_q[carrier] <= work_q;
                sum_first_q      <= split_add(sum_first_q, SUM_W'(work_q), 1'b0);
              end
            end
          endcase
        end

        C_RECENTRE: begin
          recentre_q <= (active_count_q != '0 && placed_count_q != '0) ? VAL_W'(old_mean_q - quotient_q) : '0;
        end

        C_FINAL: begin
          unique case (cyc)
            CYC_W'(0): work_q <= first_q[carrier] + recentre_q;
            CYC_W'(1): trial_q <= CLAMP_W'((work_q + VAL_W'(32)) >>> 6);
            default: begin
              if (placed_q[carrier]) begin
                logw_q[carrier] <= clamp(trial_q, floor_lw, ceiling_lw);
              end
            end
          endcase
        end

        default: begin
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  assign evm_mask = measured_q;
  assign evm      = evm_q;
  assign logw_out = logw_q;
  assign use_mask = full ? active_q : committed_q;
  assign old_mask = full ? active_q : placed_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_acc_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
    wrap || (phase == U_CARRIER && op == LOOP_OP_W'(BUDGET_OP) && cyc == '0)
    |-> !acc_first_q.carry && !acc_second_q.carry);

  a_sum_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
    div_start |-> !sum_first_q.carry && !sum_second_q.carry);

  a_range_order :
  assert property (@(posedge clk) disable iff (!rst_n) phase == U_MID |-> high_q >= low_q);

  a_full_in_use :
  assert property (@(posedge clk) disable iff (!rst_n) full && phase != LOOP_IDLE |-> used_count_q >= COUNT_W'(2));

  a_remainder_below :
  assert property (@(posedge clk) disable iff (!rst_n)
    div_result && phase inside {U_DIV_MOVE, U_DIV_SHIFT} |-> remainder_size < used_count_q);

  a_remainder_spent :
  assert property (@(posedge clk) disable iff (!rst_n)
    phase inside {U_DIV_SHIFT, LOOP_DONE} |-> spread_left_q == '0);

  // Sum of the log weights in use before the update, and whether the second
  // clamp held a carrier
  function automatic logic signed [SUM_W-1:0] in_use_sum(logic [CARRIERS-1:0][LOGW_W-1:0] weights,
                                                         logic [CARRIERS-1:0] mask);
    logic signed [SUM_W-1:0] sum;
    sum = '0;
    for (int k = 0; k < CARRIERS; k++) begin
      if (mask[k]) sum = sum + SUM_W'(signed'(weights[k]));
    end
    return sum;
  endfunction

  logic signed [SUM_W-1:0] start_sum_q;
  logic signed [SUM_W-1:0] end_sum;
  logic                    final_clamp_q;
  logic                    final_clamped;

  assign end_sum = in_use_sum(logw_q, used_q);
  assign final_clamped = CLAMP_W'(signed'(clamp(trial_q, floor_lw, ceiling_lw))) != trial_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_sum_q   <= '0;
      final_clamp_q <= 1'b0;
    end else if (start_commit || start_update) begin
      start_sum_q   <= in_use_sum(logw, used);
      final_clamp_q <= 1'b0;
    end else if (phase == U_FINAL && cyc != '0 && used_q[carrier] && final_clamped) begin
      final_clamp_q <= 1'b1;
    end
  end

  a_sum_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    phase == LOOP_DONE && full && !final_clamp_q |-> end_sum == start_sum_q);
`endif

endmodule
