// =============================================================================
// kcf_halfband.sv
// Half-band interpolator of the detection path
// =============================================================================

module kcf_halfband #(
    parameter kcf_pkg::kcf_cfg_t CFG     = kcf_pkg::KCF_CFG,
    parameter int unsigned       LATENCY = 20
) (
    input  logic                                                        clk,
    input  logic                                                        rst_n,
    input  logic                                                        en,
    input  logic                 [  CFG.lanes-1:0][kcf_pkg::LANE_W-1:0] in_iq,
    output kcf_pkg::kcf_det_iq_t [2*CFG.lanes-1:0]                      out_det
);

  import kcf_pkg::*;
  import kcf_halfband_coef_pkg::*;

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------

  localparam int LANES = CFG.lanes;
  localparam int unsigned PRE_W = SAMPLE_W + 1;

  // Beat offset from output lane l to the newest sample of tap k
  function automatic int step_of(int lane, int tap);
    return (lane + 1 + tap) / LANES;
  endfunction

  // Beats back from the newest history entry to the sample r lanes after its
  // lane 0, for r up to LANES - 1
  function automatic int depth_of(int r);
    return (LANES - 1 - r) / LANES;
  endfunction

  function automatic int slot_of(int r);
    return r + LANES * depth_of(r);
  endfunction

  // The accumulator holds the exact tap sum plus the rounding term
  function automatic int unsigned acc_width();
    longint bound;
    bound = 1;
    for (int k = 0; k < HB_TAPS; k++) begin
      bound += (HB_COEF[k] < 0) ? -longint'(HB_COEF[k]) : longint'(HB_COEF[k]);
    end
    bound = bound <<< SAMPLE_W;
    return $clog2(bound + 1) + 1;
  endfunction

  localparam int unsigned ACC_W = acc_width();
  localparam int LAST_STEP = step_of(LANES - 1, HB_TAPS - 1);
  localparam int unsigned STEPS = LAST_STEP + 1;

  // Two taps per step in the large build need a sum stage of their own
  localparam int SUM_STAGE = (LANES > 1) ? 1 : 0;
  localparam int EVEN_DEPTH = LAST_STEP + 3 + SUM_STAGE;
  localparam int unsigned MIN_LATENCY = LAST_STEP + 5 + SUM_STAGE;
  localparam int unsigned PAD = LATENCY - MIN_LATENCY;

  function automatic int history_depth();
    int depth;
    depth = EVEN_DEPTH;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int k = 0; k < HB_TAPS; k++) begin
        if (depth_of(lane - k - LANES * step_of(lane, k)) > depth) begin
          depth = depth_of(lane - k - LANES * step_of(lane, k));
        end
      end
    end
    return depth + 1;
  endfunction

  localparam int unsigned HISTORY = history_depth();

  localparam logic signed [ACC_W-1:0] ROUND = ACC_W'(1) <<< (HB_FRAC - 1);
  localparam logic signed [DET_W-1:0] DET_MAX = {1'b0, {(DET_W - 1) {1'b1}}};
  localparam logic signed [DET_W-1:0] DET_MIN = {1'b1, {(DET_W - 1) {1'b0}}};

  if (LATENCY < MIN_LATENCY) begin : g_latency_check
    $error("kcf_halfband: LATENCY is below the pipeline depth");
  end

  typedef struct packed {
    logic signed [SAMPLE_W-1:0] q;
    logic signed [SAMPLE_W-1:0] i;
  } sample_t;

  typedef sample_t [LANES-1:0] beat_t;

  typedef struct packed {
    logic signed [PRE_W-1:0] i;
    logic signed [PRE_W-1:0] q;
  } pre_t;

  typedef struct packed {
    logic signed [ACC_W-1:0] i;
    logic signed [ACC_W-1:0] q;
  } acc_t;

  // Takes the accumulator without its fraction bits
  function automatic logic signed [DET_W-1:0] saturate(logic signed [ACC_W-HB_FRAC-1:0] whole);
    if (whole > (ACC_W - HB_FRAC)'(DET_MAX)) begin
      return DET_MAX;
    end else if (whole < (ACC_W - HB_FRAC)'(DET_MIN)) begin
      return DET_MIN;
    end
    return DET_W'(whole);
  endfunction

  // ---------------------------------------------------------------------------
  // Input padding and sample history
  // ---------------------------------------------------------------------------

  beat_t source;
  beat_t history_q[HISTORY];

  if (PAD > 0) begin : g_pad
    beat_t pad_q[PAD];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int j = 0; j < PAD; j++) begin
          pad_q[j] <= '0;
        end
      end else if (en) begin
        pad_q[0] <= beat_t'(in_iq);
        for (int j = 1; j < PAD; j++) begin
          pad_q[j] <= pad_q[j-1];
        end
      end
    end

    assign source = pad_q[PAD-1];
  end else begin : g_no_pad
    assign source = beat_t'(in_iq);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int j = 0; j < HISTORY; j++) begin
        history_q[j] <= '0;
      end
    end else if (en) begin
      history_q[0] <= source;
      for (int j = 1; j < HISTORY; j++) begin
        history_q[j] <= history_q[j-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Symmetric pre-add and coefficient products
  // ---------------------------------------------------------------------------

  // Tap k of output lane l pairs the newest sample of its step with the
  // sample 2k + 1 before it
  pre_t [LANES-1:0][HB_TAPS-1:0] pre_q;
  acc_t [LANES-1:0][HB_TAPS-1:0] product_q;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_pre_lane
    for (genvar k = 0; k < HB_TAPS; k++) begin : g_pre_tap
      localparam int NEW_SLOT = lane + 1 + k - LANES * step_of(lane, k);
      localparam int OLD_REL = lane - k - LANES * step_of(lane, k);
      localparam int OLD_DEPTH = depth_of(OLD_REL);
      localparam int OLD_SLOT = slot_of(OLD_REL);

      sample_t newer;
      sample_t older;

      assign newer = history_q[0][NEW_SLOT];
      assign older = history_q[OLD_DEPTH][OLD_SLOT];

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pre_q[lane][k]     <= '0;
          product_q[lane][k] <= '0;
        end else if (en) begin
          pre_q[lane][k].i     <= PRE_W'(newer.i) + PRE_W'(older.i);
          pre_q[lane][k].q     <= PRE_W'(newer.q) + PRE_W'(older.q);
          product_q[lane][k].i <= ACC_W'(pre_q[lane][k].i) * ACC_W'(HB_COEF[k]);
          product_q[lane][k].q <= ACC_W'(pre_q[lane][k].q) * ACC_W'(HB_COEF[k]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Step sums
  // ---------------------------------------------------------------------------

  acc_t [LANES-1:0][STEPS-1:0] step_sum;
  acc_t [LANES-1:0][STEPS-1:0] step_term;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int j = 0; j < int'(STEPS); j++) begin
        step_sum[lane][j] = '0;
        for (int k = 0; k < HB_TAPS; k++) begin
          if (step_of(lane, k) == j) begin
            step_sum[lane][j].i = step_sum[lane][j].i + product_q[lane][k].i;
            step_sum[lane][j].q = step_sum[lane][j].q + product_q[lane][k].q;
          end
        end
      end
    end
  end

  if (SUM_STAGE > 0) begin : g_sum_stage
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        step_term <= '0;
      end else if (en) begin
        step_term <= step_sum;
      end
    end
  end else begin : g_no_sum_stage
    assign step_term = step_sum;
  end

  // ---------------------------------------------------------------------------
  // Systolic accumulation
  // ---------------------------------------------------------------------------

  // Step j adds the taps whose newest sample arrived j beats after the output
  // beat, so each adder has a stage of its own. The chain resets to the
  // rounding term, which is what a history of zero samples leaves in it.
  acc_t [LANES-1:0][STEPS-1:0] chain_q;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_chain_lane
    for (genvar j = 0; j < STEPS; j++) begin : g_chain_step
      acc_t carry;

      if (j == 0) begin : g_first
        assign carry = '{i: ROUND, q: ROUND};
      end else begin : g_next
        assign carry = chain_q[lane][j-1];
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          chain_q[lane][j] <= '{i: ROUND, q: ROUND};
        end else if (en) begin
          chain_q[lane][j].i <= carry.i + step_term[lane][j].i;
          chain_q[lane][j].q <= carry.q + step_term[lane][j].q;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output beat
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_det <= '0;
    end else if (en) begin
      for (int lane = 0; lane < LANES; lane++) begin
        out_det[2*lane].i   <= DET_W'(history_q[EVEN_DEPTH][lane].i);
        out_det[2*lane].q   <= DET_W'(history_q[EVEN_DEPTH][lane].q);
        out_det[2*lane+1].i <= saturate(chain_q[lane][LAST_STEP].i[ACC_W-1:HB_FRAC]);
        out_det[2*lane+1].q <= saturate(chain_q[lane][LAST_STEP].q[ACC_W-1:HB_FRAC]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // reset also disables the assertions

  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !en |=> $stable(out_det));

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
