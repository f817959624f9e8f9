// =============================================================================
// kcf_fair_loop.sv
// Log-domain estimate, weight step and commit placement
// =============================================================================

module kcf_fair_loop #(
    parameter kcf_pkg::kcf_cfg_t CFG     = kcf_pkg::KCF_CFG,
    parameter int unsigned       D_W     = 58,
    parameter int unsigned       LEN_W   = 24,
    parameter int unsigned       SPLIT_W = 44
) (
    input  logic                                                            clk,
    input  logic                                                            rst_n,
    input  logic                                                            start_update,
    input  logic                                                            start_commit,
    input  logic                  [         D_W-1:0]                        injected,
    input  logic                  [       LEN_W-1:0]                        beats,
    input  logic                  [CFG.carriers-1:0]                        rec_enable,
    input  logic                  [CFG.carriers-1:0][kcf_pkg::WEIGHT_W-1:0] rec_weight,
    input  logic                  [CFG.carriers-1:0][kcf_pkg::ENERGY_W-1:0] rec_energy,
    input  logic                  [CFG.carriers-1:0][kcf_pkg::BUDGET_W-1:0] rec_budget,
    input  logic                  [     SPLIT_W-1:0]                        rec_split,
    input  logic                  [CFG.carriers-1:0][   kcf_pkg::PWR_W-1:0] power,
    input  kcf_pkg::kcf_carrier_t [CFG.carriers-1:0]                        table_active,
    input  kcf_pkg::kcf_carrier_t [CFG.carriers-1:0]                        table_shadow,
    input  logic                  [   CFG.slots-1:0][kcf_pkg::ENERGY_W-1:0] slot_energy,
    input  logic                                                            commit_open,
    input  kcf_pkg::kcf_fairctl_t                                           fairctl,
    input  logic                  [CFG.carriers-1:0][  kcf_pkg::LOGW_W-1:0] logw,
    output logic                                                            busy,
    output logic                                                            update_full,
    output logic                                                            evm_write,
    output logic                  [CFG.carriers-1:0]                        evm_mask,
    output logic                  [CFG.carriers-1:0][   kcf_pkg::EVM_W-1:0] evm,
    output logic                                                            done,
    output logic                                                            norm,
    output logic                  [CFG.carriers-1:0][  kcf_pkg::LOGW_W-1:0] logw_out,
    output logic                  [CFG.carriers-1:0]                        use_mask,
    output logic                  [CFG.carriers-1:0]                        old_mask
);

  import kcf_pkg::*;

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------

  localparam int unsigned CARRIERS = CFG.carriers;
  localparam int unsigned CAR_W = $clog2(CARRIERS);
  localparam int unsigned COUNT_W = CAR_W + 1;
  localparam int unsigned LOG_IN_W = D_W;
  localparam int unsigned LOG_W = $clog2(LOG_IN_W) + 16;
  // A sum over the carriers stays below 2^26 in magnitude, so the sums take
  // the width of the log values.
  localparam int unsigned VAL_W = 28;
  localparam int unsigned SUM_W = VAL_W;
  localparam int unsigned LOW_W = 24;
  localparam int unsigned HIGH_W = VAL_W - LOW_W;
  localparam int unsigned CLAMP_W = 24;
  localparam int unsigned STEP_E_W = 18;
  localparam int unsigned PRODUCT_W = 36;
  localparam int unsigned MOVE_W = 20;

  // One logarithm per op. The logarithm of every op after the first starts in
  // the last cycle of the op before, so each result is added by the second
  // last cycle of its op and its carry settles before the op ends.
  localparam int unsigned LOG_LAT = 19;
  localparam int unsigned OP_CYC = LOG_LAT + 1;

  // The divider starts a few cycles into its phase, after the sums have
  // settled, and delivers in the last cycle of the phase.
  localparam int unsigned DIV_LAT = SUM_W + 3;
  localparam int unsigned DIV_CYC = 36;
  localparam int unsigned DIV_START = DIV_CYC - 1 - DIV_LAT;
  localparam int unsigned CYC_W = 6;

  localparam logic signed [VAL_W-1:0] COMMON_OFFSET = VAL_W'((17 + ((CFG.lanes == 2) ? 1 : 0)) << 16);
  localparam logic signed [VAL_W-1:0] BUDGET_OFFSET = VAL_W'(32 << 16);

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
  } phase_e;

  // Coefficients of a log result for the two accumulators
  typedef enum logic [2:0] {
    COEF_ZERO,
    COEF_PLUS,
    COEF_PLUS2,
    COEF_MINUS,
    COEF_MINUS2
  } coef_e;

  typedef struct packed {
    kcf_operand_e operand;
    coef_e    first;
    coef_e    second;
  } op_t;

  function automatic op_t op_of(phase_e phase, logic [2:0] index);
    op_t op;
    op = '{operand: OPD_INJECTED, first: COEF_ZERO, second: COEF_ZERO};
    unique case (phase)
      U_COMMON: begin
        unique case (index)
          3'd0:    op = '{operand: OPD_INJECTED, first: COEF_PLUS, second: COEF_ZERO};
          3'd1:    op = '{operand: OPD_BEATS, first: COEF_MINUS, second: COEF_ZERO};
          default: op = '{operand: OPD_SPLIT, first: COEF_MINUS, second: COEF_ZERO};
        endcase
      end
      U_CARRIER: begin
        unique case (index)
          3'd0:    op = '{operand: OPD_WEIGHT, first: COEF_PLUS2, second: COEF_ZERO};
          3'd1:    op = '{operand: OPD_ENERGY, first: COEF_PLUS, second: COEF_ZERO};
          3'd2:    op = '{operand: OPD_POWER, first: COEF_MINUS, second: COEF_ZERO};
          default: op = '{operand: OPD_BUDGET, first: COEF_MINUS2, second: COEF_ZERO};
        endcase
      end
      C_CARRIER: begin
        unique case (index)
          3'd0:    op = '{operand: OPD_POWER, first: COEF_PLUS, second: COEF_PLUS};
          3'd1:    op = '{operand: OPD_BUDGET_OLD, first: COEF_PLUS2, second: COEF_ZERO};
          3'd2:    op = '{operand: OPD_ENERGY_OLD, first: COEF_MINUS, second: COEF_ZERO};
          3'd3:    op = '{operand: OPD_BUDGET_NEW, first: COEF_ZERO, second: COEF_PLUS2};
          default: op = '{operand: OPD_ENERGY_NEW, first: COEF_ZERO, second: COEF_MINUS};
        endcase
      end
      default: begin
      end
    endcase
    return op;
  endfunction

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

  function automatic split_t accumulate(split_t sum, coef_e coef, logic [LOG_W-1:0] value);
    logic [VAL_W-1:0] term;
    term = (coef inside {COEF_PLUS2, COEF_MINUS2}) ? VAL_W'(value) << 1 : VAL_W'(value);
    unique case (coef)
      COEF_PLUS, COEF_PLUS2:   return split_add(sum, term, 1'b0);
      COEF_MINUS, COEF_MINUS2: return split_add(sum, term, 1'b1);
      default:                 return split_settle(sum);
    endcase
  endfunction

  function automatic logic [LOGW_W-1:0] clamp(logic signed [CLAMP_W-1:0] value,
                                              logic signed [LOGW_W-1:0] low,
                                              logic signed [LOGW_W-1:0] high);
    logic signed [CLAMP_W-1:0] raised;
    raised = (value < CLAMP_W'(low)) ? CLAMP_W'(low) : value;
    return (raised > CLAMP_W'(high)) ? high : LOGW_W'(raised);
  endfunction

  // ---------------------------------------------------------------------------
  // Sequencing
  // ---------------------------------------------------------------------------

  phase_e             phase_q;
  logic   [CAR_W-1:0] carrier_q;
  logic   [      2:0] op_q;
  logic   [CYC_W-1:0] cyc_q;
  logic               commit_q;
  logic               full_q;

  logic   [      2:0] ops;
  logic   [CYC_W-1:0] per_carrier;
  logic               log_phase;
  logic               carrier_phase;
  logic               last_carrier;
  logic               wrap;
  logic               op_last_cycle;
  logic               op_result;
  logic               phase_end;
  phase_e             next_phase;

  always_comb begin
    ops = 3'd0;
    per_carrier = CYC_W'(1);
    unique case (phase_q)
      U_COMMON: ops = 3'd3;
      U_CARRIER: ops = 3'd4;
      C_CARRIER: ops = 3'd5;
      U_MOVE: per_carrier = CYC_W'(5);
      U_TRIAL, C_PLACE, C_FINAL: per_carrier = CYC_W'(3);
      U_FINAL, C_SUMS: per_carrier = CYC_W'(2);
      U_DIV_MOVE, U_DIV_SHIFT, C_DIV_RESIDUAL, C_DIV_OLD, C_DIV_PLACED:
      per_carrier = CYC_W'(DIV_CYC);
      default: begin
      end
    endcase
  end

  assign log_phase = phase_q inside {U_COMMON, U_CARRIER, C_CARRIER};
  assign carrier_phase = phase_q inside {U_CARRIER, U_RANGE, U_MOVE, U_TRIAL, U_FINAL, C_CARRIER,
                                         C_SUMS, C_PLACE, C_FINAL};
  assign last_carrier = !carrier_phase || (carrier_q == CAR_W'(CARRIERS - 1));
  assign wrap = log_phase && (op_q == ops);
  assign op_last_cycle = log_phase && !wrap && (cyc_q == CYC_W'(OP_CYC - 1));
  assign op_result = log_phase && !wrap
                   && (cyc_q == ((op_q == '0) ? CYC_W'(OP_CYC - 1) : CYC_W'(OP_CYC - 2)));

  always_comb begin
    if (log_phase) begin
      phase_end = wrap && last_carrier;
    end else begin
      phase_end = (cyc_q == per_carrier - CYC_W'(1)) && last_carrier;
    end
  end

  always_comb begin
    unique case (phase_q)
      U_COMMON:       next_phase = U_CARRIER;
      U_CARRIER:      next_phase = full_q ? U_RANGE : LOOP_DONE;
      U_RANGE:        next_phase = U_MID;
      U_MID:          next_phase = U_MOVE;
      U_MOVE:         next_phase = U_DIV_MOVE;
      U_DIV_MOVE:     next_phase = U_TRIAL;
      U_TRIAL:        next_phase = U_DIV_SHIFT;
      U_DIV_SHIFT:    next_phase = U_FINAL;
      U_FINAL:        next_phase = LOOP_DONE;
      C_CARRIER:      next_phase = C_SUMS;
      C_SUMS:         next_phase = C_DIV_RESIDUAL;
      C_DIV_RESIDUAL: next_phase = C_DIV_OLD;
      C_DIV_OLD:      next_phase = C_PLACE;
      C_PLACE:        next_phase = C_DIV_PLACED;
      C_DIV_PLACED:   next_phase = C_RECENTRE;
      C_RECENTRE:     next_phase = C_FINAL;
      C_FINAL:        next_phase = LOOP_DONE;
      default:        next_phase = LOOP_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q   <= LOOP_IDLE;
      carrier_q <= '0;
      op_q      <= '0;
      cyc_q     <= '0;
    end else if (start_commit || start_update) begin
      phase_q   <= start_commit ? C_CARRIER : U_COMMON;
      carrier_q <= '0;
      op_q      <= '0;
      cyc_q     <= '0;
    end else if (phase_q != LOOP_IDLE) begin
      if (phase_end) begin
        phase_q   <= next_phase;
        carrier_q <= '0;
        op_q      <= '0;
        cyc_q     <= '0;
      end else if (wrap) begin
        carrier_q <= carrier_q + 1'b1;
        op_q      <= '0;
        cyc_q     <= '0;
      end else if (op_last_cycle) begin
        op_q  <= op_q + 1'b1;
        cyc_q <= '0;
      end else if (!log_phase && cyc_q == per_carrier - CYC_W'(1)) begin
        carrier_q <= carrier_q + 1'b1;
        cyc_q     <= '0;
      end else begin
        cyc_q <= cyc_q + 1'b1;
      end
    end
  end

  assign busy = (phase_q != LOOP_IDLE);
  assign done = (phase_q == LOOP_DONE);

  // ---------------------------------------------------------------------------
  // Logarithm and divider
  // ---------------------------------------------------------------------------

  kcf_fairctl_t                fairctl_q;
  logic         [CARRIERS-1:0] measured_d;
  logic         [CARRIERS-1:0] used_d;
  logic         [CARRIERS-1:0] active_d;
  logic         [CARRIERS-1:0] committed_d;
  logic         [CARRIERS-1:0] retained_d;
  logic         [CARRIERS-1:0] known_d;
  logic         [CARRIERS-1:0] placed_d;
  logic         [ COUNT_W-1:0] used_count_d;
  logic         [ COUNT_W-1:0] active_count_d;
  logic         [ COUNT_W-1:0] placed_count_d;
  coef_e                       first_coef;
  coef_e                       second_coef;
  kcf_operand_e                log_operand;
  logic         [   LOG_W-1:0] log_result;
  logic                        log_busy;
  logic                        log_start;

  assign first_coef = op_of(phase_q, op_q).first;
  assign second_coef = op_of(phase_q, op_q).second;
  assign log_operand = op_of(phase_q, (cyc_q == '0) ? op_q : op_q + 1'b1).operand;
  assign log_start = log_phase && !wrap
                   && ((cyc_q == '0 && op_q == '0) || (op_last_cycle && op_q + 1'b1 < ops));

  kcf_fair_operand #(
      .CFG    (CFG),
      .D_W    (D_W),
      .LEN_W  (LEN_W),
      .SPLIT_W(SPLIT_W)
  ) u_operand (
      .clk         (clk),
      .rst_n       (rst_n),
      .start_update(start_update),
      .start_commit(start_commit),
      .injected    (injected),
      .beats       (beats),
      .rec_enable  (rec_enable),
      .rec_weight  (rec_weight),
      .rec_energy  (rec_energy),
      .rec_budget  (rec_budget),
      .rec_split   (rec_split),
      .power       (power),
      .table_active(table_active),
      .table_shadow(table_shadow),
      .slot_energy (slot_energy),
      .commit_open (commit_open),
      .measured    (measured_d),
      .used        (used_d),
      .active      (active_d),
      .committed   (committed_d),
      .retained    (retained_d),
      .known       (known_d),
      .placed      (placed_d),
      .used_count  (used_count_d),
      .active_count(active_count_d),
      .placed_count(placed_count_d),
      .update_full (update_full),
      .log_start   (log_start),
      .operand     (log_operand),
      .carrier     (carrier_q),
      .result      (log_result),
      .busy        (log_busy)
  );

  logic                    div_start;
  logic signed [SUM_W-1:0] div_numerator;
  logic        [COUNT_W:0] div_denominator;
  logic signed [SUM_W-1:0] div_quotient;
  logic                    div_busy;
  logic                    div_phase;
  logic                    div_result;

  assign div_phase = phase_q inside {U_DIV_MOVE, U_DIV_SHIFT, C_DIV_RESIDUAL, C_DIV_OLD, C_DIV_PLACED};
  assign div_start = div_phase && (cyc_q == CYC_W'(DIV_START));
  assign div_result = div_phase && (cyc_q == CYC_W'(DIV_CYC - 1));

  kcf_fair_div #(
      .CFG  (CFG),
      .NUM_W(SUM_W),
      .DEN_W(COUNT_W + 1)
  ) u_div (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (div_start),
      .numerator  (div_numerator),
      .denominator(div_denominator),
      .quotient   (div_quotient),
      .busy       (div_busy)
  );

  // ---------------------------------------------------------------------------
  // Datapath
  // ---------------------------------------------------------------------------

  logic        [ CARRIERS-1:0]             used_q;
  logic        [ CARRIERS-1:0]             measured_q;
  logic        [ CARRIERS-1:0]             active_q;
  logic        [ CARRIERS-1:0]             committed_q;
  logic        [ CARRIERS-1:0]             retained_q;
  logic        [ CARRIERS-1:0]             known_q;
  logic        [ CARRIERS-1:0]             placed_q;
  logic        [  COUNT_W-1:0]             used_count_q;
  logic        [  COUNT_W-1:0]             active_count_q;
  logic        [  COUNT_W-1:0]             placed_count_q;

  logic signed [ CARRIERS-1:0][ VAL_W-1:0] first_q;
  logic signed [ CARRIERS-1:0][ VAL_W-1:0] second_q;
  logic        [ CARRIERS-1:0][ EVM_W-1:0] evm_q;
  logic        [ CARRIERS-1:0][LOGW_W-1:0] logw_q;

  split_t                                  acc_first_q;
  split_t                                  acc_second_q;
  logic signed [    VAL_W-1:0]             common_q;
  logic signed [    VAL_W-1:0]             high_q;
  logic signed [    VAL_W-1:0]             low_q;
  logic                                    range_found_q;
  logic signed [    VAL_W-1:0]             middle_q;
  logic signed [    VAL_W-1:0]             work_q;
  logic signed [ STEP_E_W-1:0]             error_q;
  logic signed [PRODUCT_W-1:0]             product_q;
  logic signed [   MOVE_W-1:0]             rounded_q;
  split_t                                  sum_first_q;
  split_t                                  sum_second_q;
  logic signed [    SUM_W-1:0]             quotient_q;
  logic signed [    VAL_W-1:0]             residual_q;
  logic signed [    SUM_W-1:0]             old_mean_q;
  logic signed [    VAL_W-1:0]             recentre_q;
  logic signed [  CLAMP_W-1:0]             trial_q;
  logic        [   LOGW_W-1:0]             clamped_q;

  logic signed [    VAL_W-1:0]             rho;
  logic signed [    VAL_W-1:0]             scaled_logw;
  logic signed [   LOGW_W-1:0]             floor_lw;
  logic signed [   LOGW_W-1:0]             ceiling_lw;
  logic signed [    VAL_W-1:0]             estimate;

  assign rho = first_q[carrier_q];
  assign scaled_logw = VAL_W'(signed'(logw_q[carrier_q])) <<< 6;
  assign floor_lw = signed'(fairctl_q.floor_lw);
  assign ceiling_lw = signed'(fairctl_q.ceiling_lw);
  assign estimate = work_q >>> 8;

  always_comb begin
    div_numerator   = sum_first_q.value;
    div_denominator = {1'b0, used_count_q};
    unique case (phase_q)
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
      commit_q       <= 1'b0;
      full_q         <= 1'b0;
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
    end else if (start_commit || start_update) begin
      fairctl_q      <= fairctl;
      commit_q       <= start_commit;
      full_q         <= !start_commit && update_full;
      used_q         <= used_d;
      measured_q     <= measured_d;
      active_q       <= active_d;
      committed_q    <= committed_d;
      retained_q     <= retained_d;
      known_q        <= known_d;
      placed_q       <= placed_d;
      used_count_q   <= used_count_d;
      active_count_q <= active_count_d;
      placed_count_q <= placed_count_d;
      logw_q         <= logw;
      acc_first_q    <= '0;
      acc_second_q   <= '0;
      sum_first_q    <= '0;
      sum_second_q   <= '0;
      range_found_q  <= 1'b0;
    end else begin
      acc_first_q  <= split_settle(acc_first_q);
      acc_second_q <= split_settle(acc_second_q);
      sum_first_q  <= split_settle(sum_first_q);
      sum_second_q <= split_settle(sum_second_q);

      unique case (phase_q)

        // Log sums of the estimate and of the placement targets
        U_COMMON, U_CARRIER, C_CARRIER: begin
          if (op_result) begin
            acc_first_q  <= accumulate(acc_first_q, first_coef, log_result);
            acc_second_q <= accumulate(acc_second_q, second_coef, log_result);
          end
          if (phase_q == U_CARRIER && op_q == 3'd3 && cyc_q == '0) begin
            work_q <= acc_first_q.value + VAL_W'(128);
          end
          if (phase_q == U_CARRIER && op_q == 3'd3 && cyc_q == CYC_W'(1)) begin
            evm_q[carrier_q] <= (estimate > VAL_W'(32767)) ? EVM_W'(32767)
                              : (estimate < -VAL_W'(32768)) ? EVM_W'(-32768) : EVM_W'(estimate);
          end
          if (wrap) begin
            unique case (phase_q)
              U_COMMON: begin
                common_q    <= acc_first_q.value - COMMON_OFFSET;
                acc_first_q <= split_t'({acc_first_q.value - COMMON_OFFSET, 1'b0});
              end
              U_CARRIER: begin
                first_q[carrier_q] <= acc_first_q.value + BUDGET_OFFSET;
                acc_first_q        <= split_t'({common_q, 1'b0});
              end
              default: begin
                first_q[carrier_q]  <= acc_first_q.value;
                second_q[carrier_q] <= acc_second_q.value;
                acc_first_q         <= '0;
                acc_second_q        <= '0;
              end
            endcase
          end
        end

        // Midpoint of the carriers in use
        U_RANGE: begin
          if (used_q[carrier_q]) begin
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
          unique case (cyc_q)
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
              if (used_q[carrier_q]) begin
                second_q[carrier_q] <= -VAL_W'(rounded_q);
                sum_first_q         <= split_add(sum_first_q, SUM_W'(rounded_q), 1'b1);
              end
            end
          endcase
        end

        U_DIV_MOVE, U_DIV_SHIFT, C_DIV_RESIDUAL, C_DIV_OLD, C_DIV_PLACED: begin
          if (div_result) begin
            unique case (phase_q)
              C_DIV_RESIDUAL: residual_q <= VAL_W'(div_quotient);
              C_DIV_OLD:      old_mean_q <= div_quotient;
              default:        quotient_q <= div_quotient;
            endcase
            if (phase_q inside {U_DIV_MOVE, C_DIV_OLD}) begin
              sum_first_q  <= '0;
              sum_second_q <= '0;
            end
          end
        end

        // Clamped trial weights and the sums before and after
        U_TRIAL: begin
          unique case (cyc_q)
            CYC_W'(0): begin
              trial_q <= CLAMP_W'(signed'(logw_q[carrier_q])) + CLAMP_W'(second_q[carrier_q])
                       - CLAMP_W'(quotient_q);
            end
            CYC_W'(1): clamped_q <= clamp(trial_q, floor_lw, ceiling_lw);
            default: begin
              if (used_q[carrier_q]) begin
                first_q[carrier_q] <= VAL_W'(signed'(clamped_q));
                sum_first_q <= split_add(sum_first_q, SUM_W'(signed'(logw_q[carrier_q])), 1'b0);
                sum_second_q <= split_add(sum_second_q, SUM_W'(signed'(clamped_q)), 1'b0);
              end
            end
          endcase
        end

        // Recentring shift, clamped again
        U_FINAL: begin
          if (cyc_q == '0) begin
            trial_q <= CLAMP_W'(first_q[carrier_q]) + CLAMP_W'(quotient_q);
          end else if (used_q[carrier_q]) begin
            logw_q[carrier_q] <= clamp(trial_q, floor_lw, ceiling_lw);
          end
        end

        // Residuals of the carriers in use and the old mean
        C_SUMS: begin
          if (cyc_q == '0) begin
            work_q <= scaled_logw - first_q[carrier_q];
          end else begin
            if (used_q[carrier_q]) begin
              sum_first_q <= split_add(sum_first_q, SUM_W'(work_q), 1'b0);
            end
            if (active_q[carrier_q]) begin
              sum_second_q <= split_add(sum_second_q, SUM_W'(scaled_logw), 1'b0);
            end
          end
        end

        // Shifted and seeded log weights, LSB 2^-17
        C_PLACE: begin
          unique case (cyc_q)
            CYC_W'(0): begin
              work_q <= known_q[carrier_q] ? second_q[carrier_q] - first_q[carrier_q] : '0;
            end
            CYC_W'(1): begin
              work_q <= retained_q[carrier_q] ? scaled_logw + work_q
                                              : residual_q + second_q[carrier_q];
            end
            default: begin
              if (placed_q[carrier_q]) begin
                first_q[carrier_q] <= work_q;
                sum_first_q        <= split_add(sum_first_q, SUM_W'(work_q), 1'b0);
              end
            end
          endcase
        end

        C_RECENTRE: begin
          recentre_q <= (active_count_q != '0 && placed_count_q != '0) ? VAL_W'(old_mean_q - quotient_q) : '0;
        end

        C_FINAL: begin
          unique case (cyc_q)
            CYC_W'(0): work_q <= first_q[carrier_q] + recentre_q;
            CYC_W'(1): trial_q <= CLAMP_W'((work_q + VAL_W'(32)) >>> 6);
            default: begin
              if (placed_q[carrier_q]) begin
                logw_q[carrier_q] <= clamp(trial_q, floor_lw, ceiling_lw);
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

  assign evm_write = (phase_q == U_CARRIER) && phase_end;
  assign evm_mask  = measured_q;
  assign evm       = evm_q;
  assign norm      = commit_q || full_q;
  assign logw_out  = logw_q;
  assign use_mask  = full_q ? active_q : committed_q;
  assign old_mask  = full_q ? active_q : placed_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_log_ready :
  assert property (@(posedge clk) disable iff (!rst_n) op_result |-> !log_busy);

  a_acc_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
    wrap || (phase_q == U_CARRIER && op_q == 3'd3 && cyc_q == '0)
    |-> !acc_first_q.carry && !acc_second_q.carry);

  a_sum_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
    div_start |-> !sum_first_q.carry && !sum_second_q.carry);

  a_div_ready :
  assert property (@(posedge clk) disable iff (!rst_n) div_result |-> !div_busy);

  a_range_order :
  assert property (@(posedge clk) disable iff (!rst_n) phase_q == U_MID |-> high_q >= low_q);

  a_full_in_use :
  assert property (@(posedge clk) disable iff (!rst_n) full_q && busy |-> used_count_q >= COUNT_W'(2));

  a_update_alone :
  assert property (@(posedge clk) disable iff (!rst_n) start_update |-> !busy && !start_commit);
`endif

endmodule
