// =============================================================================
// kcf_dpd_align_post.sv
// Fractional lag, gain, metric and write-back of an alignment
// =============================================================================

module kcf_dpd_align_post
  import kcf_dpd_pkg::*;
#(
    parameter kcf_dpd_cfg_t CFG   = KCF_DPD_CFG,
    parameter int unsigned  SUM_W = 45
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 start,
    input  logic signed           [   SUM_W-1:0] minus_re,
    input  logic signed           [   SUM_W-1:0] minus_im,
    input  logic signed           [   SUM_W-1:0] zero_re,
    input  logic signed           [   SUM_W-1:0] zero_im,
    input  logic signed           [   SUM_W-1:0] plus_re,
    input  logic signed           [   SUM_W-1:0] plus_im,
    input  logic signed           [   SUM_W-1:0] energy_obs,
    input  logic signed           [   SUM_W-1:0] energy_tx,
    input  logic signed           [   LAG_W-1:0] peak,
    input  logic                                 write_back_on,
    input  logic                  [METRIC_W-1:0] metric_floor,
    input  logic                  [IDELAY_W-1:0] cap_delay,
    input  logic                  [FDELAY_W-1:0] cap_fraction,
    input  kcf_dpd_gain_t                        cap_gain,
    output logic                                 done,
    output kcf_dpd_align_result_t                result,
    output kcf_dpd_write_back_t                  write_back
);

  // ---------------------------------------------------------------------------
  // Constants and helpers
  // ---------------------------------------------------------------------------

  localparam int unsigned MANT_W = 18;  // signed mantissa
  localparam int unsigned UMANT_W = 17;  // unsigned mantissa
  localparam int unsigned EXP_W = 5;
  localparam int unsigned POW_W = 36;
  localparam int unsigned PARA_W = POW_W + 2;
  localparam int unsigned INTERP_W = 32;
  localparam int unsigned MUL_W = 2 * MANT_W;
  localparam int unsigned WIDE_W = 64;
  localparam int unsigned QUO_W = 19;
  localparam int unsigned SHIFT_W = 8;
  localparam int unsigned STEP_W = 7;  // u, -32 to 32
  localparam int unsigned DELAY_SUM_W = 18;
  localparam int unsigned GAIN_SUM_W = 2 * GAIN_W + 1;

  localparam logic signed [GAIN_W-1:0] GAIN_MAX = {1'b0, {(GAIN_W - 1) {1'b1}}};
  localparam logic signed [GAIN_W-1:0] GAIN_MIN = {1'b1, {(GAIN_W - 1) {1'b0}}};

  function automatic logic [EXP_W-1:0] norm_shift(input logic [WIDE_W-1:0] value);
    int bits;
    bits = 0;
    for (int i = 0; i < WIDE_W; i++) begin
      if (value[i]) bits = i + 1;
    end
    return (bits > UMANT_W) ? EXP_W'(bits - UMANT_W) : '0;
  endfunction

  function automatic logic [WIDE_W-1:0] magnitude(input logic signed [WIDE_W-1:0] value);
    return value[WIDE_W-1] ? WIDE_W'(-value) : WIDE_W'(value);
  endfunction

  // sgn(value) ((q + 1) >> 1), limited to the 18-bit range
  function automatic logic signed [GAIN_W-1:0] rounded(input logic [QUO_W-1:0] quotient,
                                                       input logic negative);
    logic [QUO_W:0] half;
    half = ({1'b0, quotient} + 1'b1) >> 1;
    if (negative) begin
      return (half > (QUO_W + 1)'(2 ** (GAIN_W - 1))) ? GAIN_MIN : GAIN_W'(-signed'(half));
    end
    return (half > (QUO_W + 1)'(2 ** (GAIN_W - 1) - 1)) ? GAIN_MAX : GAIN_W'(half);
  endfunction

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  typedef enum logic [5:0] {
    S_IDLE,
    S_MAG,
    S_MAG_OR,
    S_EXP,
    S_MANT,
    S_POW_SET,
    S_POW_MUL,
    S_POW_ADD,
    S_PAR_DIFF,
    S_PAR_DEN,
    S_PAR_MAG,
    S_PAR_CASE,
    S_PAR_LOAD,
    S_PAR_START,
    S_PAR_WAIT,
    S_INT_DIFF,
    S_INT_MUL,
    S_INT_SUM,
    S_INT_END,
    S_ENERGY_EXP,
    S_ENERGY_MANT,
    S_GAIN_LOAD,
    S_GAIN_START,
    S_GAIN_WAIT,
    S_RECIP_SET,
    S_RECIP_MUL,
    S_RECIP_ADD,
    S_RECIP_EXP,
    S_RECIP_LOAD,
    S_RECIP_START,
    S_RECIP_WAIT,
    S_METRIC_EXP,
    S_METRIC_MANT,
    S_METRIC_SET,
    S_METRIC_MUL,
    S_METRIC_ADD,
    S_METRIC_NORM,
    S_METRIC_START,
    S_METRIC_WAIT,
    S_WB_SET,
    S_WB_MUL,
    S_WB_RE,
    S_WB_MUL2,
    S_WB_IM,
    S_WB_ROUND,
    S_WB_SAT,
    S_FINISH
  } state_e;

  state_e                        state_q;
  logic        [            2:0] index_q;

  // Shared multipliers with registered operands and products
  logic signed [     MANT_W-1:0] mul_a_q        [2];
  logic signed [     MANT_W-1:0] mul_b_q        [2];
  logic signed [      MUL_W-1:0] prod_q         [2];

  // Divider
  logic                          div_start;
  logic        [      POW_W-1:0] div_num_q;
  logic signed [    SHIFT_W-1:0] div_shift_q;
  logic        [     MANT_W-1:0] div_den_q;
  logic        [      QUO_W-1:0] div_quotient;
  logic                          div_busy;
  logic                          div_done;

  // Correlation mantissas
  logic        [      SUM_W-1:0] mag_q;
  logic        [      SUM_W-1:0] or_q;
  logic        [      EXP_W-1:0] exp_q;
  logic signed [     MANT_W-1:0] x_q            [3];
  logic signed [     MANT_W-1:0] y_q            [3];
  logic        [      POW_W-1:0] pow_q          [3];

  // Parabola
  logic signed [     PARA_W-1:0] num_q;
  logic signed [     PARA_W-1:0] den_q;
  logic        [     PARA_W-1:0] num_mag_q;
  logic        [      EXP_W-1:0] den_exp_q;
  logic                          clamp_q;
  logic signed [     STEP_W-1:0] step_q;

  // Interpolation
  logic signed [     MANT_W+1:0] d1_x_q;
  logic signed [     MANT_W+1:0] d1_y_q;
  logic signed [     MANT_W+2:0] d2_x_q;
  logic signed [     MANT_W+2:0] d2_y_q;
  logic        [           10:0] step_sq_q;
  logic signed [   INTERP_W-1:0] p1_x_q;
  logic signed [   INTERP_W-1:0] p1_y_q;
  logic signed [   INTERP_W-1:0] p2_x_q;
  logic signed [   INTERP_W-1:0] p2_y_q;
  logic signed [   INTERP_W-1:0] s1_x_q;
  logic signed [   INTERP_W-1:0] s1_y_q;
  logic signed [   INTERP_W-1:0] xi_q;
  logic signed [   INTERP_W-1:0] yi_q;
  logic        [   INTERP_W-1:0] xi_mag_q;
  logic        [   INTERP_W-1:0] yi_mag_q;

  // Energies
  logic        [      EXP_W-1:0] tx_exp_q;
  logic        [      EXP_W-1:0] obs_exp_q;
  logic        [    UMANT_W-1:0] tx_mant_q;
  logic        [    UMANT_W-1:0] obs_mant_q;
  logic                          no_energy_q;

  // Gain, reciprocal and metric
  logic signed [     GAIN_W-1:0] gain_i_q;
  logic signed [     GAIN_W-1:0] gain_q_q;
  logic signed [     GAIN_W-1:0] recip_i_q;
  logic signed [     GAIN_W-1:0] recip_q_q;
  logic        [      POW_W-1:0] square_q;
  logic        [      EXP_W-1:0] square_exp_q;
  logic        [      EXP_W-1:0] interp_exp_q;
  logic        [      EXP_W-1:0] product_exp_q;
  logic        [   METRIC_W-1:0] metric_q;

  // Write-back
  logic signed [DELAY_SUM_W-1:0] composed_q;
  logic signed [ GAIN_SUM_W-1:0] wb_re_q;
  logic signed [ GAIN_SUM_W-1:0] wb_im_q;
  logic signed [ GAIN_SUM_W-1:0] wb_re_round_q;
  logic signed [ GAIN_SUM_W-1:0] wb_im_round_q;
  logic signed [     GAIN_W-1:0] wb_gain_i_q;
  logic signed [     GAIN_W-1:0] wb_gain_q_q;

  logic signed [      SUM_W-1:0] selected;
  logic        [      SUM_W-1:0] selected_mag;
  logic signed [     MANT_W-1:0] selected_shift;

  always_comb begin
    case (index_q)
      3'd0:    selected = minus_re;
      3'd1:    selected = minus_im;
      3'd2:    selected = zero_re;
      3'd3:    selected = zero_im;
      3'd4:    selected = plus_re;
      default: selected = plus_im;
    endcase
    selected_mag   = SUM_W'(magnitude(WIDE_W'(selected)));
    selected_shift = MANT_W'(selected >>> exp_q);
  end

  function automatic logic signed [GAIN_W-1:0] saturate_gain(
      input logic signed [GAIN_SUM_W-1:0] value);
    logic signed [GAIN_SUM_W-1:0] shifted;
    shifted = value >>> 16;
    if (shifted > GAIN_SUM_W'(GAIN_MAX)) return GAIN_MAX;
    if (shifted < GAIN_SUM_W'(GAIN_MIN)) return GAIN_MIN;
    return GAIN_W'(shifted);
  endfunction

  assign div_start = (state_q == S_PAR_START) || (state_q == S_GAIN_START) ||
                     (state_q == S_RECIP_START) || (state_q == S_METRIC_START);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int m = 0; m < 2; m++) prod_q[m] <= '0;
    end else begin
      for (int m = 0; m < 2; m++) prod_q[m] <= mul_a_q[m] * mul_b_q[m];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q    <= S_IDLE;
      index_q    <= '0;
      done       <= 1'b0;
      result     <= '0;
      write_back <= '0;
      for (int m = 0; m < 2; m++) begin
        mul_a_q[m] <= '0;
        mul_b_q[m] <= '0;
      end
      div_num_q   <= '0;
      div_shift_q <= '0;
      div_den_q   <= '0;
      mag_q       <= '0;
      or_q        <= '0;
      exp_q       <= '0;
      for (int j = 0; j < 3; j++) begin
        x_q[j]   <= '0;
        y_q[j]   <= '0;
        pow_q[j] <= '0;
      end
      num_q         <= '0;
      den_q         <= '0;
      num_mag_q     <= '0;
      den_exp_q     <= '0;
      clamp_q       <= 1'b0;
      step_q        <= '0;
      d1_x_q        <= '0;
      d1_y_q        <= '0;
      d2_x_q        <= '0;
      d2_y_q        <= '0;
      step_sq_q     <= '0;
      p1_x_q        <= '0;
      p1_y_q        <= '0;
      p2_x_q        <= '0;
      p2_y_q        <= '0;
      s1_x_q        <= '0;
      s1_y_q        <= '0;
      xi_q          <= '0;
      yi_q          <= '0;
      xi_mag_q      <= '0;
      yi_mag_q      <= '0;
      tx_exp_q      <= '0;
      obs_exp_q     <= '0;
      tx_mant_q     <= '0;
      obs_mant_q    <= '0;
      no_energy_q   <= 1'b0;
      gain_i_q      <= '0;
      gain_q_q      <= '0;
      recip_i_q     <= '0;
      recip_q_q     <= '0;
      square_q      <= '0;
      square_exp_q  <= '0;
      interp_exp_q  <= '0;
      product_exp_q <= '0;
      metric_q      <= '0;
      composed_q    <= '0;
      wb_re_q       <= '0;
      wb_im_q       <= '0;
      wb_re_round_q <= '0;
      wb_im_round_q <= '0;
      wb_gain_i_q   <= '0;
      wb_gain_q_q   <= '0;
    end else begin
      done <= 1'b0;
      unique case (state_q)
        S_IDLE: begin
          if (start) begin
            write_back.valid <= 1'b0;
            index_q <= '0;
            mag_q   <= '0;
            or_q    <= '0;
            state_q <= S_MAG;
          end
        end

        // Common scale of the three correlations
        S_MAG: begin
          mag_q   <= selected_mag;
          or_q    <= or_q | mag_q;
          index_q <= index_q + 1'b1;
          if (index_q == 3'd5) state_q <= S_MAG_OR;
        end
        S_MAG_OR: begin
          or_q    <= or_q | mag_q;
          state_q <= S_EXP;
        end
        S_EXP: begin
          exp_q   <= norm_shift(WIDE_W'(or_q));
          index_q <= '0;
          state_q <= S_MANT;
        end
        S_MANT: begin
          if (index_q[0]) y_q[index_q[2:1]] <= selected_shift;
          else x_q[index_q[2:1]] <= selected_shift;
          index_q <= index_q + 1'b1;
          if (index_q == 3'd5) begin
            index_q <= '0;
            state_q <= S_POW_SET;
          end
        end

        // Squared magnitudes
        S_POW_SET: begin
          mul_a_q[0] <= x_q[index_q[1:0]];
          mul_b_q[0] <= x_q[index_q[1:0]];
          mul_a_q[1] <= y_q[index_q[1:0]];
          mul_b_q[1] <= y_q[index_q[1:0]];
          state_q    <= S_POW_MUL;
        end
        S_POW_MUL: state_q <= S_POW_ADD;
        S_POW_ADD: begin
          pow_q[index_q[1:0]] <= POW_W'(prod_q[0]) + POW_W'(prod_q[1]);
          index_q <= index_q + 1'b1;
          state_q <= (index_q == 3'd2) ? S_PAR_DIFF : S_POW_SET;
        end

        // Parabola vertex
        S_PAR_DIFF: begin
          num_q   <= PARA_W'(pow_q[2]) - PARA_W'(pow_q[0]);
          den_q   <= (PARA_W'(pow_q[1]) << 1) - PARA_W'(pow_q[0]);
          state_q <= S_PAR_DEN;
        end
        S_PAR_DEN: begin
          den_q   <= den_q - PARA_W'(pow_q[2]);
          state_q <= S_PAR_MAG;
        end
        S_PAR_MAG: begin
          num_mag_q <= PARA_W'(magnitude(WIDE_W'(num_q)));
          den_exp_q <= norm_shift(WIDE_W'(den_q[PARA_W-1] ? '0 : den_q));
          clamp_q   <= (den_q <= 0);
          state_q   <= S_PAR_CASE;
        end
        S_PAR_CASE: begin
          if (num_mag_q >= PARA_W'(den_q)) clamp_q <= 1'b1;
          state_q <= S_PAR_LOAD;
        end
        S_PAR_LOAD: begin
          if (clamp_q) begin
            step_q  <= (num_q == 0) ? '0 : (num_q < 0) ? -STEP_W'(32) : STEP_W'(32);
            state_q <= S_INT_DIFF;
          end else begin
            div_num_q   <= POW_W'({num_mag_q >> den_exp_q, 6'd0}) + POW_W'(den_q >>> den_exp_q);
            div_shift_q <= '0;
            div_den_q   <= MANT_W'(den_q >>> den_exp_q) << 1;
            state_q     <= S_PAR_START;
          end
        end
        S_PAR_START: state_q <= S_PAR_WAIT;
        S_PAR_WAIT: begin
          if (div_done) begin
            step_q  <= (num_q < 0) ? -STEP_W'(div_quotient[5:0]) : STEP_W'(div_quotient[5:0]);
            state_q <= S_INT_DIFF;
          end
        end

        // Correlation at the fractional lag
        S_INT_DIFF: begin
          d1_x_q <= (MANT_W + 2)'(x_q[2]) - (MANT_W + 2)'(x_q[0]);
          d1_y_q <= (MANT_W + 2)'(y_q[2]) - (MANT_W + 2)'(y_q[0]);
          d2_x_q <= (MANT_W + 3)'(x_q[2]) + (MANT_W + 3)'(x_q[0]) - ((MANT_W + 3)'(x_q[1]) <<< 1);
          d2_y_q <= (MANT_W + 3)'(y_q[2]) + (MANT_W + 3)'(y_q[0]) - ((MANT_W + 3)'(y_q[1]) <<< 1);
          step_sq_q <= 11'(step_q * step_q);
          state_q <= S_INT_MUL;
        end
        S_INT_MUL: begin
          p1_x_q  <= INTERP_W'(d1_x_q * step_q);
          p1_y_q  <= INTERP_W'(d1_y_q * step_q);
          p2_x_q  <= INTERP_W'(d2_x_q * signed'({1'b0, step_sq_q}));
          p2_y_q  <= INTERP_W'(d2_y_q * signed'({1'b0, step_sq_q}));
          state_q <= S_INT_SUM;
        end
        S_INT_SUM: begin
          s1_x_q  <= (INTERP_W'(x_q[1]) <<< 13) + (p1_x_q <<< 6);
          s1_y_q  <= (INTERP_W'(y_q[1]) <<< 13) + (p1_y_q <<< 6);
          state_q <= S_INT_END;
        end
        S_INT_END: begin
          xi_q    <= s1_x_q + p2_x_q;
          yi_q    <= s1_y_q + p2_y_q;
          state_q <= S_ENERGY_EXP;
        end

        // Energy mantissas
        S_ENERGY_EXP: begin
          tx_exp_q    <= norm_shift(WIDE_W'(unsigned'(energy_tx)));
          obs_exp_q   <= norm_shift(WIDE_W'(unsigned'(energy_obs)));
          no_energy_q <= (energy_tx == '0) || (energy_obs == '0);
          xi_mag_q    <= INTERP_W'(magnitude(WIDE_W'(xi_q)));
          yi_mag_q    <= INTERP_W'(magnitude(WIDE_W'(yi_q)));
          state_q     <= S_ENERGY_MANT;
        end
        S_ENERGY_MANT: begin
          tx_mant_q  <= UMANT_W'(energy_tx >> tx_exp_q);
          obs_mant_q <= UMANT_W'(energy_obs >> obs_exp_q);
          gain_i_q   <= '0;
          gain_q_q   <= '0;
          index_q    <= '0;
          state_q    <= no_energy_q ? S_RECIP_SET : S_GAIN_LOAD;
        end

        // Gain, one component per division
        S_GAIN_LOAD: begin
          div_num_q   <= POW_W'(index_q[0] ? yi_mag_q : xi_mag_q);
          div_shift_q <= SHIFT_W'(exp_q) + SHIFT_W'(4) - SHIFT_W'(tx_exp_q);
          div_den_q   <= MANT_W'(tx_mant_q);
          state_q     <= S_GAIN_START;
        end
        S_GAIN_START: state_q <= S_GAIN_WAIT;
        S_GAIN_WAIT: begin
          if (div_done) begin
            if (index_q[0]) begin
              gain_q_q <= rounded(div_quotient, yi_q < 0);
              state_q  <= S_RECIP_SET;
            end else begin
              gain_i_q <= rounded(div_quotient, xi_q < 0);
              index_q  <= 3'd1;
              state_q  <= S_GAIN_LOAD;
            end
          end
        end

        // Reciprocal of the gain
        S_RECIP_SET: begin
          mul_a_q[0] <= gain_i_q;
          mul_b_q[0] <= gain_i_q;
          mul_a_q[1] <= gain_q_q;
          mul_b_q[1] <= gain_q_q;
          recip_i_q  <= '0;
          recip_q_q  <= '0;
          index_q    <= '0;
          state_q    <= S_RECIP_MUL;
        end
        S_RECIP_MUL:   state_q <= S_RECIP_ADD;
        S_RECIP_ADD: begin
          square_q <= POW_W'(prod_q[0]) + POW_W'(prod_q[1]);
          state_q  <= S_RECIP_EXP;
        end
        S_RECIP_EXP: begin
          square_exp_q <= norm_shift(WIDE_W'(square_q));
          state_q      <= (square_q == '0) ? S_METRIC_EXP : S_RECIP_LOAD;
        end
        S_RECIP_LOAD: begin
          div_num_q   <= POW_W'(magnitude(WIDE_W'(index_q[0] ? gain_q_q : gain_i_q)));
          div_shift_q <= SHIFT_W'(33) - SHIFT_W'(square_exp_q);
          div_den_q   <= MANT_W'(square_q >> square_exp_q);
          state_q     <= S_RECIP_START;
        end
        S_RECIP_START: state_q <= S_RECIP_WAIT;
        S_RECIP_WAIT: begin
          if (div_done) begin
            if (index_q[0]) begin
              recip_q_q <= rounded(div_quotient, gain_q_q > 0);
              state_q   <= S_METRIC_EXP;
            end else begin
              recip_i_q <= rounded(div_quotient, gain_i_q < 0);
              index_q   <= 3'd1;
              state_q   <= S_RECIP_LOAD;
            end
          end
        end

        // Metric
        S_METRIC_EXP: begin
          interp_exp_q <= norm_shift(WIDE_W'(xi_mag_q | yi_mag_q));
          metric_q     <= '0;
          state_q      <= S_METRIC_MANT;
        end
        S_METRIC_MANT: begin
          mul_a_q[0] <= MANT_W'(xi_mag_q >> interp_exp_q);
          mul_b_q[0] <= MANT_W'(xi_mag_q >> interp_exp_q);
          mul_a_q[1] <= MANT_W'(yi_mag_q >> interp_exp_q);
          mul_b_q[1] <= MANT_W'(yi_mag_q >> interp_exp_q);
          state_q    <= S_METRIC_SET;
        end
        S_METRIC_SET: begin
          mul_a_q[0] <= MANT_W'(tx_mant_q);
          mul_b_q[0] <= MANT_W'(obs_mant_q);
          state_q    <= S_METRIC_MUL;
        end
        S_METRIC_MUL: begin
          square_q <= POW_W'(prod_q[0]) + POW_W'(prod_q[1]);
          state_q  <= S_METRIC_ADD;
        end
        S_METRIC_ADD: begin
          product_exp_q <= norm_shift(WIDE_W'(prod_q[0]));
          state_q       <= S_METRIC_NORM;
        end
        S_METRIC_NORM: begin
          div_num_q <= square_q;
          div_shift_q <= (SHIFT_W'(interp_exp_q) <<< 1) + (SHIFT_W'(exp_q) <<< 1) - SHIFT_W'(10) -
                         SHIFT_W'(tx_exp_q) - SHIFT_W'(obs_exp_q) - SHIFT_W'(product_exp_q);
          div_den_q <= MANT_W'(prod_q[0] >> product_exp_q);
          state_q <= no_energy_q ? S_WB_SET : S_METRIC_START;
        end
        S_METRIC_START: state_q <= S_METRIC_WAIT;
        S_METRIC_WAIT: begin
          if (div_done) begin
            metric_q <= (div_quotient > QUO_W'(2 ** METRIC_W - 1)) ? '1 : METRIC_W'(div_quotient);
            state_q  <= S_WB_SET;
          end
        end

        // Composition with the capture settings
        S_WB_SET: begin
          composed_q <= DELAY_SUM_W'({cap_delay, cap_fraction}) +
                        (DELAY_SUM_W'(peak) <<< FDELAY_W) + DELAY_SUM_W'(step_q);
          mul_a_q[0] <= cap_gain.i;
          mul_b_q[0] <= recip_i_q;
          mul_a_q[1] <= cap_gain.q;
          mul_b_q[1] <= recip_q_q;
          state_q <= S_WB_MUL;
        end
        S_WB_MUL: begin
          mul_a_q[0] <= cap_gain.i;
          mul_b_q[0] <= recip_q_q;
          mul_a_q[1] <= cap_gain.q;
          mul_b_q[1] <= recip_i_q;
          state_q    <= S_WB_RE;
        end
        S_WB_RE: begin
          wb_re_q <= GAIN_SUM_W'(prod_q[0]) - GAIN_SUM_W'(prod_q[1]);
          state_q <= S_WB_MUL2;
        end
        S_WB_MUL2: begin
          wb_im_q       <= GAIN_SUM_W'(prod_q[0]) + GAIN_SUM_W'(prod_q[1]);
          wb_re_round_q <= wb_re_q + GAIN_SUM_W'(2 ** 15);
          state_q       <= S_WB_IM;
        end
        S_WB_IM: begin
          wb_im_round_q <= wb_im_q + GAIN_SUM_W'(2 ** 15);
          state_q       <= S_WB_ROUND;
        end
        S_WB_ROUND: begin
          wb_gain_i_q <= saturate_gain(wb_re_round_q);
          wb_gain_q_q <= saturate_gain(wb_im_round_q);
          state_q     <= S_WB_SAT;
        end
        S_WB_SAT: state_q <= S_FINISH;

        // Not-found rules and outputs
        S_FINISH: begin
          logic not_found;
          logic out_of_range;
          out_of_range = composed_q < 0 || composed_q > DELAY_SUM_W'(2 ** (IDELAY_W + FDELAY_W) - 1);
          not_found = no_energy_q || (gain_i_q == '0 && gain_q_q == '0) || metric_q < metric_floor;
          if (!not_found && write_back_on && out_of_range) not_found = 1'b1;

          result.lag        <= (step_q < 0) ? peak - 1'b1 : peak;
          result.frac       <= FDELAY_W'(step_q);
          result.gain.i     <= gain_i_q;
          result.gain.q     <= gain_q_q;
          result.metric     <= metric_q;
          result.not_found  <= not_found;

          write_back.valid  <= !not_found && write_back_on;
          write_back.idelay <= composed_q[FDELAY_W+:IDELAY_W];
          write_back.fdelay <= composed_q[FDELAY_W-1:0];
          write_back.gain.i <= wb_gain_i_q;
          write_back.gain.q <= wb_gain_q_q;

          done              <= 1'b1;
          state_q           <= S_IDLE;
        end

        default: state_q <= S_IDLE;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Divider
  // ---------------------------------------------------------------------------

  kcf_dpd_div #(
      .CFG    (CFG),
      .NUM_W  (POW_W),
      .DEN_W  (MANT_W),
      .QUO_W  (QUO_W),
      .SHIFT_W(SHIFT_W)
  ) u_div (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (div_start),
      .numerator  (div_num_q),
      .shift      (div_shift_q),
      .denominator(div_den_q),
      .quotient   (div_quotient),
      .busy       (div_busy),
      .done       (div_done)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // reset also disables the assertions
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> state_q == S_IDLE);

  a_wait_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
    (state_q == S_PAR_WAIT || state_q == S_GAIN_WAIT || state_q == S_RECIP_WAIT ||
     state_q == S_METRIC_WAIT) |-> div_busy || div_done);

  a_step_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    state_q == S_INT_DIFF |-> step_q >= -STEP_W'(32) && step_q <= STEP_W'(32));

  a_interp_range :
  assert property (@(posedge clk) disable iff (!rst_n) state_q == S_ENERGY_EXP |-> !$isunknown(
      xi_q
  ) && !$isunknown(
      yi_q
  ));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
