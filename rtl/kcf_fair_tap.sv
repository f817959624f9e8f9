// =============================================================================
// kcf_fair_tap.sv
// Energy that the block takes out of each output beat
// =============================================================================

module kcf_fair_tap #(
    parameter kcf_pkg::kcf_cfg_t CFG         = kcf_pkg::KCF_CFG,
    parameter type               band_diff_t = kcf_pkg::kcf_band_diff_t
) (
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    input  logic                                                      en,
    input  logic                                                      out_push,
    input  logic                 [CFG.lanes-1:0][kcf_pkg::LANE_W-1:0] in_iq,
    input  logic                 [CFG.lanes-1:0][kcf_pkg::LANE_W-1:0] out_iq,
    input  logic                                                      out_win,
    output kcf_pkg::kcf_inject_t                                      inject,
    output band_diff_t                                                band_diff
);

  import kcf_pkg::*;

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------

  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned LATENCY = block_lat(CFG);
  localparam int unsigned PACK = (LANES == 1) ? 2 : 1;
  localparam int unsigned BEAT_W = LANES * LANE_W;
  localparam int unsigned DIFF_W = SAMPLE_W + 1;
  localparam int unsigned PRODUCT_W = 2 * DIFF_W;
  localparam int unsigned SQ_W = 2 * SAMPLE_W;
  localparam int unsigned LANE_SUM_W = SQ_W + 1;

  if (LANE_SUM_W + LANES - 1 > INJECT_W) begin : g_width_check
    $error("kcf_fair_tap: the beat energy does not fit INJECT_W");
  end

  // ---------------------------------------------------------------------------
  // Input delay line and output beat
  // ---------------------------------------------------------------------------

  // The delay line output register loads on the enable that pushes an output
  // beat, so it holds the input of that same beat while the output register
  // holds the beat itself. Output beat 0 is the first beat pushed, and nothing
  // earlier is read.
  logic [LANES-1:0][LANE_W-1:0] delayed_iq;
  logic [LANES-1:0][LANE_W-1:0] out_q;
  logic                         pushed_q;
  logic                         start_q;
  logic                         last_win_q;

  kcf_delay #(
      .DELAY(LATENCY + 1),
      .WIDTH(BEAT_W),
      .PACK (PACK)
  ) u_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (en),
      .in_data (in_iq),
      .out_data(delayed_iq)
  );

  // A window starts at the first output beat whose parity differs from the
  // beat before, never at an output marker, because a marker that starts no
  // window still reaches the output. Reset gives the parity of the window
  // before the first marker.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_q      <= '0;
      pushed_q   <= 1'b0;
      start_q    <= 1'b0;
      last_win_q <= 1'b0;
    end else begin
      pushed_q <= out_push;
      start_q  <= out_push && (out_win != last_win_q);
      if (out_push) begin
        out_q      <= out_iq;
        last_win_q <= out_win;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Differences and squares
  // ---------------------------------------------------------------------------

  // These stages run on every cycle and carry zero between pushed beats, so a
  // stall never counts a beat twice.
  logic [LANES-1:0][           1:0][   DIFF_W-1:0] diff_q;
  logic [LANES-1:0][           1:0][     SQ_W-1:0] square_q;
  logic [LANES-1:0][LANE_SUM_W-1:0]                lane_q;
  logic [      3:1]                                start_line_q;

  logic [LANES-1:0][           1:0][PRODUCT_W-1:0] product;

  function automatic logic [DIFF_W-1:0] difference(logic [SAMPLE_W-1:0] x, logic [SAMPLE_W-1:0] y);
    return DIFF_W'($signed(x)) - DIFF_W'($signed(y));
  endfunction

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int part = 0; part < 2; part++) begin
        product[lane][part] = $signed(diff_q[lane][part]) * $signed(diff_q[lane][part]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      diff_q       <= '0;
      square_q     <= '0;
      lane_q       <= '0;
      start_line_q <= '0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int part = 0; part < 2; part++) begin
          diff_q[lane][part] <= pushed_q ? difference(
              delayed_iq[lane][part*SAMPLE_W+:SAMPLE_W], out_q[lane][part*SAMPLE_W+:SAMPLE_W]
          ) : '0;
          square_q[lane][part] <= SQ_W'(product[lane][part]);
        end
        lane_q[lane] <= LANE_SUM_W'(square_q[lane][0]) + LANE_SUM_W'(square_q[lane][1]);
      end
      start_line_q <= {start_line_q[2:1], start_q};
    end
  end

  // ---------------------------------------------------------------------------
  // Differences to the band estimate
  // ---------------------------------------------------------------------------

  // The push, start and parity of a beat are delayed to meet its difference
  logic band_push_q;
  logic band_win_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      band_push_q <= 1'b0;
      band_win_q  <= 1'b0;
    end else begin
      band_push_q <= pushed_q;
      band_win_q  <= last_win_q;
    end
  end

  always_comb begin
    band_diff       = '0;
    band_diff.push  = band_push_q;
    band_diff.start = start_line_q[1];
    band_diff.win   = band_win_q;
    band_diff.d     = diff_q;
  end

  // ---------------------------------------------------------------------------
  // Beat energy
  // ---------------------------------------------------------------------------

  logic [INJECT_W-1:0] beat_energy;

  always_comb begin
    beat_energy = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      beat_energy = beat_energy + INJECT_W'(lane_q[lane]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inject <= '0;
    end else begin
      inject.start  <= start_line_q[3];
      inject.energy <= beat_energy;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // A difference of two 16-bit samples never reaches -2^16, so its square
  // fits in 32 bits.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_check
    for (genvar part = 0; part < 2; part++) begin : g_part
      a_square_fits :
      assert property (@(posedge clk) disable iff (!rst_n)
        product[lane][part][PRODUCT_W-1:SQ_W] == '0);
    end
  end

  a_push_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) out_push |-> en);
`endif

endmodule
