// =============================================================================
// kcf_band_fft_stage.sv
// Radix-4 single-path delay feedback FFT stage
// =============================================================================

module kcf_band_fft_stage
  import kcf_band_fft_pkg::*;
#(
    parameter int unsigned LENGTH = 256,
    parameter int unsigned START  = 0
) (
    input  logic            clk,
    input  logic            rst_n,
    input  logic            en,
    input  kcf_band_point_t in_point,
    output kcf_band_point_t out_point
);

  // ---------------------------------------------------------------------------
  // Geometry
  // ---------------------------------------------------------------------------

  localparam int unsigned QUARTER = LENGTH / 4;
  localparam int unsigned INDEX_W = $clog2(LENGTH);
  localparam int unsigned LINES = 3;

  if (LENGTH != 256 && LENGTH != 64 && LENGTH != 16 && LENGTH != 4) begin : g_length_check
    $error("kcf_band_fft_stage: LENGTH must be 256, 64, 16 or 4");
  end
  if (START >= LENGTH) begin : g_start_check
    $error("kcf_band_fft_stage: START must be below LENGTH");
  end

  // ---------------------------------------------------------------------------
  // Input index
  // ---------------------------------------------------------------------------

  // index_q is the index within its section of the point on in_point. START
  // is its value on the first enable after reset.
  logic [INDEX_W-1:0] index_q;
  logic [        1:0] phase;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index_q <= INDEX_W'(START);
    end else if (en) begin
      index_q <= index_q + 1'b1;
    end
  end

  assign phase = index_q[INDEX_W-1-:2];

  // ---------------------------------------------------------------------------
  // Delay lines
  // ---------------------------------------------------------------------------

  // Every line advances on every enable. A point that has to stay for more
  // than one quarter goes round its line again.
  kcf_band_point_t [LINES-1:0] line_in;
  kcf_band_point_t [LINES-1:0] line_out;

  kcf_band_fft_delay #(
      .DEPTH(QUARTER),
      .WIDTH($bits(line_in))
  ) u_lines (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (en),
      .in_data (line_in),
      .out_data(line_out)
  );

  // ---------------------------------------------------------------------------
  // Butterfly
  // ---------------------------------------------------------------------------

  typedef logic signed [WIDE_W-1:0] wide_t;

  function automatic kcf_band_point_t quarter_of(wide_t re, wide_t im);
    kcf_band_point_t point;
    point.re = saturate((re + wide_t'(2)) >>> 2);
    point.im = saturate((im + wide_t'(2)) >>> 2);
    return point;
  endfunction

  kcf_band_point_t       a;
  kcf_band_point_t       b;
  kcf_band_point_t       c;
  kcf_band_point_t       e;
  wide_t                 sum_ac_re;
  wide_t                 sum_ac_im;
  wide_t                 dif_ac_re;
  wide_t                 dif_ac_im;
  wide_t                 sum_be_re;
  wide_t                 sum_be_im;
  wide_t                 dif_be_re;
  wide_t                 dif_be_im;
  kcf_band_point_t [3:0] y;

  assign a = line_out[0];
  assign b = line_out[1];
  assign c = line_out[2];
  assign e = in_point;

  assign sum_ac_re = wide_t'(a.re) + wide_t'(c.re);
  assign sum_ac_im = wide_t'(a.im) + wide_t'(c.im);
  assign dif_ac_re = wide_t'(a.re) - wide_t'(c.re);
  assign dif_ac_im = wide_t'(a.im) - wide_t'(c.im);
  assign sum_be_re = wide_t'(b.re) + wide_t'(e.re);
  assign sum_be_im = wide_t'(b.im) + wide_t'(e.im);
  assign dif_be_re = wide_t'(b.re) - wide_t'(e.re);
  assign dif_be_im = wide_t'(b.im) - wide_t'(e.im);

  // y[1] = (a - c) - j (b - e) and y[3] = (a - c) + j (b - e). A sum can
  // reach 2^19 - 2, which rounds to 2^17 and has to saturate.
  assign y[0] = quarter_of(sum_ac_re + sum_be_re, sum_ac_im + sum_be_im);
  assign y[1] = quarter_of(dif_ac_re + dif_be_im, dif_ac_im - dif_be_re);
  assign y[2] = quarter_of(sum_ac_re - sum_be_re, sum_ac_im - sum_be_im);
  assign y[3] = quarter_of(dif_ac_re - dif_be_im, dif_ac_im + dif_be_re);

  // ---------------------------------------------------------------------------
  // Line entries and stage output
  // ---------------------------------------------------------------------------

  // Quarters 0 to 2 of a section load line 0 to 2 while the lines hand out
  // y[1] to y[3] of the section before. Quarter 3 computes the butterfly,
  // hands out y[0] and parks y[1] to y[3].
  kcf_band_point_t stage_out;

  always_comb begin
    for (int line = 0; line < LINES; line++) begin
      if (phase == 2'(line)) begin
        line_in[line] = in_point;
      end else if (phase == 2'd3) begin
        line_in[line] = y[line+1];
      end else begin
        line_in[line] = line_out[line];
      end
    end
    stage_out = (phase == 2'd3) ? y[0] : line_out[phase];
  end

  // ---------------------------------------------------------------------------
  // Twiddles
  // ---------------------------------------------------------------------------

  // Output j of the stage leaves while input j - L / 4 enters
  if (LENGTH > 4) begin : g_rotate
    logic        [                        INDEX_W-1:0] out_index;
    logic signed [kcf_band_twiddle_pkg::TWIDDLE_W-1:0] coef_re;
    logic signed [kcf_band_twiddle_pkg::TWIDDLE_W-1:0] coef_im;

    assign out_index = index_q + INDEX_W'(QUARTER);

    if (LENGTH == 256) begin : g_table_256
      assign coef_re = kcf_band_twiddle_pkg::TWIDDLE_256_RE[out_index];
      assign coef_im = kcf_band_twiddle_pkg::TWIDDLE_256_IM[out_index];
    end else if (LENGTH == 64) begin : g_table_64
      assign coef_re = kcf_band_twiddle_pkg::TWIDDLE_64_RE[out_index];
      assign coef_im = kcf_band_twiddle_pkg::TWIDDLE_64_IM[out_index];
    end else begin : g_table_16
      assign coef_re = kcf_band_twiddle_pkg::TWIDDLE_16_RE[out_index];
      assign coef_im = kcf_band_twiddle_pkg::TWIDDLE_16_IM[out_index];
    end

    kcf_band_rotate u_rotate (
        .clk    (clk),
        .en     (en),
        .in_re  (stage_out.re),
        .in_im  (stage_out.im),
        .coef_re(coef_re),
        .coef_im(coef_im),
        .out_re (out_point.re),
        .out_im (out_point.im)
    );
  end else begin : g_register
    always_ff @(posedge clk) begin
      if (en) begin
        out_point <= stage_out;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // reset also disables the assertions
  a_index_holds :
  assert property (@(posedge clk) disable iff (!rst_n) !en |=> $stable(index_q));

  a_output_holds :
  assert property (@(posedge clk) disable iff (!rst_n) !en |=> $stable(out_point));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
