// =============================================================================
// kcf_band_sum.sv
// Bin powers and window sums of the band estimate
// =============================================================================

module kcf_band_sum #(
    parameter kcf_pkg::kcf_cfg_t CFG     = kcf_pkg::KCF_CFG,
    parameter int unsigned       POINT_W = 19,
    parameter int unsigned       INDEX_W = 10,
    parameter int unsigned       LIMIT_W = 12
) (
    input  logic                                                           clk,
    input  logic                                                           rst_n,
    input  logic                                                           in_valid,
    input  logic                                                           in_first,
    input  logic                                                           in_capture,
    input  logic                                                           in_keep,
    input  logic signed [          CFG.lanes-1:0][            POINT_W-1:0] in_re,
    input  logic signed [          CFG.lanes-1:0][            POINT_W-1:0] in_im,
    input  logic signed [          CFG.lanes-1:0][            INDEX_W-1:0] in_index,
    input  logic        [       CFG.carriers-1:0]                          limit_enable,
    input  logic signed [       CFG.carriers-1:0][            LIMIT_W-1:0] limit_low,
    input  logic signed [       CFG.carriers-1:0][            LIMIT_W-1:0] limit_high,
    output logic        [kcf_pkg::BAND_SUM_W-1:0]                          total,
    output logic        [       CFG.carriers-1:0][kcf_pkg::BAND_SUM_W-1:0] band
);

  import kcf_pkg::*;

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------

  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned CARRIERS = CFG.carriers;
  localparam int unsigned SQUARE_W = 2 * POINT_W;
  localparam int unsigned POWER_W = 2 * (POINT_W - 1);

  // ---------------------------------------------------------------------------
  // Squares and band membership
  // ---------------------------------------------------------------------------

  // Components lie within -2^(POINT_W-2) and 2^(POINT_W-2), so a square is at
  // most 2^(POWER_W-2) and the sum of two fits POWER_W bits.
  logic                                         take_1_q;
  logic [   LANES-1:0]                          keep_1_q;
  logic [   LANES-1:0][      1:0][SQUARE_W-1:0] square_1_q;
  logic [CARRIERS-1:0][LANES-1:0]               member_1_q;

  logic [CARRIERS-1:0][LANES-1:0]               member;

  always_comb begin
    for (int k = 0; k < CARRIERS; k++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        member[k][lane] = limit_enable[k] &&
            (LIMIT_W'($signed(in_index[lane])) >= $signed(limit_low[k])) &&
            (LIMIT_W'($signed(in_index[lane])) < $signed(limit_high[k]));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_1_q   <= 1'b0;
      keep_1_q   <= '0;
      member_1_q <= '0;
    end else begin
      take_1_q   <= in_valid && in_first && in_capture;
      keep_1_q   <= {LANES{in_valid && in_keep}};
      member_1_q <= in_valid && in_keep ? member : '0;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      square_1_q[lane][0] <= SQUARE_W'($signed(in_re[lane]) * $signed(in_re[lane]));
      square_1_q[lane][1] <= SQUARE_W'($signed(in_im[lane]) * $signed(in_im[lane]));
    end
  end

  // ---------------------------------------------------------------------------
  // Bin powers
  // ---------------------------------------------------------------------------

  logic                             take_2_q;
  logic [   LANES-1:0]              keep_2_q;
  logic [CARRIERS-1:0][  LANES-1:0] member_2_q;
  logic [   LANES-1:0][POWER_W-1:0] power_2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_2_q   <= 1'b0;
      keep_2_q   <= '0;
      member_2_q <= '0;
    end else begin
      take_2_q   <= take_1_q;
      keep_2_q   <= keep_1_q;
      member_2_q <= member_1_q;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      power_2_q[lane] <= POWER_W'(square_1_q[lane][0]) + POWER_W'(square_1_q[lane][1]);
    end
  end

  // ---------------------------------------------------------------------------
  // Window sums
  // ---------------------------------------------------------------------------

  // The first bin of the block after a window's last block takes the sums of
  // that window and restarts them with its own power.
  logic [LANES-1:0][POWER_W-1:0] total_terms;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      total_terms[lane] = keep_2_q[lane] ? power_2_q[lane] : '0;
    end
  end

  kcf_fair_acc #(
      .CFG   (CFG),
      .WIDTH (BAND_SUM_W),
      .TERMS (LANES),
      .TERM_W(POWER_W)
  ) u_total (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(take_2_q),
      .take (take_2_q),
      .terms(total_terms),
      .sum  (total)
  );

  for (genvar k = 0; k < CARRIERS; k++) begin : g_band
    logic [LANES-1:0][POWER_W-1:0] terms;

    always_comb begin
      for (int lane = 0; lane < LANES; lane++) begin
        terms[lane] = member_2_q[k][lane] ? power_2_q[lane] : '0;
      end
    end

    kcf_fair_acc #(
        .CFG   (CFG),
        .WIDTH (BAND_SUM_W),
        .TERMS (LANES),
        .TERM_W(POWER_W)
    ) u_band (
        .clk  (clk),
        .rst_n(rst_n),
        .clear(take_2_q),
        .take (take_2_q),
        .terms(terms),
        .sum  (band[k])
    );
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  for (genvar lane = 0; lane < LANES; lane++) begin : g_check
    a_square_fits :
    assert property (@(posedge clk) disable iff (!rst_n)
      keep_1_q[lane] |-> square_1_q[lane][0] <= (SQUARE_W'(1) << POWER_W - 2) &&
        square_1_q[lane][1] <= (SQUARE_W'(1) << POWER_W - 2));
  end

  a_take_kept :
  assert property (@(posedge clk) disable iff (!rst_n) take_1_q |-> keep_1_q != '0);
`endif

endmodule
