// =============================================================================
// kcf_band_fold.sv
// Tapered fold of one lane's differences
// =============================================================================

module kcf_band_fold #(
    parameter kcf_pkg::kcf_cfg_t CFG  = kcf_pkg::KCF_CFG,
    parameter int unsigned       LANE = 0
) (
    input  logic                                                                 clk,
    input  logic                                                                 rst_n,
    input  logic                                                                 push,
    input  logic        [                          7:0]                          position,
    input  logic                                                                 fresh,
    input  logic        [                          1:0][kcf_pkg::INJ_DIFF_W-1:0] diff,
    output logic                                                                 out_valid,
    output logic signed [kcf_band_fft_pkg::POINT_W-1:0]                          out_re,
    output logic signed [kcf_band_fft_pkg::POINT_W-1:0]                          out_im
);

  import kcf_pkg::*;
  import kcf_band_fft_pkg::*;

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------

  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned TAPER_W = kcf_band_taper_pkg::TAPER_W;
  localparam int unsigned INDEX_W = $clog2(256 * LANES);
  localparam int unsigned FULL_W = INJ_DIFF_W + TAPER_W + 1;
  localparam int unsigned PRODUCT_W = FULL_W - 1;
  localparam int unsigned SHIFT = 15;
  localparam int unsigned HELD_W = PRODUCT_W - SHIFT;
  localparam int unsigned SUM_W = HELD_W + 1;

  typedef logic signed [HELD_W-1:0] held_t;
  typedef held_t [1:0] held_pair_t;

  if (LANE >= LANES) begin : g_lane_check
    $error("kcf_band_fold: the lane is not in the build");
  end

  // ---------------------------------------------------------------------------
  // Stage 1: taper weights and the held values
  // ---------------------------------------------------------------------------

  // The rising weight u scales the half that is held for the next block, the
  // falling weight v the half that completes this block. v is indexed by the
  // complement of the index of u.
  logic [INDEX_W-1:0] index;
  logic [TAPER_W-1:0] rising;
  logic [TAPER_W-1:0] falling;

  assign index = INDEX_W'(LANES * 32'(position) + LANE);

  if (LANES == 2) begin : g_taper_large
    assign rising  = kcf_band_taper_pkg::TAPER_2[index];
    assign falling = kcf_band_taper_pkg::TAPER_2[~index];
  end else begin : g_taper_small
    assign rising  = kcf_band_taper_pkg::TAPER_1[index];
    assign falling = kcf_band_taper_pkg::TAPER_1[~index];
  end

  logic                                     valid_1_q;
  logic                                     fresh_1_q;
  logic       [        7:0]                 position_1_q;
  logic       [        1:0][INJ_DIFF_W-1:0] diff_1_q;
  logic       [TAPER_W-1:0]                 rising_1_q;
  logic       [TAPER_W-1:0]                 falling_1_q;
  held_pair_t                               held_read;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_1_q <= 1'b0;
    end else begin
      valid_1_q <= push;
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      fresh_1_q    <= fresh;
      position_1_q <= position;
      diff_1_q     <= diff;
      rising_1_q   <= rising;
      falling_1_q  <= falling;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: taper products
  // ---------------------------------------------------------------------------

  logic                             valid_2_q;
  logic        [7:0]                position_2_q;
  logic signed [1:0][PRODUCT_W-1:0] hold_product_2_q;
  logic signed [1:0][PRODUCT_W-1:0] fold_product_2_q;
  held_pair_t                       held_2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_2_q <= 1'b0;
    end else begin
      valid_2_q <= valid_1_q;
    end
  end

  // The weights are below 2^17, so the products need one bit less than a
  // full signed multiply gives.
  logic signed [1:0][FULL_W-1:0] hold_full;
  logic signed [1:0][FULL_W-1:0] fold_full;

  always_comb begin
    for (int part = 0; part < 2; part++) begin
      hold_full[part] = $signed(diff_1_q[part]) * $signed({1'b0, rising_1_q});
      fold_full[part] = $signed(diff_1_q[part]) * $signed({1'b0, falling_1_q});
    end
  end

  // Block 0 after reset reads zero in place of the RAM words, which nothing
  // has written yet.
  always_ff @(posedge clk) begin
    if (valid_1_q) begin
      position_2_q <= position_1_q;
      for (int part = 0; part < 2; part++) begin
        hold_product_2_q[part] <= hold_full[part][PRODUCT_W-1:0];
        fold_product_2_q[part] <= fold_full[part][PRODUCT_W-1:0];
        held_2_q[part]         <= fresh_1_q ? '0 : held_read[part];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: rounding, sum and saturation
  // ---------------------------------------------------------------------------

  // (x + 2^14) >> 15 is the upper part of x plus its bit 14, with no wide add
  function automatic held_t round_product(logic signed [PRODUCT_W-1:0] product);
    return product[PRODUCT_W-1:SHIFT] + HELD_W'(product[SHIFT-1]);
  endfunction

  function automatic logic signed [POINT_W-1:0] saturate_sum(logic signed [SUM_W-1:0] value);
    if (value > SUM_W'(POINT_MAX)) begin
      return POINT_MAX;
    end
    if (value < SUM_W'(POINT_MIN)) begin
      return POINT_MIN;
    end
    return value[POINT_W-1:0];
  endfunction

  held_pair_t                   hold_value;
  logic signed [1:0][SUM_W-1:0] fold_sum;

  always_comb begin
    for (int part = 0; part < 2; part++) begin
      hold_value[part] = round_product($signed(hold_product_2_q[part]));
      fold_sum[part] = SUM_W'($signed(held_2_q[part])) +
          SUM_W'(round_product($signed(fold_product_2_q[part])));
    end
  end

  logic             write_q;
  logic       [7:0] write_position_q;
  held_pair_t       write_value_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      write_q   <= 1'b0;
    end else begin
      out_valid <= valid_2_q;
      write_q   <= valid_2_q;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_2_q) begin
      out_re           <= saturate_sum(fold_sum[0]);
      out_im           <= saturate_sum(fold_sum[1]);
      write_position_q <= position_2_q;
      write_value_q    <= hold_value;
    end
  end

  // ---------------------------------------------------------------------------
  // Held half of the previous block
  // ---------------------------------------------------------------------------

  // A position is written three cycles after it is read and read again 256
  // pushes later, so the read never meets the write of its own position.
  kcf_ram_1r1w #(
      .DEPTH (256),
      .WIDTH ($bits(held_pair_t)),
      .data_t(held_pair_t)
  ) u_held (
      .clk  (clk),
      .we   (write_q),
      .waddr(write_position_q),
      .wdata(write_value_q),
      .re   (push),
      .raddr(position),
      .rdata(held_read)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  for (genvar part = 0; part < 2; part++) begin : g_check
    a_hold_fits :
    assert property (@(posedge clk) disable iff (!rst_n)
      valid_1_q |-> hold_full[part][FULL_W-1] == hold_full[part][FULL_W-2]);

    a_fold_fits :
    assert property (@(posedge clk) disable iff (!rst_n)
      valid_1_q |-> fold_full[part][FULL_W-1] == fold_full[part][FULL_W-2]);
  end

  a_write_behind_read :
  assert property (@(posedge clk) disable iff (!rst_n) write_q && push |-> write_position_q != position);
`endif

endmodule
