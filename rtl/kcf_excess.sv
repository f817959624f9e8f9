// =============================================================================
// kcf_excess.sv
// Peak correction and its squared magnitude
// =============================================================================

module kcf_excess #(
    parameter kcf_pkg::kcf_cfg_t CFG     = kcf_pkg::KCF_CFG,
    parameter type               req_t   = kcf_pkg::kcf_excess_req_t,
    parameter type               start_t = kcf_pkg::kcf_start_t
) (
    input  logic   clk,
    input  logic   rst_n,
    input  logic   en,
    input  req_t   req,
    output start_t start
);

  import kcf_pkg::*;
  import kcf_excess_seed_pkg::*;

  // ---------------------------------------------------------------------------
  // Stage numbers
  // ---------------------------------------------------------------------------

  localparam int unsigned RSQRT_LAT = 14;
  localparam int unsigned RECIP_LAT = 12;
  localparam int unsigned MUL_LAT = 2;

  localparam int unsigned ST_IN = 1;
  localparam int unsigned ST_TARGET = ST_IN + 2;
  localparam int unsigned ST_ENERGY = 3;
  localparam int unsigned ST_ABS = 6;
  localparam int unsigned ST_ZEROS = 7;
  localparam int unsigned ST_NORM = 8;
  localparam int unsigned ST_ROOT = ST_ENERGY + RSQRT_LAT;
  localparam int unsigned ST_RECIP = ST_ABS + RECIP_LAT;
  localparam int unsigned ST_X = ST_ROOT + MUL_LAT;
  localparam int unsigned ST_THR = ST_X + 1;
  localparam int unsigned ST_X2 = ST_X + MUL_LAT;
  localparam int unsigned ST_Q = ST_X2 + MUL_LAT;
  localparam int unsigned ST_U = ST_Q + 1;
  localparam int unsigned ST_SEG = ST_U + 1;
  localparam int unsigned ST_POLY1 = ST_SEG + 1;
  localparam int unsigned ST_POLY2 = ST_POLY1 + 1;
  localparam int unsigned ST_F = ST_POLY2 + 1;
  localparam int unsigned ST_GAIN = ST_F + 1;
  localparam int unsigned ST_CPROD = ST_GAIN + 1;
  localparam int unsigned ST_CROUND = ST_CPROD + 1;
  localparam int unsigned ST_CSAT = ST_CROUND + 1;
  localparam int unsigned ST_OUT = EXCESS_LAT;

  if (ST_RECIP != ST_ROOT + 1) begin : g_recip_check
    $error("reciprocal must arrive one stage after the root");
  end

  if (ST_CSAT > ST_OUT) begin : g_latency_check
    $error("pipeline is longer than the fixed excess latency");
  end

  // ---------------------------------------------------------------------------
  // Formats
  // ---------------------------------------------------------------------------

  localparam int unsigned FULL_E_W = 2 * DET_W;
  localparam int unsigned ROOT_W = 25;
  localparam int unsigned U_W = 23;
  localparam int unsigned F_W = 27;
  localparam int unsigned TY_W = F_W + 1;
  localparam int unsigned G_LO_W = 10;
  localparam int unsigned G_HI_W = F_W - G_LO_W;
  localparam int unsigned MAG_W = CORR_W - 1;
  localparam int unsigned LEVEL_PROD_W = THR_W + LEVEL_W;
  localparam int unsigned LEVEL_ONE = 2 ** (LEVEL_W - 1);

  localparam logic [U_W-1:0] U_MAX = U_W'(1) << 22;
  localparam logic [TY_W-1:0] TY_MAX = '1;
  localparam int unsigned ROUND_W = DET_W + F_W - 24;

  localparam logic signed [CORR_W-1:0] C_MAX = CORR_W'(2 ** MAG_W - 1);
  localparam logic signed [CORR_W-1:0] C_MIN = -C_MAX;
  localparam logic signed [ROUND_W-1:0] R_MAX = ROUND_W'(C_MAX);
  localparam logic signed [ROUND_W-1:0] R_MIN = ROUND_W'(C_MIN);

  typedef struct packed {
    logic                 win;
    logic [POS_W-1:0]     pos;
    logic [GEN_IDX_W-1:0] gen;
    logic                 bank;
  } tag_t;

  typedef struct packed {
    logic signed [CORR_W-1:0] i;
    logic signed [CORR_W-1:0] q;
  } corr_t;

  function automatic logic [5:0] lead_zeros(input logic [FULL_E_W-1:0] value);
    lead_zeros = 6'(FULL_E_W);
    for (int bit_index = 0; bit_index < FULL_E_W; bit_index++) begin
      if (value[bit_index]) lead_zeros = 6'(FULL_E_W - 1 - bit_index);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Request tags and operands
  // ---------------------------------------------------------------------------

  logic        [ ST_OUT:ST_IN] valid_q;
  tag_t        [ ST_OUT:ST_IN] tag_q;
  kcf_det_iq_t                 prev_q;
  kcf_det_iq_t                 next_q;
  kcf_det_iq_t [ST_GAIN:ST_IN] center_q;
  logic        [    THR_W-1:0] thr_q;
  logic        [  LEVEL_W-1:0] level_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (en) begin
      valid_q <= {valid_q[ST_OUT-1:ST_IN], req.valid};
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      tag_q[ST_IN]    <= '{win: req.win, pos: req.pos, gen: req.gen, bank: req.bank};
      prev_q          <= req.prev;
      next_q          <= req.next;
      center_q[ST_IN] <= req.center;
      thr_q           <= req.threshold;
      level_q         <= req.level;

      for (int st = ST_IN + 1; st <= ST_OUT; st++) tag_q[st] <= tag_q[st-1];
      for (int st = ST_IN + 1; st <= ST_GAIN; st++) center_q[st] <= center_q[st-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Target threshold T' = L T
  // ---------------------------------------------------------------------------

  logic [ LEVEL_PROD_W-1:0]            level_prod_q;
  logic [        THR_W-1:0]            target;
  logic [ST_ROOT:ST_TARGET][THR_W-1:0] target_q;

  // Round half up at bit 15. A level of at most 1.0 keeps T' within 16 bits.
  assign target = THR_W'(level_prod_q >> 15) + THR_W'(level_prod_q[14]);

  always_ff @(posedge clk) begin
    if (en) begin
      level_prod_q <= LEVEL_PROD_W'(thr_q) * LEVEL_PROD_W'(level_q);
      target_q[ST_TARGET] <= target;

      for (int st = ST_TARGET + 1; st <= ST_ROOT; st++) target_q[st] <= target_q[st-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Energies and parabola terms
  // ---------------------------------------------------------------------------

  logic        [         5:0][FULL_E_W-2:0] square_q;
  logic        [         2:0][FULL_E_W-1:0] energy_q;
  logic signed [  FULL_E_W:0]               side_p_q;
  logic signed [  FULL_E_W:0]               side_s_q;
  logic signed [  FULL_E_W:0]               term_a_q;
  logic signed [FULL_E_W+1:0]               term_d_q;
  logic        [FULL_E_W-1:0]               mag_a_q;
  logic        [  FULL_E_W:0]               recip_in_q;
  logic        [ ST_Q:ST_ABS]               u_zero_q;

  always_ff @(posedge clk) begin
    if (en) begin
      square_q[0]      <= (FULL_E_W - 1)'(prev_q.i * prev_q.i);
      square_q[1]      <= (FULL_E_W - 1)'(prev_q.q * prev_q.q);
      square_q[2]      <= (FULL_E_W - 1)'(center_q[ST_IN].i * center_q[ST_IN].i);
      square_q[3]      <= (FULL_E_W - 1)'(center_q[ST_IN].q * center_q[ST_IN].q);
      square_q[4]      <= (FULL_E_W - 1)'(next_q.i * next_q.i);
      square_q[5]      <= (FULL_E_W - 1)'(next_q.q * next_q.q);

      energy_q[0]      <= FULL_E_W'(square_q[0]) + FULL_E_W'(square_q[1]);
      energy_q[1]      <= FULL_E_W'(square_q[2]) + FULL_E_W'(square_q[3]);
      energy_q[2]      <= FULL_E_W'(square_q[4]) + FULL_E_W'(square_q[5]);

      side_p_q         <= $signed({1'b0, energy_q[1]}) - $signed({1'b0, energy_q[0]});
      side_s_q         <= $signed({1'b0, energy_q[1]}) - $signed({1'b0, energy_q[2]});

      term_a_q         <= side_p_q - side_s_q;
      term_d_q         <= (FULL_E_W + 2)'(side_p_q) + (FULL_E_W + 2)'(side_s_q);

      mag_a_q          <= FULL_E_W'(term_a_q[FULL_E_W] ? -term_a_q : term_a_q);
      recip_in_q       <= (term_d_q > 0) ? term_d_q[FULL_E_W:0] : '0;

      u_zero_q[ST_ABS] <= (term_d_q <= 0) || (term_a_q == 0);
      for (int st = ST_ABS + 1; st <= ST_Q; st++) u_zero_q[st] <= u_zero_q[st-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Reciprocal square root and reciprocal
  // ---------------------------------------------------------------------------

  logic [ROOT_W-1:0] root;
  logic [       4:0] root_shift;
  logic [ROOT_W-1:0] recip;
  logic [       5:0] recip_shift;

  kcf_rsqrt #(
      .CFG(CFG)
  ) u_rsqrt (
      .clk   (clk),
      .rst_n (rst_n),
      .valid (valid_q[ST_ENERGY]),
      .en    (en),
      .energy(energy_q[1]),
      .root  (root),
      .shift (root_shift)
  );

  kcf_recip #(
      .CFG(CFG)
  ) u_recip (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(valid_q[ST_ABS]),
      .en   (en),
      .value(recip_in_q),
      .recip(recip),
      .shift(recip_shift)
  );

  // ---------------------------------------------------------------------------
  // Normalized |a|
  // ---------------------------------------------------------------------------

  logic [     FULL_E_W-1:0]             mag_a_hold_q;
  logic [ST_RECIP:ST_ZEROS][       5:0] a_zeros_q;
  logic [  ST_ROOT:ST_NORM][ROOT_W-1:0] a_mantissa_q;

  always_ff @(posedge clk) begin
    if (en) begin
      mag_a_hold_q          <= mag_a_q;
      a_zeros_q[ST_ZEROS]   <= lead_zeros(mag_a_q);
      a_mantissa_q[ST_NORM] <= ROOT_W'((mag_a_hold_q << a_zeros_q[ST_ZEROS]) >> 11);

      for (int st = ST_ZEROS + 1; st <= ST_RECIP; st++) a_zeros_q[st] <= a_zeros_q[st-1];
      for (int st = ST_NORM + 1; st <= ST_ROOT; st++) a_mantissa_q[st] <= a_mantissa_q[st-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Excess u = (|a| / sqrt(e))^2 / (4 D)
  // ---------------------------------------------------------------------------

  /* verilator lint_off UNUSEDSIGNAL */  // bits below the kept LSB and known zero top bits
  logic        [    2*ROOT_W-1:0]             x_prod;
  logic        [    2*ROOT_W-1:0]             x2_prod;
  logic        [      2*ROOT_W:0]             q_prod;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [ST_X2:ST_RECIP+1][ROOT_W-1:0] recip_q;
  logic        [  ST_X:ST_ROOT+1][       4:0] k_q;
  logic signed [             7:0]             exponent;
  logic        [       ST_Q:ST_X]             u_full_q;
  logic        [       ST_Q:ST_X][       4:0] u_shift_q;
  logic        [            25:0]             q_value;
  logic        [            25:0]             q_shifted;
  logic        [         U_W-1:0]             u_q;

  kcf_excess_mul #(
      .CFG(CFG),
      .A_W(ROOT_W),
      .B_W(ROOT_W)
  ) u_x_mul (
      .clk    (clk),
      .en     (en),
      .a      (a_mantissa_q[ST_ROOT]),
      .b      (root),
      .product(x_prod)
  );

  kcf_excess_mul #(
      .CFG(CFG),
      .A_W(ROOT_W),
      .B_W(ROOT_W)
  ) u_x2_mul (
      .clk    (clk),
      .en     (en),
      .a      (x_prod[48:24]),
      .b      (x_prod[48:24]),
      .product(x2_prod)
  );

  kcf_excess_mul #(
      .CFG(CFG),
      .A_W(ROOT_W + 1),
      .B_W(ROOT_W)
  ) u_q_mul (
      .clk    (clk),
      .en     (en),
      .a      (x2_prod[49:24]),
      .b      (recip_q[ST_X2]),
      .product(q_prod)
  );

  // s = w + 2k - 2j - 2 lies in -72 to 68
  assign exponent = 8'(recip_shift) + 8'({k_q[ST_RECIP], 1'b0}) - 8'({a_zeros_q[ST_RECIP], 1'b0}) - 8'sd2;
  assign q_value = q_prod[49:24];
  assign q_shifted = q_value >> u_shift_q[ST_Q];

  always_ff @(posedge clk) begin
    if (en) begin
      recip_q[ST_RECIP+1] <= recip;
      k_q[ST_ROOT+1]      <= root_shift;
      u_full_q[ST_X]      <= exponent > 0;
      u_shift_q[ST_X]     <= (exponent < -8'sd31) ? 5'd31 : 5'(-exponent);

      for (int st = ST_RECIP + 2; st <= ST_X2; st++) recip_q[st] <= recip_q[st-1];
      for (int st = ST_ROOT + 2; st <= ST_X; st++) k_q[st] <= k_q[st-1];
      for (int st = ST_X + 1; st <= ST_Q; st++) begin
        u_full_q[st]  <= u_full_q[st-1];
        u_shift_q[st] <= u_shift_q[st-1];
      end

      if (u_zero_q[ST_Q]) begin
        u_q <= '0;
      end else if (u_full_q[ST_Q] || q_shifted >= 26'(U_MAX)) begin
        u_q <= U_MAX;
      end else begin
        u_q <= U_W'(q_shifted);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Threshold term T / |d|
  // ---------------------------------------------------------------------------

  logic [THR_W+ROOT_W-1:0]           thr_prod;
  logic [  THR_W+ROOT_W:0]           thr_aligned;
  logic [     ST_F:ST_THR][TY_W-1:0] thr_term_q;

  kcf_excess_mul #(
      .CFG(CFG),
      .A_W(THR_W),
      .B_W(ROOT_W)
  ) u_thr_mul (
      .clk    (clk),
      .en     (en),
      .a      (target_q[ST_ROOT]),
      .b      (root),
      .product(thr_prod)
  );

  // Energies below 4 LSB normalize with k = 17, which shifts left by one
  assign thr_aligned = (k_q[ST_X] == 5'd17) ? {thr_prod, 1'b0}
                                           : (THR_W + ROOT_W + 1)'(thr_prod >> (5'd16 - k_q[ST_X]));

  always_ff @(posedge clk) begin
    if (en) begin
      thr_term_q[ST_THR] <= (thr_aligned > (THR_W + ROOT_W + 1)'(TY_MAX)) ? TY_MAX : TY_W'(thr_aligned);
      for (int st = ST_THR + 1; st <= ST_F; st++) thr_term_q[st] <= thr_term_q[st-1];
    end
  end

  // ---------------------------------------------------------------------------
  // sqrt(1 + u) by segment polynomial
  // ---------------------------------------------------------------------------

  logic        [            4:0]       seg;
  logic signed [           17:0]       offset;
  logic signed [           17:0]       offset_q;
  logic        [ST_POLY1:ST_SEG][26:0] c0_q;
  logic        [           16:0]       c1_q;
  logic        [ST_POLY1:ST_SEG][11:0] c2_q;
  logic signed [           35:0]       slope_q;
  /* verilator lint_off UNUSEDSIGNAL */  // bits below the kept LSB
  logic        [           32:0]       offset_sq_q;
  logic        [           29:0]       curve_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [           28:0]       base_q;
  logic        [        F_W-1:0]       f_q;

  // u = 1/4 is the far end of the last segment
  assign seg    = u_q[22] ? 5'd31 : u_q[21:17];
  assign offset = u_q[22] ? 18'sh10000 : {{2{~u_q[16]}}, u_q[15:0]};

  always_ff @(posedge clk) begin
    if (en) begin
      offset_q       <= offset;
      c0_q[ST_SEG]   <= SQRT_C0[seg];
      c1_q           <= SQRT_C1[seg];
      c2_q[ST_SEG]   <= SQRT_C2[seg];

      slope_q        <= $signed({1'b0, c1_q}) * offset_q;
      offset_sq_q    <= 33'(offset_q * offset_q);
      c0_q[ST_POLY1] <= c0_q[ST_SEG];
      c2_q[ST_POLY1] <= c2_q[ST_SEG];

      curve_q        <= c2_q[ST_POLY1] * offset_sq_q[32:15];
      base_q         <= $signed({2'b0, c0_q[ST_POLY1]}) + 29'(slope_q >>> 16);

      f_q            <= F_W'(base_q - $signed({21'b0, curve_q[29:22]}));
    end
  end

  // ---------------------------------------------------------------------------
  // Gain and correction
  // ---------------------------------------------------------------------------

  logic signed [        TY_W:0]                 gain_diff;
  logic        [       F_W-1:0]                 gain_q;
  logic        [           1:0][DET_W+G_HI_W:0] prod_hi_q;
  logic        [           1:0][DET_W+G_LO_W:0] prod_lo_q;
  logic        [           1:0][   DET_W+F_W:0] corr_sum;
  logic        [           1:0][   ROUND_W-1:0] corr_round_q;
  corr_t       [ST_OUT:ST_CSAT]                 corr_q;

  assign gain_diff = $signed({2'b0, f_q}) - $signed({1'b0, thr_term_q[ST_F]});

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      corr_sum[k] = ((DET_W + F_W + 1)'($signed(prod_hi_q[k])) <<< G_LO_W) +
          (DET_W + F_W + 1)'($signed(prod_lo_q[k])) + (DET_W + F_W + 1)'(1 << 24);
    end
  end

  function automatic logic signed [CORR_W-1:0] saturate(input logic signed [ROUND_W-1:0] value);
    if (value > R_MAX) begin
      return C_MAX;
    end else if (value < R_MIN) begin
      return C_MIN;
    end
    return CORR_W'(value);
  endfunction

  always_ff @(posedge clk) begin
    if (en) begin
      gain_q <= (gain_diff > 0) ? F_W'(gain_diff) : '0;

      prod_hi_q[0] <= center_q[ST_GAIN].i * $signed({1'b0, gain_q[F_W-1:G_LO_W]});
      prod_hi_q[1] <= center_q[ST_GAIN].q * $signed({1'b0, gain_q[F_W-1:G_LO_W]});
      prod_lo_q[0] <= center_q[ST_GAIN].i * $signed({1'b0, gain_q[G_LO_W-1:0]});
      prod_lo_q[1] <= center_q[ST_GAIN].q * $signed({1'b0, gain_q[G_LO_W-1:0]});

      for (int k = 0; k < 2; k++) corr_round_q[k] <= corr_sum[k][DET_W+F_W:25];

      corr_q[ST_CSAT] <= '{i: saturate(corr_round_q[0]), q: saturate(corr_round_q[1])};
      for (int st = ST_CSAT + 1; st <= ST_OUT; st++) corr_q[st] <= corr_q[st-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  always_comb begin
    start.valid = valid_q[ST_OUT];
    start.win   = tag_q[ST_OUT].win;
    start.pos   = tag_q[ST_OUT].pos;
    start.gen   = tag_q[ST_OUT].gen;
    start.bank  = tag_q[ST_OUT].bank;
    start.c_i   = corr_q[ST_OUT].i;
    start.c_q   = corr_q[ST_OUT].q;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // reset also disables the assertions

  a_corr_symmetric :
  assert property (@(posedge clk) disable iff (!rst_n)
    start.valid |-> start.c_i != CORR_W'(C_MIN - 1) && start.c_q != CORR_W'(C_MIN - 1));

  a_excess_range :
  assert property (@(posedge clk) disable iff (!rst_n) valid_q[ST_U] |-> u_q <= U_MAX);

  // sqrt(1 + u) lies in [1, 1.12)
  a_root_range :
  assert property (@(posedge clk) disable iff (!rst_n) valid_q[ST_F] |-> f_q[F_W-1:F_W-2] == 2'b10);

  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !en |=> $stable(start));

  a_level_range :
  assert property (@(posedge clk) disable iff (!rst_n) en && req.valid |-> req.level <= LEVEL_W'(LEVEL_ONE));

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
