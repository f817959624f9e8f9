// =============================================================================
// kcf_dpd_frac.sv
// Fractional delay filter of the capture transmit path
// =============================================================================

module kcf_dpd_frac #(
    parameter kcf_dpd_pkg::kcf_dpd_cfg_t CFG = kcf_dpd_pkg::KCF_DPD_CFG
) (
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    input  logic                                                 en,
    input  logic                     [kcf_dpd_pkg::FDELAY_W-1:0] fdelay,
    input  kcf_dpd_pkg::kcf_dpd_iq_t [            CFG.lanes-1:0] in_beat,
    output kcf_dpd_pkg::kcf_dpd_iq_t [            CFG.lanes-1:0] out_beat
);

  import kcf_dpd_pkg::*;
  import kcf_dpd_frac_coef_pkg::*;

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------

  localparam int LANES = CFG.lanes;
  localparam int TAPS = FRAC_TAP_COUNT;
  localparam int AHEAD = FRAC_LOOKAHEAD;
  localparam int BEHIND = TAPS - 1 - AHEAD;

  // Window beats ahead of and behind the output beat
  localparam int BEATS_AHEAD = (LANES - 1 + AHEAD) / LANES;
  localparam int BEATS_BEHIND = (BEHIND + LANES - 1) / LANES;
  localparam int WINDOW = BEATS_AHEAD + BEATS_BEHIND + 1;

  localparam int unsigned PRODUCT_W = SAMPLE_W + FRAC_COEF_W;
  localparam int unsigned SUM_W = PRODUCT_W + 3;
  localparam int unsigned WHOLE_W = SUM_W - FRAC_COEF_SHIFT;

  localparam logic signed [SUM_W-1:0] ROUND = SUM_W'(1) <<< (FRAC_COEF_SHIFT - 1);
  localparam logic signed [WHOLE_W-1:0] SAMPLE_MAX = WHOLE_W'((1 << (SAMPLE_W - 1)) - 1);
  localparam logic signed [WHOLE_W-1:0] SAMPLE_MIN = -WHOLE_W'(1 << (SAMPLE_W - 1));

  typedef kcf_dpd_iq_t [LANES-1:0] beat_t;

  typedef struct packed {
    logic signed [PRODUCT_W-1:0] q;
    logic signed [PRODUCT_W-1:0] i;
  } product_t;

  typedef struct packed {
    logic signed [SUM_W-1:0] q;
    logic signed [SUM_W-1:0] i;
  } sum_t;

  // Window slot of tap k of output lane l, slot 0 the newest sample
  function automatic int slot_of(int lane, int tap);
    return LANES * BEATS_AHEAD + LANES - 1 - lane - AHEAD + tap;
  endfunction

  function automatic logic signed [SAMPLE_W-1:0] saturate(logic signed [SUM_W-1:0] value);
    logic signed [WHOLE_W-1:0] whole;
    whole = WHOLE_W'(value >>> FRAC_COEF_SHIFT);
    if (whole > SAMPLE_MAX) begin
      return SAMPLE_MAX[SAMPLE_W-1:0];
    end else if (whole < SAMPLE_MIN) begin
      return SAMPLE_MIN[SAMPLE_W-1:0];
    end
    return whole[SAMPLE_W-1:0];
  endfunction

  // ---------------------------------------------------------------------------
  // Coefficients of the phase
  // ---------------------------------------------------------------------------

  // The phase is fixed from the arm command on, so the table read has a
  // whole cycle and is not held by the enable.
  logic signed [FRAC_COEF_W-1:0] coef_q[TAPS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < TAPS; k++) begin
        coef_q[k] <= FRAC_COEF[0][k];
      end
    end else begin
      for (int k = 0; k < TAPS; k++) begin
        coef_q[k] <= FRAC_COEF[fdelay][k];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sample window
  // ---------------------------------------------------------------------------

  beat_t       window_q[        WINDOW];
  kcf_dpd_iq_t sample  [LANES * WINDOW];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int j = 0; j < WINDOW; j++) begin
        window_q[j] <= '0;
      end
    end else if (en) begin
      window_q[0] <= in_beat;
      for (int j = 1; j < WINDOW; j++) begin
        window_q[j] <= window_q[j-1];
      end
    end
  end

  always_comb begin
    for (int j = 0; j < LANES * WINDOW; j++) begin
      sample[j] = window_q[j/LANES][LANES-1-(j%LANES)];
    end
  end

  // ---------------------------------------------------------------------------
  // Products
  // ---------------------------------------------------------------------------

  product_t [LANES-1:0][TAPS-1:0] product_q;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_product_lane
    for (genvar k = 0; k < TAPS; k++) begin : g_product_tap
      localparam int SLOT = slot_of(lane, k);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          product_q[lane][k] <= '0;
        end else if (en) begin
          product_q[lane][k].i <= PRODUCT_W'(sample[SLOT].i * coef_q[k]);
          product_q[lane][k].q <= PRODUCT_W'(sample[SLOT].q * coef_q[k]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Adder tree
  // ---------------------------------------------------------------------------

  sum_t  [LANES-1:0][3:0] pair_q;
  sum_t  [LANES-1:0][1:0] quad_q;
  sum_t  [LANES-1:0]      total_q;
  sum_t  [LANES-1:0]      rounded_q;
  beat_t                  out_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_q    <= '0;
      quad_q    <= '0;
      total_q   <= '0;
      rounded_q <= '0;
      out_q     <= '0;
    end else if (en) begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int j = 0; j < 4; j++) begin
          pair_q[lane][j].i <= SUM_W'(product_q[lane][2*j].i) + SUM_W'(product_q[lane][2*j+1].i);
          pair_q[lane][j].q <= SUM_W'(product_q[lane][2*j].q) + SUM_W'(product_q[lane][2*j+1].q);
        end

        for (int j = 0; j < 2; j++) begin
          quad_q[lane][j].i <= pair_q[lane][2*j].i + pair_q[lane][2*j+1].i;
          quad_q[lane][j].q <= pair_q[lane][2*j].q + pair_q[lane][2*j+1].q;
        end

        total_q[lane].i   <= quad_q[lane][0].i + quad_q[lane][1].i;
        total_q[lane].q   <= quad_q[lane][0].q + quad_q[lane][1].q;

        rounded_q[lane].i <= total_q[lane].i + ROUND;
        rounded_q[lane].q <= total_q[lane].q + ROUND;

        out_q[lane].i     <= saturate(rounded_q[lane].i);
        out_q[lane].q     <= saturate(rounded_q[lane].q);
      end
    end
  end

  assign out_beat = out_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // reset also disables the assertions
  if (TAPS != 8) begin : g_tap_check
    $error("kcf_dpd_frac: the adder tree is built for eight taps");
  end

  if (FRAC_PHASES != PHASES || TAPS < FRAC_TAPS) begin : g_table_check
    $error("kcf_dpd_frac: the coefficient table does not fit the package");
  end

  logic phase_zero;

  always_comb begin
    phase_zero = coef_q[AHEAD] == FRAC_COEF_W'(1 << FRAC_COEF_SHIFT);
    for (int k = 0; k < TAPS; k++) begin
      if (k != AHEAD && coef_q[k] != '0) begin
        phase_zero = 1'b0;
      end
    end
  end

  a_phase_zero_identity :
  assert property (@(posedge clk) disable iff (!rst_n) $past(fdelay) == '0 |-> phase_zero);

  a_output_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(out_q));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
