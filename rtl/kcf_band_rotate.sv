// =============================================================================
// kcf_band_rotate.sv
// Pipelined rotation of a band value by a twiddle
// =============================================================================

module kcf_band_rotate
  import kcf_band_fft_pkg::*;
(
    input  logic                                              clk,
    input  logic                                              en,
    input  logic signed [                        POINT_W-1:0] in_re,
    input  logic signed [                        POINT_W-1:0] in_im,
    input  logic signed [kcf_band_twiddle_pkg::TWIDDLE_W-1:0] coef_re,
    input  logic signed [kcf_band_twiddle_pkg::TWIDDLE_W-1:0] coef_im,
    output logic signed [                        POINT_W-1:0] out_re,
    output logic signed [                        POINT_W-1:0] out_im
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------

  localparam int unsigned COEF_W = kcf_band_twiddle_pkg::TWIDDLE_W;
  localparam int unsigned SUM_W = POINT_W + 1;
  localparam int unsigned PRODUCT_W = POINT_W + COEF_W;
  localparam int unsigned FRAC = 16;
  localparam int unsigned ROUND_W = PRODUCT_W - FRAC;

  // ---------------------------------------------------------------------------
  // Stage 1: operands
  // ---------------------------------------------------------------------------

  // Three products make the rotation: with v = a + jb and w = c + js,
  // re = c (a + b) - b (c + s) and im = c (a + b) + a (s - c). Because
  // |w| is 2^16, c + s and s - c stay within COEF_W bits.
  logic signed [POINT_W-1:0] value_re_q;
  logic signed [POINT_W-1:0] value_im_q;
  logic signed [  SUM_W-1:0] value_sum_q;
  logic signed [ COEF_W-1:0] coef_re_q;
  logic signed [ COEF_W-1:0] coef_sum_q;
  logic signed [ COEF_W-1:0] coef_dif_q;

  always_ff @(posedge clk) begin
    if (en) begin
      value_re_q  <= in_re;
      value_im_q  <= in_im;
      value_sum_q <= SUM_W'(in_re) + SUM_W'(in_im);
      coef_re_q   <= coef_re;
      coef_sum_q  <= coef_re + coef_im;
      coef_dif_q  <= coef_im - coef_re;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: products
  // ---------------------------------------------------------------------------

  logic signed [PRODUCT_W-1:0] common_q;
  logic signed [PRODUCT_W-1:0] re_term_q;
  logic signed [PRODUCT_W-1:0] im_term_q;

  always_ff @(posedge clk) begin
    if (en) begin
      common_q  <= coef_re_q * value_sum_q;
      re_term_q <= value_im_q * coef_sum_q;
      im_term_q <= value_re_q * coef_dif_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: sums
  // ---------------------------------------------------------------------------

  // Both sums are at most 2^17 (|c| + |s|) in magnitude and never wrap
  logic signed [PRODUCT_W-1:0] sum_re_q;
  logic signed [PRODUCT_W-1:0] sum_im_q;

  always_ff @(posedge clk) begin
    if (en) begin
      sum_re_q <= common_q - re_term_q;
      sum_im_q <= common_q + im_term_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: rounding and saturation
  // ---------------------------------------------------------------------------

  logic signed [ROUND_W-1:0] round_re;
  logic signed [ROUND_W-1:0] round_im;

  assign round_re = sum_re_q[PRODUCT_W-1:FRAC] + ROUND_W'(sum_re_q[FRAC-1]);
  assign round_im = sum_im_q[PRODUCT_W-1:FRAC] + ROUND_W'(sum_im_q[FRAC-1]);

  always_ff @(posedge clk) begin
    if (en) begin
      out_re <= saturate(WIDE_W'(round_re));
      out_im <= saturate(WIDE_W'(round_im));
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  localparam logic signed [SUM_W-1:0] COEF_LIMIT = SUM_W'(1 << FRAC);
  localparam logic signed [SUM_W-1:0] PAIR_LIMIT = SUM_W'((1 << (COEF_W - 1)) - 1);

  logic signed [SUM_W-1:0] coef_sum;
  logic signed [SUM_W-1:0] coef_dif;

  assign coef_sum = SUM_W'(coef_re) + SUM_W'(coef_im);
  assign coef_dif = SUM_W'(coef_im) - SUM_W'(coef_re);

  a_coef_range :
  assert property (@(posedge clk) en |-> SUM_W'(coef_re) >= -COEF_LIMIT && SUM_W'(coef_re) <= COEF_LIMIT
                   && SUM_W'(coef_im) >= -COEF_LIMIT && SUM_W'(coef_im) <= COEF_LIMIT);

  a_pair_range :
  assert property (@(posedge clk) en |-> coef_sum >= -PAIR_LIMIT && coef_sum <= PAIR_LIMIT
                   && coef_dif >= -PAIR_LIMIT && coef_dif <= PAIR_LIMIT);
`endif

endmodule
