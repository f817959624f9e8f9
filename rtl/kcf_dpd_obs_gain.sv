// =============================================================================
// kcf_dpd_obs_gain.sv
// Complex gain of the observation stream
// =============================================================================

module kcf_dpd_obs_gain #(
    parameter kcf_dpd_pkg::kcf_dpd_cfg_t CFG = kcf_dpd_pkg::KCF_DPD_CFG
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       en,
    input  kcf_dpd_pkg::kcf_dpd_gain_t                 gain,
    input  kcf_dpd_pkg::kcf_dpd_iq_t   [CFG.lanes-1:0] in_beat,
    output kcf_dpd_pkg::kcf_dpd_iq_t   [CFG.lanes-1:0] out_beat
);

  import kcf_dpd_pkg::*;

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------

  localparam int LANES = CFG.lanes;
  localparam int unsigned GAIN_SHIFT = 16;
  localparam int unsigned PRODUCT_W = SAMPLE_W + GAIN_W;
  localparam int unsigned SUM_W = PRODUCT_W + 1;
  localparam int unsigned WHOLE_W = SUM_W - GAIN_SHIFT;

  localparam logic signed [SUM_W-1:0] ROUND = SUM_W'(1) <<< (GAIN_SHIFT - 1);
  localparam logic signed [WHOLE_W-1:0] SAMPLE_MAX = WHOLE_W'((1 << (SAMPLE_W - 1)) - 1);
  localparam logic signed [WHOLE_W-1:0] SAMPLE_MIN = -WHOLE_W'(1 << (SAMPLE_W - 1));

  typedef kcf_dpd_iq_t [LANES-1:0] beat_t;

  typedef struct packed {
    logic signed [PRODUCT_W-1:0] qi;
    logic signed [PRODUCT_W-1:0] iq;
    logic signed [PRODUCT_W-1:0] qq;
    logic signed [PRODUCT_W-1:0] ii;
  } product_t;

  typedef struct packed {
    logic signed [SUM_W-1:0] q;
    logic signed [SUM_W-1:0] i;
  } sum_t;

  function automatic logic signed [SAMPLE_W-1:0] saturate(logic signed [SUM_W-1:0] value);
    logic signed [WHOLE_W-1:0] whole;
    whole = WHOLE_W'(value >>> GAIN_SHIFT);
    if (whole > SAMPLE_MAX) begin
      return SAMPLE_MAX[SAMPLE_W-1:0];
    end else if (whole < SAMPLE_MIN) begin
      return SAMPLE_MIN[SAMPLE_W-1:0];
    end
    return whole[SAMPLE_W-1:0];
  endfunction

  // ---------------------------------------------------------------------------
  // Input, products, sums, rounding and saturation
  // ---------------------------------------------------------------------------

  beat_t                in_q;
  product_t [LANES-1:0] product_q;
  sum_t     [LANES-1:0] sum_q;
  sum_t     [LANES-1:0] rounded_q;
  beat_t                out_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_q      <= '0;
      product_q <= '0;
      sum_q     <= '0;
      rounded_q <= '0;
      out_q     <= '0;
    end else if (en) begin
      in_q <= in_beat;

      for (int lane = 0; lane < LANES; lane++) begin
        product_q[lane].ii <= PRODUCT_W'(in_q[lane].i * gain.i);
        product_q[lane].qq <= PRODUCT_W'(in_q[lane].q * gain.q);
        product_q[lane].iq <= PRODUCT_W'(in_q[lane].i * gain.q);
        product_q[lane].qi <= PRODUCT_W'(in_q[lane].q * gain.i);

        sum_q[lane].i <= SUM_W'(product_q[lane].ii) - SUM_W'(product_q[lane].qq);
        sum_q[lane].q <= SUM_W'(product_q[lane].iq) + SUM_W'(product_q[lane].qi);

        rounded_q[lane].i <= sum_q[lane].i + ROUND;
        rounded_q[lane].q <= sum_q[lane].q + ROUND;

        out_q[lane].i <= saturate(rounded_q[lane].i);
        out_q[lane].q <= saturate(rounded_q[lane].q);
      end
    end
  end

  assign out_beat = out_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // reset also disables the assertions
  // The sum of two full-scale products reaches the sign bit and no further
  a_sum_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      sum_q[0].i <= (SUM_W'(1) <<< (SUM_W - 2)) && sum_q[0].i >= -(SUM_W'(1) <<< (SUM_W - 2)));

  a_output_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(out_q));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
