// =============================================================================
// kcf_band_fft.sv
// Streaming 256-point FFT of one band lane
// =============================================================================

module kcf_band_fft
  import kcf_band_fft_pkg::*;
#(
    parameter int unsigned TAG_W = 1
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
    output logic        [  TAG_W-1:0] out_tag
);

  // ---------------------------------------------------------------------------
  // Stage timing
  // ---------------------------------------------------------------------------

  // Enable on which input index 0 of the first block reaches each stage,
  // counted from the first block's in_first
  localparam int unsigned STAGES = 4;
  localparam int unsigned LENGTHS[STAGES] = '{256, 64, 16, 4};
  localparam int unsigned ARRIVAL_256 = FFT_INPUT_LATENCY;
  localparam int unsigned ARRIVAL_64 = ARRIVAL_256 + LATENCY_256;
  localparam int unsigned ARRIVAL_16 = ARRIVAL_64 + LATENCY_64;
  localparam int unsigned ARRIVAL_4 = ARRIVAL_16 + LATENCY_16;
  localparam int unsigned ARRIVALS[STAGES] = '{ARRIVAL_256, ARRIVAL_64, ARRIVAL_16, ARRIVAL_4};
  localparam int unsigned COUNT_W = $clog2(FFT_LATENCY + 1);

  // The tag queue holds two blocks, the one leaving and the one behind it
  if (FFT_LATENCY <= FFT_POINTS || FFT_LATENCY >= 2 * FFT_POINTS) begin : g_latency_check
    $error("kcf_band_fft: the tag queue expects a latency between one and two blocks");
  end

  // ---------------------------------------------------------------------------
  // Start and enable
  // ---------------------------------------------------------------------------

  // Pushes before the first block after reset are dropped, so every counter
  // below starts from a known block position
  logic started_q;
  logic advance;

  assign advance = push && (started_q || in_first);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
    end else if (advance) begin
      started_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Input register
  // ---------------------------------------------------------------------------

  kcf_band_point_t in_point_q;

  always_ff @(posedge clk) begin
    if (advance) begin
      in_point_q <= '{re: in_re, im: in_im};
    end
  end

  // ---------------------------------------------------------------------------
  // Stages
  // ---------------------------------------------------------------------------

  kcf_band_point_t [STAGES:0] point;

  assign point[0] = in_point_q;

  for (genvar s = 0; s < STAGES; s++) begin : g_stage
    kcf_band_fft_stage #(
        .LENGTH(LENGTHS[s]),
        .START ((LENGTHS[s] - ARRIVALS[s] % LENGTHS[s]) % LENGTHS[s])
    ) u_stage (
        .clk      (clk),
        .rst_n    (rst_n),
        .en       (advance),
        .in_point (point[s]),
        .out_point(point[s+1])
    );
  end

  assign out_re = point[STAGES].re;
  assign out_im = point[STAGES].im;

  // ---------------------------------------------------------------------------
  // Output position
  // ---------------------------------------------------------------------------

  // out_index_q is the output index on out_re and out_im. The output of the
  // first block is valid FFT_LATENCY enables after its in_first. The lines
  // hold unknown words after reset, but every output of a block depends on
  // that block's inputs alone, so none of them reaches a valid output.
  logic [  BIN_W-1:0] out_index_q;
  logic [COUNT_W-1:0] warm_q;
  logic               valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_index_q <= BIN_W'((FFT_POINTS - FFT_LATENCY % FFT_POINTS) % FFT_POINTS);
      warm_q      <= '0;
      valid_q     <= 1'b0;
    end else if (advance) begin
      out_index_q <= out_index_q + 1'b1;
      if (!valid_q) begin
        warm_q <= warm_q + 1'b1;
      end
      if (warm_q == COUNT_W'(FFT_LATENCY - 1)) begin
        valid_q <= 1'b1;
      end
    end
  end

  assign out_valid = valid_q;
  assign out_first = valid_q && out_index_q == '0;
  assign out_bin   = digit_reverse(out_index_q);

  // ---------------------------------------------------------------------------
  // Tags
  // ---------------------------------------------------------------------------

  // The tag of a block moves to the second entry when the next block starts,
  // and out_tag takes it just before the block's output index 0 leaves
  logic [      1:0][TAG_W-1:0] tag_q;
  logic [TAG_W-1:0]            out_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_q     <= '0;
      out_tag_q <= '0;
    end else if (advance) begin
      if (in_first) begin
        tag_q <= {tag_q[0], in_tag};
      end
      if (out_index_q == '1) begin
        out_tag_q <= tag_q[1];
      end
    end
  end

  assign out_tag = out_tag_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // reset also disables the assertions
  // Input index, kept apart from the stage counters
  logic [BIN_W-1:0] in_index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_index_q <= '0;
    end else if (advance) begin
      in_index_q <= in_index_q + 1'b1;
    end
  end

  a_block_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) advance |-> in_first == (in_index_q == '0));

  a_valid_stays :
  assert property (@(posedge clk) disable iff (!rst_n) valid_q |=> valid_q);

  a_output_holds :
  assert property (@(posedge clk) disable iff (!rst_n) !push |=> $stable(
      {out_valid, out_re, out_im, out_bin, out_first, out_tag}
  ));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
