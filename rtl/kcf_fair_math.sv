// =============================================================================
// kcf_fair_math.sv
// Sequential weight normalization engine
// =============================================================================

module kcf_fair_math #(
    parameter kcf_pkg::kcf_cfg_t CFG = kcf_pkg::KCF_CFG
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic                                           start,
    input  logic [CFG.carriers-1:0]                        use_mask,
    input  logic [CFG.carriers-1:0]                        old_mask,
    input  logic [CFG.carriers-1:0][  kcf_pkg::LOGW_W-1:0] logw_in,
    output logic                                           done,
    output logic [CFG.carriers-1:0][  kcf_pkg::LOGW_W-1:0] logw_out,
    output logic [CFG.carriers-1:0][kcf_pkg::WEIGHT_W-1:0] weight_out
);

  import kcf_pkg::*;

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------

  localparam int unsigned CARRIERS = CFG.carriers;
  localparam int unsigned CAR_W = $clog2(CARRIERS);
  localparam int unsigned SUM_W = LOGW_W + 3;
  localparam int unsigned DIFF_W = LOGW_W + 1;
  localparam int unsigned FRAC_W = 11;
  localparam int unsigned SHARE_W = 18;
  localparam int unsigned TOTAL_W = SHARE_W + 3;
  localparam int unsigned MUL_W = 18;
  localparam int unsigned PRODUCT_W = 2 * MUL_W;
  localparam int unsigned QUOT_W = 19;
  localparam int unsigned REM_W = TOTAL_W + 1;
  localparam int unsigned STEP_W = 8;
  localparam int unsigned EXP_STEPS = 2 * FRAC_W + 2;

  localparam logic [MUL_W-1:0] ONE = MUL_W'(1) << 17;
  localparam logic [TOTAL_W-1:0] RECIP_REM = TOTAL_W'(1) << (34 - QUOT_W);
  localparam logic [WEIGHT_W-1:0] WEIGHT_ONE = WEIGHT_W'(1) << 17;

  // round(2^17 * 2^(-2^i / 2048)) for bit i of the fraction
  localparam logic [MUL_W-1:0] EXP_FACTOR[FRAC_W] = '{
      18'd131028,
      18'd130983,
      18'd130895,
      18'd130718,
      18'd130364,
      18'd129660,
      18'd128263,
      18'd125515,
      18'd120194,
      18'd110218,
      18'd92682
  };

  typedef enum logic [2:0] {
    ENG_IDLE,
    ENG_MEAN,
    ENG_MEAN_DIV,
    ENG_MAX,
    ENG_EXP,
    ENG_RECIP,
    ENG_WEIGHT,
    ENG_REF
  } phase_e;

  // ---------------------------------------------------------------------------
  // Sequencing
  // ---------------------------------------------------------------------------

  phase_e              phase_q;
  logic   [STEP_W-1:0] step_q;
  logic   [ CAR_W-1:0] carrier_q;
  logic                phase_end;
  logic                done_q;

  always_comb begin
    unique case (phase_q)
      ENG_MEAN, ENG_MAX: phase_end = (step_q == STEP_W'(CARRIERS - 1));
      ENG_MEAN_DIV, ENG_RECIP: phase_end = (step_q == STEP_W'(QUOT_W));
      ENG_EXP:
      phase_end = (step_q == STEP_W'(EXP_STEPS - 1)) && (carrier_q == CAR_W'(CARRIERS - 1));
      ENG_WEIGHT: phase_end = (step_q == STEP_W'(CARRIERS + 1));
      default: phase_end = 1'b1;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q   <= ENG_IDLE;
      step_q    <= '0;
      carrier_q <= '0;
      done_q    <= 1'b0;
    end else if (start) begin
      phase_q   <= ENG_MEAN;
      step_q    <= '0;
      carrier_q <= '0;
      done_q    <= 1'b0;
    end else begin
      done_q <= (phase_q == ENG_REF);
      if (phase_q == ENG_IDLE) begin
        step_q <= '0;
      end else if (phase_end) begin
        step_q    <= '0;
        carrier_q <= '0;
        unique case (phase_q)
          ENG_MEAN:     phase_q <= ENG_MEAN_DIV;
          ENG_MEAN_DIV: phase_q <= ENG_MAX;
          ENG_MAX:      phase_q <= ENG_EXP;
          ENG_EXP:      phase_q <= ENG_RECIP;
          ENG_RECIP:    phase_q <= ENG_WEIGHT;
          ENG_WEIGHT:   phase_q <= ENG_REF;
          default:      phase_q <= ENG_IDLE;
        endcase
      end else if (phase_q == ENG_EXP && step_q == STEP_W'(EXP_STEPS - 1)) begin
        step_q    <= '0;
        carrier_q <= carrier_q + 1'b1;
      end else begin
        step_q <= step_q + 1'b1;
      end
    end
  end

  assign done = done_q;

  // ---------------------------------------------------------------------------
  // Shared divider
  // ---------------------------------------------------------------------------

  // Restoring division, one quotient bit per cycle after a set-up cycle
  logic [TOTAL_W-1:0] rem_q;
  logic [ QUOT_W-1:0] dividend_q;
  logic [  MUL_W-1:0] quotient_q;
  logic [TOTAL_W-1:0] divisor_q;
  logic [  REM_W-1:0] rem_shift;
  logic               rem_fits;

  assign rem_shift = {rem_q, dividend_q[QUOT_W-1]};
  assign rem_fits  = (rem_shift >= REM_W'(divisor_q));

  // ---------------------------------------------------------------------------
  // Datapath
  // ---------------------------------------------------------------------------

  logic        [ CARRIERS-1:0]               use_q;
  logic        [ CARRIERS-1:0]               old_q;
  logic        [ CARRIERS-1:0][  LOGW_W-1:0] logw_q;
  logic        [ CARRIERS-1:0][ SHARE_W-1:0] share_q;
  logic        [ CARRIERS-1:0][WEIGHT_W-1:0] weight_q;

  logic signed [    SUM_W-1:0]               sum_q;
  logic        [      CAR_W:0]               count_q;
  logic signed [   LOGW_W-1:0]               mean;
  logic signed [   LOGW_W-1:0]               max_q;
  logic                                      max_found_q;
  logic        [   DIFF_W-1:0]               diff_q;
  logic        [    MUL_W-1:0]               x_q;
  logic        [PRODUCT_W-1:0]               product_q;
  logic        [  TOTAL_W-1:0]               total_q;
  logic        [    CAR_W-1:0]               ref_q;
  logic                                      ref_found_q;
  logic        [   WEIGHT_W:0]               others_q;

  logic signed [   LOGW_W-1:0]               max_value;
  logic        [   DIFF_W-1:0]               diff;
  logic        [   DIFF_W-1:0]               diff_next;
  logic        [          4:0]               exp_bit;
  logic        [    MUL_W-1:0]               exp_factor;
  logic        [    MUL_W-1:0]               factor_q;
  logic        [  SHARE_W-1:0]               share;
  logic        [    CAR_W-1:0]               weight_carrier;
  logic        [    CAR_W-1:0]               sum_carrier;
  logic        [    SUM_W-1:0]               sum_magnitude;

  // A negative sum is divided as a magnitude, which truncates toward zero
  assign sum_magnitude = sum_q[SUM_W-1] ? SUM_W'(-sum_q) : SUM_W'(sum_q);

  always_comb begin
    if (count_q == '0) begin
      mean = '0;
    end else if (sum_q[SUM_W-1]) begin
      mean = -LOGW_W'(quotient_q);
    end else begin
      mean = LOGW_W'(quotient_q);
    end
  end

  assign max_value = (use_q[step_q[CAR_W-1:0]] && !old_q[step_q[CAR_W-1:0]])
                   ? mean : logw_q[step_q[CAR_W-1:0]];

  // Odd steps 1 to 21 multiply for fraction bits 10 down to 0. Each factor is
  // chosen one step ahead, which keeps the table off the multiplier path.
  assign diff = DIFF_W'(max_q) - DIFF_W'(signed'(logw_q[carrier_q]));
  assign diff_next = (step_q == '0) ? diff : diff_q;
  assign exp_bit = 5'd10 - {1'b0, step_q[4:1]};
  assign exp_factor = (exp_bit < 5'(FRAC_W) && diff_next[exp_bit]) ? EXP_FACTOR[exp_bit[3:0]] : ONE;

  // One multiplier serves the shares and the weights
  logic [    MUL_W-1:0] mul_a;
  logic [    MUL_W-1:0] mul_b;
  logic [PRODUCT_W-1:0] product;

  assign mul_a = (phase_q == ENG_WEIGHT) ? share_q[step_q[CAR_W-1:0]] : x_q;
  assign mul_b = (phase_q == ENG_WEIGHT) ? quotient_q : factor_q;
  assign product = PRODUCT_W'(mul_a) * PRODUCT_W'(mul_b);
  assign share = x_q >> diff_q[DIFF_W-1:FRAC_W];

  assign weight_carrier = CAR_W'(step_q - STEP_W'(1));
  assign sum_carrier = CAR_W'(step_q - STEP_W'(2));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      use_q       <= '0;
      old_q       <= '0;
      logw_q      <= '0;
      share_q     <= '0;
      weight_q    <= '0;
      sum_q       <= '0;
      count_q     <= '0;
      max_q       <= '0;
      max_found_q <= 1'b0;
      diff_q      <= '0;
      x_q         <= '0;
      factor_q    <= '0;
      product_q   <= '0;
      total_q     <= '0;
      ref_q       <= '0;
      ref_found_q <= 1'b0;
      others_q    <= '0;
      rem_q       <= '0;
      dividend_q  <= '0;
      quotient_q  <= '0;
      divisor_q   <= '0;
    end else if (start) begin
      use_q       <= use_mask;
      old_q       <= old_mask;
      logw_q      <= logw_in;
      sum_q       <= '0;
      count_q     <= '0;
      max_found_q <= 1'b0;
      total_q     <= '0;
      ref_found_q <= 1'b0;
      others_q    <= '0;
    end else begin
      unique case (phase_q)

        // Mean log weight of the carriers in force
        ENG_MEAN: begin
          if (old_q[step_q[CAR_W-1:0]]) begin
            sum_q   <= sum_q + SUM_W'(signed'(logw_q[step_q[CAR_W-1:0]]));
            count_q <= count_q + 1'b1;
          end
        end

        ENG_MEAN_DIV, ENG_RECIP: begin
          if (step_q == '0) begin
            if (phase_q == ENG_MEAN_DIV) begin
              rem_q      <= '0;
              dividend_q <= QUOT_W'(sum_magnitude);
              divisor_q  <= TOTAL_W'(count_q);
            end else begin
              rem_q      <= RECIP_REM;
              dividend_q <= '0;
              divisor_q  <= total_q;
            end
            quotient_q <= '0;
          end else begin
            rem_q      <= TOTAL_W'(rem_fits ? rem_shift - REM_W'(divisor_q) : rem_shift);
            dividend_q <= dividend_q << 1;
            quotient_q <= {quotient_q[MUL_W-2:0], rem_fits};
          end
        end

        // New carriers take the mean, and the largest log weight is found
        ENG_MAX: begin
          logw_q[step_q[CAR_W-1:0]] <= max_value;
          if (use_q[step_q[CAR_W-1:0]] && (!max_found_q || max_value > max_q)) begin
            max_q       <= max_value;
            max_found_q <= 1'b1;
          end
        end

        // Share 2^-d of each carrier
        ENG_EXP: begin
          if (step_q == '0) begin
            diff_q   <= diff;
            x_q      <= ONE;
            factor_q <= exp_factor;
            if (use_q[carrier_q] && logw_q[carrier_q] == max_q && !ref_found_q) begin
              ref_q       <= carrier_q;
              ref_found_q <= 1'b1;
            end
          end else if (step_q == STEP_W'(EXP_STEPS - 1)) begin
            share_q[carrier_q] <= use_q[carrier_q] ? share : '0;
            total_q            <= total_q + (use_q[carrier_q] ? TOTAL_W'(share) : '0);
          end else if (step_q[0]) begin
            product_q <= product;
          end else begin
            x_q      <= MUL_W'((product_q + PRODUCT_W'(1 << 16)) >> 17);
            factor_q <= exp_factor;
          end
        end

        // Weights from the reciprocal of the total share
        ENG_WEIGHT: begin
          if (step_q < STEP_W'(CARRIERS)) begin
            product_q <= product;
          end
          if (step_q >= STEP_W'(1) && step_q <= STEP_W'(CARRIERS)) begin
            weight_q[weight_carrier] <= WEIGHT_W'((product_q + PRODUCT_W'(1 << 16)) >> 17);
          end
          if (step_q >= STEP_W'(2) && !(ref_found_q && sum_carrier == ref_q)) begin
            others_q <= others_q + (WEIGHT_W + 1)'(weight_q[sum_carrier]);
          end
        end

        ENG_REF: begin
          if (ref_found_q) begin
            weight_q[ref_q] <= WEIGHT_W'(WEIGHT_ONE - WEIGHT_W'(others_q));
          end
        end

        default: begin
        end
      endcase
    end
  end

  assign logw_out   = logw_q;
  assign weight_out = weight_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_reference_share :
  assert property (@(posedge clk) disable iff (!rst_n)
    phase_q == ENG_RECIP && ref_found_q |-> share_q[ref_q] == SHARE_W'(ONE));

  a_total_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    phase_q == ENG_RECIP && ref_found_q |-> total_q >= TOTAL_W'(ONE) && total_q <= TOTAL_W'(CARRIERS) * TOTAL_W'(ONE));

  a_others_below_one :
  assert property (@(posedge clk) disable iff (!rst_n)
    phase_q == ENG_REF |-> others_q <= (WEIGHT_W + 1)'(WEIGHT_ONE));

  function automatic logic [WEIGHT_W+3:0] weight_sum(logic [CARRIERS-1:0][WEIGHT_W-1:0] weights);
    logic [WEIGHT_W+3:0] sum;
    sum = '0;
    for (int k = 0; k < CARRIERS; k++) begin
      sum = sum + (WEIGHT_W + 4)'(weights[k]);
    end
    return sum;
  endfunction

  a_weights_sum :
  assert property (@(posedge clk) disable iff (!rst_n) done && ref_found_q |-> weight_sum(
      weight_q
  ) == (WEIGHT_W + 4)'(WEIGHT_ONE));
`endif

endmodule
