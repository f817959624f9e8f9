// =============================================================================
// kcf_band_fft_tb.sv
// Band FFT, join rotator and taper table under test
// =============================================================================

module kcf_band_fft_tb
  import kcf_band_fft_pkg::*;
#(
    parameter int unsigned TAG_W = 8
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      push,
    input  logic signed [POINT_W-1:0] in_re,
    input  logic signed [POINT_W-1:0] in_im,
    input  logic                      in_first,
    input  logic        [  TAG_W-1:0] in_tag,
    output logic                      out_valid,
    output logic signed [POINT_W-1:0] out_re,
    output logic signed [POINT_W-1:0] out_im,
    output logic        [  BIN_W-1:0] out_bin,
    output logic                      out_first,
    output logic        [  TAG_W-1:0] out_tag,
    input  logic                      join_en,
    input  logic signed [POINT_W-1:0] join_re,
    input  logic signed [POINT_W-1:0] join_im,
    input  logic        [  BIN_W-1:0] join_bin,
    output logic signed [POINT_W-1:0] join_out_re,
    output logic signed [POINT_W-1:0] join_out_im,
    input  logic        [    BIN_W:0] taper_index,
    output logic        [       16:0] taper_1,
    output logic        [       16:0] taper_2
);

  // ---------------------------------------------------------------------------
  // FFT
  // ---------------------------------------------------------------------------

  kcf_band_fft #(
      .TAG_W(TAG_W)
  ) u_fft (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .in_re    (in_re),
      .in_im    (in_im),
      .in_first (in_first),
      .in_tag   (in_tag),
      .out_valid(out_valid),
      .out_re   (out_re),
      .out_im   (out_im),
      .out_bin  (out_bin),
      .out_first(out_first),
      .out_tag  (out_tag)
  );

  // ---------------------------------------------------------------------------
  // Join rotation by W_512^k
  // ---------------------------------------------------------------------------

  kcf_band_rotate u_join (
      .clk    (clk),
      .en     (join_en),
      .in_re  (join_re),
      .in_im  (join_im),
      .coef_re(kcf_band_twiddle_pkg::JOIN_RE[join_bin]),
      .coef_im(kcf_band_twiddle_pkg::JOIN_IM[join_bin]),
      .out_re (join_out_re),
      .out_im (join_out_im)
  );

  // ---------------------------------------------------------------------------
  // Taper tables
  // ---------------------------------------------------------------------------

  assign taper_1 = kcf_band_taper_pkg::TAPER_1[taper_index[BIN_W-1:0]];
  assign taper_2 = kcf_band_taper_pkg::TAPER_2[taper_index];

endmodule
