// =============================================================================
// kcf_band_join.sv
// Join of two lane spectra into 512 bins
// =============================================================================

module kcf_band_join
  import kcf_band_fft_pkg::*;
#(
    parameter int unsigned META_W = 1
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         in_valid,
    input  logic            [ BIN_W-1:0] in_bin,
    input  logic            [META_W-1:0] in_meta,
    input  kcf_band_point_t              in_first_lane,
    input  kcf_band_point_t              in_second_lane,
    output logic                         out_valid,
    output logic            [ BIN_W-1:0] out_bin,
    output logic            [META_W-1:0] out_meta,
    output logic signed     [ POINT_W:0] out_low_re,
    output logic signed     [ POINT_W:0] out_low_im,
    output logic signed     [ POINT_W:0] out_high_re,
    output logic signed     [ POINT_W:0] out_high_im
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------

  localparam int unsigned JOIN_W = POINT_W + 1;
  localparam int unsigned SUM_W = JOIN_W + 1;

  if (ROTATE_LATENCY < 2) begin : g_latency_check
    $error("kcf_band_join: the first lane line needs two stages or more");
  end

  typedef struct packed {
    logic              valid;
    logic [BIN_W-1:0]  bin;
    logic [META_W-1:0] meta;
    kcf_band_point_t   point;
  } line_t;

  // ---------------------------------------------------------------------------
  // Second lane turned by W_512^k
  // ---------------------------------------------------------------------------

  // The rotator runs on every cycle. Entry 0 of the table is exactly one, so
  // bin 0 passes unchanged as the join requires.
  kcf_band_point_t turned;

  kcf_band_rotate u_rotate (
      .clk    (clk),
      .en     (1'b1),
      .in_re  (in_second_lane.re),
      .in_im  (in_second_lane.im),
      .coef_re(kcf_band_twiddle_pkg::JOIN_RE[in_bin]),
      .coef_im(kcf_band_twiddle_pkg::JOIN_IM[in_bin]),
      .out_re (turned.re),
      .out_im (turned.im)
  );

  // First lane, bin and tags beside the rotator
  line_t [ROTATE_LATENCY-1:0] line_q;
  line_t                      line_in;

  assign line_in = '{valid: in_valid, bin: in_bin, meta: in_meta, point: in_first_lane};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_q <= '0;
    end else begin
      line_q <= {line_q[ROTATE_LATENCY-2:0], line_in};
    end
  end

  // ---------------------------------------------------------------------------
  // Half sum and half difference
  // ---------------------------------------------------------------------------

  // The half difference reaches 2^17 for a = 2^17 - 1 and b = -2^17, and it
  // is not limited, so both halves leave with one bit more than they came.
  function automatic logic signed [JOIN_W-1:0] half(logic signed [SUM_W-1:0] value);
    return JOIN_W'((value + SUM_W'(1)) >>> 1);
  endfunction

  line_t                   last;
  logic signed [SUM_W-1:0] sum_re;
  logic signed [SUM_W-1:0] sum_im;
  logic signed [SUM_W-1:0] dif_re;
  logic signed [SUM_W-1:0] dif_im;

  assign last   = line_q[ROTATE_LATENCY-1];
  assign sum_re = SUM_W'(last.point.re) + SUM_W'(turned.re);
  assign sum_im = SUM_W'(last.point.im) + SUM_W'(turned.im);
  assign dif_re = SUM_W'(last.point.re) - SUM_W'(turned.re);
  assign dif_im = SUM_W'(last.point.im) - SUM_W'(turned.im);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= last.valid;
    end
  end

  always_ff @(posedge clk) begin
    out_bin     <= last.bin;
    out_meta    <= last.meta;
    out_low_re  <= half(sum_re);
    out_low_im  <= half(sum_im);
    out_high_re <= half(dif_re);
    out_high_im <= half(dif_im);
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_meta_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(
      {out_bin, out_meta}
  ));
`endif

endmodule
