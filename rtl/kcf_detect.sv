// =============================================================================
// kcf_detect.sv
// Peak detection on the interpolated envelope
// =============================================================================

module kcf_detect #(
    parameter kcf_pkg::kcf_cfg_t CFG    = kcf_pkg::KCF_CFG,
    parameter type               peak_t = kcf_pkg::kcf_peak_t
) (
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    input  logic                                                      en,
    input  logic                 [CFG.lanes-1:0][kcf_pkg::LANE_W-1:0] in_iq,
    input  logic                                                      in_win,
    input  kcf_pkg::kcf_winctx_t [          1:0]                      ctx,
    output peak_t                [CFG.lanes-1:0]                      peak,
    output logic                                                      peak_win
);

  import kcf_pkg::*;

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------

  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned POSITIONS = 2 * CFG.lanes;
  localparam int unsigned LOOKAHEAD = GUARD_MAX / POSITIONS;
  localparam int unsigned LATENCY = detect_lat(CFG);

  // Extra beats before the guard test, so that the last quad and the last
  // block of a 64-position window have passed their levels of the tree
  function automatic int unsigned eval_delay();
    for (int unsigned delay = 0; delay < 8; delay++) begin
      if (GUARD_MAX - 4 <= POSITIONS * (LOOKAHEAD + delay - 2) &&
          GUARD_MAX - 16 <= POSITIONS * (LOOKAHEAD + delay - 4)) begin
        return delay;
      end
    end
    return 8;
  endfunction

  // The square takes one stage, the guard test its look-ahead, EVAL_DELAY and
  // two stages, and the output one. The interpolator gets the rest and pads
  // its input.
  localparam int unsigned EVAL_DELAY = eval_delay();
  localparam int unsigned GUARD_LAT = LOOKAHEAD + EVAL_DELAY + 2;
  localparam int unsigned HB_LAT = LATENCY - GUARD_LAT - 2;
  localparam int unsigned NEAR_LAT = HB_LAT + 3;
  localparam int unsigned LOCAL_STAGES = 3;
  localparam int unsigned LOCAL_DEPTH = GUARD_LAT - LOCAL_STAGES - 2;
  localparam int unsigned DET_DEPTH = GUARD_LAT + 3;
  localparam int unsigned WIN_DEPTH = LATENCY - 1;
  localparam int unsigned FILL_W = $clog2(LATENCY);
  localparam int unsigned SQ_W = 2 * DET_W - 1;
  localparam int unsigned THR_SQ_W = 2 * THR_W;
  localparam int unsigned POWER_SHIFT = 14;
  localparam int unsigned SLOPE_W = THR_W + 1;
  localparam int unsigned CURVE_W = THR_W + 1;
  localparam int unsigned PARA_W = CURVE_W + THR_W + 3;

  typedef logic [POSITIONS-1:0][EDET_W-1:0] power_beat_t;
  typedef kcf_det_iq_t [POSITIONS-1:0] det_beat_t;

  typedef struct packed {
    logic [SQ_W-1:0] i;
    logic [SQ_W-1:0] q;
  } square_t;

  // ---------------------------------------------------------------------------
  // Window controls per parity
  // ---------------------------------------------------------------------------

  // Each parity keeps its threshold square and clamped guard. ctx[p] holds
  // still while beats of its window are inside, so the registers settle on
  // the enable that brings the window's first beat.
  logic [1:0][  THR_W-1:0] t2_q;
  logic [1:0][GUARD_W-1:0] guard_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t2_q    <= '0;
      guard_q <= {2{GUARD_W'(GUARD_MIN)}};
    end else if (en) begin
      for (int p = 0; p < 2; p++) begin
        t2_q[p] <= THR_W'((THR_SQ_W'(ctx[p].threshold) * THR_SQ_W'(ctx[p].threshold)) >> THR_W);
        if (ctx[p].guard < GUARD_W'(GUARD_MIN)) begin
          guard_q[p] <= GUARD_W'(GUARD_MIN);
        end else if (ctx[p].guard > GUARD_W'(GUARD_MAX)) begin
          guard_q[p] <= GUARD_W'(GUARD_MAX);
        end else begin
          guard_q[p] <= ctx[p].guard;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Window parity line
  // ---------------------------------------------------------------------------

  // Entry j holds the parity of the beat that entered j + 1 enables ago
  logic [WIN_DEPTH-1:0] win_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_q <= '0;
    end else if (en) begin
      win_q <= {win_q[WIN_DEPTH-2:0], in_win};
    end
  end

  // ---------------------------------------------------------------------------
  // Interpolation
  // ---------------------------------------------------------------------------

  det_beat_t det;

  kcf_halfband #(
      .CFG    (CFG),
      .LATENCY(HB_LAT)
  ) u_halfband (
      .clk    (clk),
      .rst_n  (rst_n),
      .en     (en),
      .in_iq  (in_iq),
      .out_det(det)
  );

  // ---------------------------------------------------------------------------
  // Power
  // ---------------------------------------------------------------------------

  square_t     [POSITIONS-1:0] square_q;
  power_beat_t                 power;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      square_q <= '0;
    end else if (en) begin
      for (int q = 0; q < POSITIONS; q++) begin
        square_q[q].i <= SQ_W'(det[q].i * det[q].i);
        square_q[q].q <= SQ_W'(det[q].q * det[q].q);
      end
    end
  end

  always_comb begin
    for (int q = 0; q < POSITIONS; q++) begin
      power[q] = EDET_W'(((SQ_W + 1)'(square_q[q].i) + (SQ_W + 1)'(square_q[q].q)) >> POWER_SHIFT);
    end
  end

  // ---------------------------------------------------------------------------
  // Guard test
  // ---------------------------------------------------------------------------

  logic [POSITIONS+1:0][EDET_W-1:0] near_e;
  logic [POSITIONS-1:0]             near_dominant;
  logic [POSITIONS-1:0]             dominant;

  kcf_detect_guard #(
      .CFG       (CFG),
      .EVAL_DELAY(EVAL_DELAY)
  ) u_guard (
      .clk          (clk),
      .rst_n        (rst_n),
      .en           (en),
      .e_in         (power),
      .guard        (guard_q[win_q[HB_LAT+GUARD_LAT-1]]),
      .near_e       (near_e),
      .near_dominant(near_dominant),
      .dominant     (dominant)
  );

  // ---------------------------------------------------------------------------
  // Threshold and rise tests
  // ---------------------------------------------------------------------------

  // The parabola operands are cut to 16 or 17 bits. That is exact whenever
  // the test decides, because e[m] <= T2 and the rise and guard tests bound
  // both neighbours below e[m]; in every other case the result is unused.
  logic [    THR_W-1:0]                near_t2;
  logic [POSITIONS-1:0]                above_q;
  logic [POSITIONS-1:0]                rise_q;
  logic [POSITIONS-1:0][  SLOPE_W-1:0] slope_q;
  logic [POSITIONS-1:0][  CURVE_W-1:0] curve_q;
  logic [POSITIONS-1:0][    THR_W-1:0] gap_q;
  logic [POSITIONS-1:0]                above_2_q;
  logic [POSITIONS-1:0]                rise_2_q;
  logic [POSITIONS-1:0][2*SLOPE_W-1:0] slope_sq_q;
  logic [POSITIONS-1:0][   PARA_W-4:0] curve_gap_q;
  logic [POSITIONS-1:0]                local_q;

  assign near_t2 = t2_q[win_q[NEAR_LAT-1]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      above_q     <= '0;
      rise_q      <= '0;
      slope_q     <= '0;
      curve_q     <= '0;
      gap_q       <= '0;
      above_2_q   <= '0;
      rise_2_q    <= '0;
      slope_sq_q  <= '0;
      curve_gap_q <= '0;
      local_q     <= '0;
    end else if (en) begin
      for (int q = 0; q < POSITIONS; q++) begin
        above_q[q] <= near_e[q+1] > EDET_W'(near_t2);
        rise_q[q] <= near_e[q+1] > near_e[q];
        slope_q[q] <= SLOPE_W'(near_e[q+2]) - SLOPE_W'(near_e[q]);
        curve_q[q] <= (CURVE_W'(near_e[q+1]) << 1) - CURVE_W'(near_e[q]) - CURVE_W'(near_e[q+2]);
        gap_q[q] <= near_t2 - THR_W'(near_e[q+1]);

        above_2_q[q] <= above_q[q];
        rise_2_q[q] <= rise_q[q];
        slope_sq_q[q] <= (2 * SLOPE_W)'($signed(slope_q[q]) * $signed(slope_q[q]));
        curve_gap_q[q] <= (PARA_W - 3)'(curve_q[q]) * (PARA_W - 3)'(gap_q[q]);

        local_q[q] <= rise_2_q[q] &&
          (above_2_q[q] || PARA_W'({curve_gap_q[q], 2'b00}) < PARA_W'(slope_sq_q[q]));
      end
    end
  end

  logic [LOCAL_DEPTH-1:0][POSITIONS-1:0] local_line_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      local_line_q <= '0;
    end else if (en) begin
      local_line_q[0] <= local_q;
      for (int j = 1; j < int'(LOCAL_DEPTH); j++) begin
        local_line_q[j] <= local_line_q[j-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Detection sample line
  // ---------------------------------------------------------------------------

  // Entry j holds the beat that left the interpolator j enables ago
  det_beat_t det_line[DET_DEPTH];

  assign det_line[0] = det;

  for (genvar j = 1; j < DET_DEPTH; j++) begin : g_det_line
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        det_line[j] <= '0;
      end else if (en) begin
        det_line[j] <= det_line[j-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Qualification and packing
  // ---------------------------------------------------------------------------

  // Samples before the first beat after reset are zero, but the outputs of
  // those beats are not peaks, so nothing is reported until the first beat
  // reaches the output.
  logic        [   FILL_W-1:0] fill_q;
  logic                        live;
  logic        [POSITIONS-1:0] qualified;
  logic        [POSITIONS-1:0] guarded;
  kcf_det_iq_t [POSITIONS+1:0] window;
  kcf_peak_t   [    LANES-1:0] packed_peaks;
  logic                        out_win;
  int                          slot;

  assign live    = fill_q == FILL_W'(LATENCY - 1);
  assign out_win = win_q[LATENCY-2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q <= '0;
    end else if (en && !live) begin
      fill_q <= fill_q + FILL_W'(1);
    end
  end

  // A peak that passes the near test but not the whole guard is kept and
  // flagged, so that allocation can still place a pulse on it.
  always_comb begin
    qualified = near_dominant & local_line_q[LOCAL_DEPTH-1];
    guarded   = ~dominant;

    window[0] = det_line[GUARD_LAT+2][POSITIONS-1];
    for (int q = 0; q < int'(POSITIONS); q++) begin
      window[q+1] = det_line[GUARD_LAT+1][q];
    end
    window[POSITIONS+1] = det_line[GUARD_LAT][0];

    // Two neighbours never both qualify, so every peak finds a slot
    packed_peaks        = '0;
    slot                = 0;
    for (int q = 0; q < int'(POSITIONS); q++) begin
      if (qualified[q] && slot < int'(LANES)) begin
        packed_peaks[slot].valid   = 1'b1;
        packed_peaks[slot].win     = out_win;
        packed_peaks[slot].pos     = POS_W'(q);
        packed_peaks[slot].guarded = guarded[q];
        packed_peaks[slot].prev    = window[q];
        packed_peaks[slot].center  = window[q+1];
        packed_peaks[slot].next    = window[q+2];
        slot++;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak     <= '0;
      peak_win <= 1'b0;
    end else if (en) begin
      peak     <= live ? packed_peaks : '0;
      peak_win <= out_win;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // reset also disables the assertions

  if (LATENCY != HB_LAT + GUARD_LAT + 2) begin : g_latency_check
    $error("kcf_detect: the pipeline does not add up to detect_lat");
  end

  a_no_neighbours :
  assert property (@(posedge clk) disable iff (!rst_n) en |-> (qualified & (qualified >> 1)) == '0);

  for (genvar k = 1; k < LANES; k++) begin : g_assert_slot
    a_slots_packed :
    assert property (@(posedge clk) disable iff (!rst_n)
      peak[k].valid |-> peak[k-1].valid && peak[k].pos > peak[k-1].pos);
  end

  for (genvar k = 0; k < LANES; k++) begin : g_assert_win
    a_peak_win :
    assert property (@(posedge clk) disable iff (!rst_n) peak[k].valid |-> peak[k].win == peak_win);
  end

  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !en |=> $stable(peak) && $stable(peak_win));

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
