// =============================================================================
// kcf_fair_loop.sv
// Weight loop phases, logarithm and divider
// =============================================================================

module kcf_fair_loop #(
    parameter kcf_pkg::kcf_cfg_t CFG   = kcf_pkg::KCF_CFG,
    parameter int unsigned       D_W   = 58,
    parameter int unsigned       LEN_W = 24
) (
    input  logic                                                                     clk,
    input  logic                                                                     rst_n,
    input  logic                                                                     start_update,
    input  logic                                                                     start_commit,
    input  logic                  [                D_W-1:0]                          injected,
    input  logic                  [              LEN_W-1:0]                          beats,
    input  logic                  [       CFG.carriers-1:0]                          rec_enable,
    input  logic                  [       CFG.carriers-1:0][  kcf_pkg::BUDGET_W-1:0] rec_budget,
    input  logic                  [kcf_pkg::BAND_SUM_W-1:0]                          band_total,
    input  logic                  [       CFG.carriers-1:0][kcf_pkg::BAND_SUM_W-1:0] band_energy,
    input  logic                  [       CFG.carriers-1:0][     kcf_pkg::PWR_W-1:0] power,
    input  kcf_pkg::kcf_carrier_t [       CFG.carriers-1:0]                          table_active,
    input  kcf_pkg::kcf_carrier_t [       CFG.carriers-1:0]                          table_shadow,
    input  logic                  [          CFG.slots-1:0][  kcf_pkg::ENERGY_W-1:0] slot_energy,
    input  logic                                                                     commit_open,
    input  kcf_pkg::kcf_fairctl_t                                                    fairctl,
    input  logic                  [       CFG.carriers-1:0][    kcf_pkg::LOGW_W-1:0] logw,
    output logic                                                                     busy,
    output logic                                                                     update_full,
    output logic                                                                     evm_write,
    output logic                  [       CFG.carriers-1:0]                          evm_mask,
    output logic                  [       CFG.carriers-1:0][     kcf_pkg::EVM_W-1:0] evm,
    output logic                                                                     done,
    output logic                                                                     norm,
    output logic                  [       CFG.carriers-1:0][    kcf_pkg::LOGW_W-1:0] logw_out,
    output logic                  [       CFG.carriers-1:0]                          use_mask,
    output logic                  [       CFG.carriers-1:0]                          old_mask
);

  import kcf_pkg::*;
  import kcf_fair_loop_pkg::*;

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------

  localparam int unsigned CARRIERS = CFG.carriers;
  localparam int unsigned CAR_W = $clog2(CARRIERS);
  localparam int unsigned COUNT_W = CAR_W + 1;
  localparam int unsigned LOG_IN_W = D_W;
  localparam int unsigned LOG_W = $clog2(LOG_IN_W) + 16;
  localparam int unsigned SUM_W = LOOP_VAL_W;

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
  localparam int unsigned CYC_W = LOOP_CYC_W;

  typedef struct packed {
    kcf_log_operand_e operand;
    kcf_loop_coef_e   first;
    kcf_loop_coef_e   second;
  } op_t;

  function automatic op_t op_of(kcf_loop_phase_e phase, logic [LOOP_OP_W-1:0] index);
    op_t op;
    op = '{operand: LOG_INJECTED, first: COEF_ZERO, second: COEF_ZERO};
    unique case (phase)
      U_COMMON: begin
        unique case (index)
          3'd0:    op = '{operand: LOG_INJECTED, first: COEF_PLUS, second: COEF_ZERO};
          3'd1:    op = '{operand: LOG_BEATS, first: COEF_MINUS, second: COEF_ZERO};
          default: op = '{operand: LOG_TOTAL, first: COEF_MINUS, second: COEF_ZERO};
        endcase
      end
      U_CARRIER: begin
        unique case (index)
          3'd0:    op = '{operand: LOG_BAND, first: COEF_PLUS, second: COEF_ZERO};
          3'd1:    op = '{operand: LOG_POWER, first: COEF_MINUS, second: COEF_ZERO};
          default: op = '{operand: LOG_BUDGET, first: COEF_MINUS2, second: COEF_ZERO};
        endcase
      end
      C_CARRIER: begin
        unique case (index)
          3'd0:    op = '{operand: LOG_POWER, first: COEF_PLUS, second: COEF_PLUS};
          3'd1:    op = '{operand: LOG_BUDGET_OLD, first: COEF_PLUS2, second: COEF_ZERO};
          3'd2:    op = '{operand: LOG_ENERGY_OLD, first: COEF_MINUS, second: COEF_ZERO};
          3'd3:    op = '{operand: LOG_BUDGET_NEW, first: COEF_ZERO, second: COEF_PLUS2};
          default: op = '{operand: LOG_ENERGY_NEW, first: COEF_ZERO, second: COEF_MINUS};
        endcase
      end
      default: begin
      end
    endcase
    return op;
  endfunction

  // ---------------------------------------------------------------------------
  // Sequencing
  // ---------------------------------------------------------------------------

  kcf_loop_phase_e                 phase_q;
  logic            [    CAR_W-1:0] carrier_q;
  logic            [LOOP_OP_W-1:0] op_q;
  logic            [    CYC_W-1:0] cyc_q;
  logic                            commit_q;
  logic                            full_q;

  logic            [LOOP_OP_W-1:0] ops;
  logic            [    CYC_W-1:0] per_carrier;
  logic                            log_phase;
  logic                            carrier_phase;
  logic                            last_carrier;
  logic                            wrap;
  logic                            op_last_cycle;
  logic                            op_result;
  logic                            phase_end;
  kcf_loop_phase_e                 next_phase;

  always_comb begin
    ops = 3'd0;
    per_carrier = CYC_W'(1);
    unique case (phase_q)
      U_COMMON: ops = 3'd3;
      U_CARRIER: ops = 3'd3;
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_q <= 1'b0;
      full_q   <= 1'b0;
    end else if (start_commit || start_update) begin
      commit_q <= start_commit;
      full_q   <= !start_commit && update_full;
    end
  end

  assign busy = (phase_q != LOOP_IDLE);
  assign done = (phase_q == LOOP_DONE);

  // ---------------------------------------------------------------------------
  // Logarithm and divider
  // ---------------------------------------------------------------------------

  logic             [CARRIERS-1:0] measured_d;
  logic             [CARRIERS-1:0] used_d;
  logic             [CARRIERS-1:0] active_d;
  logic             [CARRIERS-1:0] committed_d;
  logic             [CARRIERS-1:0] retained_d;
  logic             [CARRIERS-1:0] known_d;
  logic             [CARRIERS-1:0] placed_d;
  logic             [ COUNT_W-1:0] used_count_d;
  logic             [ COUNT_W-1:0] active_count_d;
  logic             [ COUNT_W-1:0] placed_count_d;
  kcf_loop_coef_e                  first_coef;
  kcf_loop_coef_e                  second_coef;
  kcf_log_operand_e                log_operand;
  logic             [   LOG_W-1:0] log_result;
  logic                            log_busy;
  logic                            log_start;

  assign first_coef = op_of(phase_q, op_q).first;
  assign second_coef = op_of(phase_q, op_q).second;
  assign log_operand = op_of(phase_q, (cyc_q == '0) ? op_q : op_q + 1'b1).operand;
  assign log_start = log_phase && !wrap
                   && ((cyc_q == '0 && op_q == '0) || (op_last_cycle && op_q + 1'b1 < ops));

  kcf_fair_operand #(
      .CFG  (CFG),
      .D_W  (D_W),
      .LEN_W(LEN_W)
  ) u_operand (
      .clk         (clk),
      .rst_n       (rst_n),
      .start_update(start_update),
      .start_commit(start_commit),
      .injected    (injected),
      .beats       (beats),
      .rec_enable  (rec_enable),
      .rec_budget  (rec_budget),
      .band_total  (band_total),
      .band_energy (band_energy),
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

  kcf_fair_loop_dp #(
      .CFG  (CFG),
      .LOG_W(LOG_W)
  ) u_dp (
      .clk            (clk),
      .rst_n          (rst_n),
      .start_update   (start_update),
      .start_commit   (start_commit),
      .fairctl        (fairctl),
      .logw           (logw),
      .measured       (measured_d),
      .used           (used_d),
      .active         (active_d),
      .committed      (committed_d),
      .retained       (retained_d),
      .known          (known_d),
      .placed         (placed_d),
      .used_count     (used_count_d),
      .active_count   (active_count_d),
      .placed_count   (placed_count_d),
      .full           (full_q),
      .phase          (phase_q),
      .carrier        (carrier_q),
      .op             (op_q),
      .cyc            (cyc_q),
      .wrap           (wrap),
      .op_result      (op_result),
      .first_coef     (first_coef),
      .second_coef    (second_coef),
      .log_result     (log_result),
      .div_start      (div_start),
      .div_result     (div_result),
      .div_quotient   (div_quotient),
      .div_numerator  (div_numerator),
      .div_denominator(div_denominator),
      .evm_mask       (evm_mask),
      .evm            (evm),
      .logw_out       (logw_out),
      .use_mask       (use_mask),
      .old_mask       (old_mask)
  );

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  assign evm_write = (phase_q == U_CARRIER) && phase_end;
  assign norm      = commit_q || full_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_log_ready :
  assert property (@(posedge clk) disable iff (!rst_n) op_result |-> !log_busy);

  a_div_ready :
  assert property (@(posedge clk) disable iff (!rst_n) div_result |-> !div_busy);

  a_update_alone :
  assert property (@(posedge clk) disable iff (!rst_n) start_update |-> !busy && !start_commit);
`endif

endmodule
