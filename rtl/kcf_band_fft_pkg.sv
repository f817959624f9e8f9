// =============================================================================
// kcf_band_fft_pkg.sv
// Formats and latencies of the band spectrum
// =============================================================================

package kcf_band_fft_pkg;

  // ---------------------------------------------------------------------------
  // Formats
  // ---------------------------------------------------------------------------

  localparam int unsigned POINT_W = 18;  // signed component of a band value
  localparam int unsigned WIDE_W = POINT_W + 3;  // sum of four components and a carry
  localparam int unsigned FFT_POINTS = 256;
  localparam int unsigned BIN_W = $clog2(FFT_POINTS);

  typedef struct packed {
    logic signed [POINT_W-1:0] re;
    logic signed [POINT_W-1:0] im;
  } kcf_band_point_t;

  // ---------------------------------------------------------------------------
  // Latencies, in pushes
  // ---------------------------------------------------------------------------

  // An input taken on push t leaves on push t + latency
  localparam int unsigned ROTATE_LATENCY = 4;
  localparam int unsigned FFT_INPUT_LATENCY = 1;
  localparam int unsigned FFT_OUTPUT_LATENCY = 1;

  // Input index 0 of a stage of length L to its output index 0
  function automatic int unsigned stage_latency(int unsigned length);
    return 3 * length / 4 + ((length > 4) ? ROTATE_LATENCY : FFT_OUTPUT_LATENCY);
  endfunction

  localparam int unsigned LATENCY_256 = stage_latency(256);
  localparam int unsigned LATENCY_64 = stage_latency(64);
  localparam int unsigned LATENCY_16 = stage_latency(16);
  localparam int unsigned LATENCY_4 = stage_latency(4);
  localparam int unsigned FFT_LATENCY =
      FFT_INPUT_LATENCY + LATENCY_256 + LATENCY_64 + LATENCY_16 + LATENCY_4;

  // ---------------------------------------------------------------------------
  // Arithmetic
  // ---------------------------------------------------------------------------

  localparam logic signed [POINT_W-1:0] POINT_MAX = {1'b0, {(POINT_W - 1) {1'b1}}};
  localparam logic signed [POINT_W-1:0] POINT_MIN = {1'b1, {(POINT_W - 1) {1'b0}}};

  function automatic logic signed [POINT_W-1:0] saturate(logic signed [WIDE_W-1:0] value);
    if (value > WIDE_W'(POINT_MAX)) begin
      return POINT_MAX;
    end
    if (value < WIDE_W'(POINT_MIN)) begin
      return POINT_MIN;
    end
    return value[POINT_W-1:0];
  endfunction

  // Output j of the FFT holds bin j with its four base-4 digits reversed
  function automatic logic [BIN_W-1:0] digit_reverse(logic [BIN_W-1:0] index);
    return {index[1:0], index[3:2], index[5:4], index[7:6]};
  endfunction

endpackage
