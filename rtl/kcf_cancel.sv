// =============================================================================
// kcf_cancel.sv
// Delay-matched main path and pulse subtraction
// =============================================================================

module kcf_cancel #(
    parameter kcf_pkg::kcf_cfg_t CFG     = kcf_pkg::KCF_CFG,
    parameter bit                IS_LAST = 1'b0
) (
    input  logic                                                        clk,
    input  logic                                                        rst_n,
    input  logic                                                        en,
    input  logic                   [CFG.lanes-1:0][kcf_pkg::LANE_W-1:0] in_iq,
    input  logic                                                        in_marker,
    input  logic                                                        in_win,
    input  logic signed            [CFG.lanes-1:0][kcf_pkg::PSUM_W-1:0] psum_i,
    input  logic signed            [CFG.lanes-1:0][kcf_pkg::PSUM_W-1:0] psum_q,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the residual test of the last iteration reads the enable and threshold
    input  kcf_pkg::kcf_winctx_t   [          1:0]                      ctx,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                   [CFG.lanes-1:0][kcf_pkg::LANE_W-1:0] out_iq,
    output logic                                                        out_marker,
    output logic                                                        out_win,
    output kcf_pkg::kcf_over_evt_t                                      over_evt
);

  import kcf_pkg::*;

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------

  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned DELAY = cancel_delay(CFG);
  localparam int unsigned PACK = (LANES == 1) ? 2 : 1;
  localparam int unsigned BEAT_W = LANES * LANE_W;
  localparam int unsigned SHIFT_W = PSUM_W - 1;  // (S + 2) >>> 2, one carry bit kept
  localparam int unsigned DIFF_W = SHIFT_W + 1;
  localparam int unsigned SQ_W = 2 * SAMPLE_W;
  localparam int unsigned MAG_W = SQ_W + 2;  // 4 (yI^2 + yQ^2)

  localparam logic signed [DIFF_W-1:0] SAMPLE_MAX = DIFF_W'((1 << (SAMPLE_W - 1)) - 1);
  localparam logic signed [DIFF_W-1:0] SAMPLE_MIN = -DIFF_W'(1 << (SAMPLE_W - 1));

  // ---------------------------------------------------------------------------
  // Delay line
  // ---------------------------------------------------------------------------

  logic [BEAT_W-1:0] delayed_iq;
  logic [ DELAY-1:0] marker_line_q;
  logic [ DELAY-1:0] win_line_q;

  kcf_delay #(
      .DELAY(DELAY),
      .WIDTH(BEAT_W),
      .PACK (PACK)
  ) u_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (en),
      .in_data (in_iq),
      .out_data(delayed_iq)
  );

  // The marker and parity bits ride in flops because the register file word
  // is already full of samples.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marker_line_q <= '0;
      win_line_q    <= '0;
    end else if (en) begin
      marker_line_q <= {marker_line_q[DELAY-2:0], in_marker};
      win_line_q    <= {win_line_q[DELAY-2:0], in_win};
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: pulse sum rounding
  // ---------------------------------------------------------------------------

  logic signed [LANES-1:0][1:0][    PSUM_W:0] rounded;
  logic signed [LANES-1:0][1:0][SAMPLE_W-1:0] s1_x_q;
  logic signed [LANES-1:0][1:0][ SHIFT_W-1:0] s1_sum_q;
  logic                                       s1_marker_q;
  logic                                       s1_win_q;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      rounded[lane][0] = (PSUM_W + 1)'($signed(psum_i[lane])) + (PSUM_W + 1)'(2);
      rounded[lane][1] = (PSUM_W + 1)'($signed(psum_q[lane])) + (PSUM_W + 1)'(2);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_x_q      <= '0;
      s1_sum_q    <= '0;
      s1_marker_q <= 1'b0;
      s1_win_q    <= 1'b0;
    end else if (en) begin
      for (int lane = 0; lane < LANES; lane++) begin
        s1_x_q[lane] <= delayed_iq[lane*LANE_W+:LANE_W];
        for (int part = 0; part < 2; part++) begin
          s1_sum_q[lane][part] <= SHIFT_W'($signed(rounded[lane][part]) >>> 2);
        end
      end
      s1_marker_q <= marker_line_q[DELAY-1];
      s1_win_q    <= win_line_q[DELAY-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: subtraction
  // ---------------------------------------------------------------------------

  logic signed [LANES-1:0][1:0][DIFF_W-1:0] s2_diff_q;
  logic                                     s2_marker_q;
  logic                                     s2_win_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_diff_q   <= '0;
      s2_marker_q <= 1'b0;
      s2_win_q    <= 1'b0;
    end else if (en) begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int part = 0; part < 2; part++) begin
          s2_diff_q[lane][part] <= DIFF_W'($signed(s1_x_q[lane][part])) -
              DIFF_W'($signed(s1_sum_q[lane][part]));
        end
      end
      s2_marker_q <= s1_marker_q;
      s2_win_q    <= s1_win_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: saturation
  // ---------------------------------------------------------------------------

  logic signed [LANES-1:0][1:0][SAMPLE_W-1:0] s3_y_q;
  logic                                       s3_marker_q;
  logic                                       s3_win_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_y_q      <= '0;
      s3_marker_q <= 1'b0;
      s3_win_q    <= 1'b0;
    end else if (en) begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int part = 0; part < 2; part++) begin
          if ($signed(s2_diff_q[lane][part]) > SAMPLE_MAX) begin
            s3_y_q[lane][part] <= SAMPLE_W'(SAMPLE_MAX);
          end else if ($signed(s2_diff_q[lane][part]) < SAMPLE_MIN) begin
            s3_y_q[lane][part] <= SAMPLE_W'(SAMPLE_MIN);
          end else begin
            s3_y_q[lane][part] <= SAMPLE_W'(s2_diff_q[lane][part]);
          end
        end
      end
      s3_marker_q <= s2_marker_q;
      s3_win_q    <= s2_win_q;
    end
  end

  assign out_iq     = s3_y_q;
  assign out_marker = s3_marker_q;
  assign out_win    = s3_win_q;

  // ---------------------------------------------------------------------------
  // Residual overs
  // ---------------------------------------------------------------------------

  // The residual test runs behind the output register, so over_evt trails
  // out_iq by four enables and carries the parity of its own beat.

  if (IS_LAST) begin : g_overs
    logic          [LANES-1:0][     1:0][SQ_W-1:0] s4_sq_q;
    logic          [ SQ_W-1:0]                     s4_thr_sq_q;
    logic                                          s4_check_q;
    logic                                          s4_win_q;
    logic          [LANES-1:0][SQ_W-1:0]           s5_mag_q;
    logic          [ SQ_W-1:0]                     s5_thr_sq_q;
    logic                                          s5_check_q;
    logic                                          s5_win_q;
    logic          [LANES-1:0]                     s6_over_q;
    logic                                          s6_win_q;
    kcf_over_evt_t                                 evt_q;

    // Squares
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        s4_sq_q     <= '0;
        s4_thr_sq_q <= '0;
        s4_check_q  <= 1'b0;
        s4_win_q    <= 1'b0;
      end else if (en) begin
        for (int lane = 0; lane < LANES; lane++) begin
          for (int part = 0; part < 2; part++) begin
            s4_sq_q[lane][part] <= SQ_W'($signed(s3_y_q[lane][part])) *
                SQ_W'($signed(s3_y_q[lane][part]));
          end
        end
        s4_thr_sq_q <= SQ_W'(ctx[s3_win_q].threshold) * SQ_W'(ctx[s3_win_q].threshold);
        s4_check_q  <= ctx[s3_win_q].enable;
        s4_win_q    <= s3_win_q;
      end
    end

    // Sum of squares
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        s5_mag_q    <= '0;
        s5_thr_sq_q <= '0;
        s5_check_q  <= 1'b0;
        s5_win_q    <= 1'b0;
      end else if (en) begin
        for (int lane = 0; lane < LANES; lane++) begin
          s5_mag_q[lane] <= s4_sq_q[lane][0] + s4_sq_q[lane][1];
        end
        s5_thr_sq_q <= s4_thr_sq_q;
        s5_check_q  <= s4_check_q;
        s5_win_q    <= s4_win_q;
      end
    end

    // Threshold compare
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        s6_over_q <= '0;
        s6_win_q  <= 1'b0;
      end else if (en) begin
        for (int lane = 0; lane < LANES; lane++) begin
          s6_over_q[lane] <= s5_check_q && ({s5_mag_q[lane], 2'b00} > MAG_W'(s5_thr_sq_q));
        end
        s6_win_q <= s5_win_q;
      end
    end

    // Count per beat
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        evt_q <= '0;
      end else if (en) begin
        evt_q.win   <= s6_win_q;
        evt_q.overs <= 2'($countones(s6_over_q));
      end
    end

    assign over_evt = evt_q;
  end else begin : g_no_overs
    assign over_evt = '0;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_parity_needs_marker :
  assert property (@(posedge clk) disable iff (!rst_n)
    en && (s2_win_q != s3_win_q) |-> s2_marker_q);

  a_overs_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(over_evt.overs) <= LANES);
`endif

endmodule
