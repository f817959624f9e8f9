// =============================================================================
// kcf_dpd_act.sv
// Branch products, adder tree, rounding and bypass
// =============================================================================

module kcf_dpd_act #(
    parameter kcf_dpd_pkg::kcf_dpd_cfg_t CFG = kcf_dpd_pkg::KCF_DPD_CFG
) (
    input  logic                                                                  clk,
    input  logic                                                                  rst_n,
    input  logic                                                                  step,
    input  kcf_dpd_pkg::kcf_dpd_beat_t                                            in_beat,
    /* verilator lint_off UNUSEDSIGNAL */
    // The bank tag and the envelope delays are spent before this unit
    input  kcf_dpd_pkg::kcf_dpd_lut_out_t                                         lut_in,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                          [CFG.lanes-1:0][kcf_dpd_pkg::AMP_W-1:0] amp_in,
    output kcf_dpd_pkg::kcf_dpd_beat_t                                            out_beat,
    output kcf_dpd_pkg::kcf_dpd_beat_t                                            tap_beat,
    output logic                          [CFG.lanes-1:0][kcf_dpd_pkg::AMP_W-1:0] tap_amp,
    output logic                          [CFG.lanes-1:0]                         saturated
);

  import kcf_dpd_pkg::*;

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------

  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned BRANCHES = CFG.branches;

  // Stages
  localparam int unsigned LUT_STAGE = ENV_LAT + LUT_LAT;
  localparam int unsigned SELECT_STAGE = LUT_STAGE + 1;
  localparam int unsigned OUT_STAGE = DPD_LAT - 1;
  localparam int unsigned TREE_STAGES = ACT_LAT - 4;

  // Beats behind the current one that a delay of up to MAX_DELAY reaches
  localparam int unsigned HISTORY = (MAX_DELAY + LANES - 1) / LANES;
  localparam int unsigned WINDOW = LANES * (HISTORY + 1);

  localparam int unsigned ROUND_W = ACC_W - OUT_SHIFT;

  function automatic int unsigned level_count(int unsigned level);
    int unsigned count = BRANCHES;
    for (int unsigned pass = 0; pass < level; pass++) begin
      count = (count + 1) / 2;
    end
    return count;
  endfunction

  if (level_count(TREE_STAGES) != 1) begin : g_tree_too_shallow
    $error("the adder tree cannot sum all branches in its stages");
  end

  if (LUT_STAGE + HISTORY > OUT_STAGE) begin : g_line_too_short
    $error("the data line does not reach the oldest delayed sample");
  end

  // ---------------------------------------------------------------------------
  // Data and amplitude lines
  // ---------------------------------------------------------------------------

  kcf_dpd_beat_t [        OUT_STAGE:1]                       data_q;
  logic          [OUT_STAGE:ENV_LAT+1][LANES-1:0][AMP_W-1:0] amp_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_q <= '0;
      amp_q  <= '0;
    end else if (step) begin
      data_q <= {data_q[OUT_STAGE-1:1], in_beat};
      amp_q  <= {amp_q[OUT_STAGE-1:ENV_LAT+1], amp_in};
    end
  end

  // ---------------------------------------------------------------------------
  // Delay taps
  // ---------------------------------------------------------------------------

  // Window entry WINDOW-1 is the last lane of the beat at the table stage and
  // entry 0 is the first lane of the oldest beat a delay can reach.
  kcf_dpd_iq_t [WINDOW-1:0]              window;
  kcf_dpd_iq_t [ LANES-1:0][MAX_DELAY:0] taps;

  for (genvar entry = 0; entry < WINDOW; entry++) begin : g_window
    assign window[entry] = data_q[LUT_STAGE+HISTORY-entry/LANES][entry%LANES];
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_taps
    for (genvar delay = 0; delay <= MAX_DELAY; delay++) begin : g_delay
      assign taps[lane][delay] = window[LANES*HISTORY+lane-delay];
    end
  end

  // ---------------------------------------------------------------------------
  // Branch products, stages SELECT_STAGE to SELECT_STAGE + 2
  // ---------------------------------------------------------------------------

  logic [BRANCHES-1:0][LANES-1:0][1:0][PROD_W-1:0] term;

  for (genvar branch = 0; branch < BRANCHES; branch++) begin : g_branch
    kcf_dpd_act_branch #(
        .CFG(CFG)
    ) u_branch (
        .clk       (clk),
        .rst_n     (rst_n),
        .step      (step),
        .taps      (taps),
        .enable    (lut_in.settings[branch].enable),
        .data_delay(lut_in.settings[branch].data_delay),
        .gain      (lut_in.gain[branch]),
        .term      (term[branch])
    );
  end

  // ---------------------------------------------------------------------------
  // Adder tree
  // ---------------------------------------------------------------------------

  // One adder level per stage. An odd node passes through, and a level with
  // one node only delays it, so both builds take TREE_STAGES steps.
  logic [LANES-1:0][1:0][ACC_W-1:0] sum;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_tree
    for (genvar comp = 0; comp < 2; comp++) begin : g_comp
      for (genvar level = 0; level <= TREE_STAGES; level++) begin : g_level
        localparam int unsigned COUNT = level_count(level);
        localparam int unsigned WIDTH = PROD_W + level;

        logic [COUNT-1:0][WIDTH-1:0] node;

        if (level == 0) begin : g_leaf
          for (genvar branch = 0; branch < BRANCHES; branch++) begin : g_branch
            assign node[branch] = term[branch][lane][comp];
          end
        end else begin : g_add
          localparam int unsigned BELOW = level_count(level - 1);

          for (genvar index = 0; index < COUNT; index++) begin : g_node
            if (2 * index + 1 < BELOW) begin : g_pair
              always_ff @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                  node[index] <= '0;
                end else if (step) begin
                  node[index] <= WIDTH'($signed(g_level[level-1].node[2*index])) +
                      WIDTH'($signed(g_level[level-1].node[2*index+1]));
                end
              end
            end else begin : g_pass
              always_ff @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                  node[index] <= '0;
                end else if (step) begin
                  node[index] <= WIDTH'($signed(g_level[level-1].node[2*index]));
                end
              end
            end
          end
        end
      end

      assign sum[lane][comp] = g_level[TREE_STAGES].node[0];
    end
  end

  // ---------------------------------------------------------------------------
  // Bypass tag
  // ---------------------------------------------------------------------------

  logic [OUT_STAGE-1:SELECT_STAGE] bypass_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bypass_q <= '0;
    end else if (step) begin
      bypass_q <= {bypass_q[OUT_STAGE-2:SELECT_STAGE], lut_in.tag.bypass};
    end
  end

  // ---------------------------------------------------------------------------
  // Rounding, saturation and bypass
  // ---------------------------------------------------------------------------

  kcf_dpd_beat_t             out_q;
  logic          [LANES-1:0] saturated_q;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_out
    logic [1:0][ ROUND_W-1:0] rounded;
    logic [1:0][SAMPLE_W-1:0] limited;
    logic [1:0]               over;

    for (genvar comp = 0; comp < 2; comp++) begin : g_comp
      assign rounded[comp] = sum[lane][comp][ACC_W-1:OUT_SHIFT] +
          ROUND_W'(sum[lane][comp][OUT_SHIFT-1]);
      assign over[comp] = rounded[comp][ROUND_W-1:SAMPLE_W-1] != '0 &&
          rounded[comp][ROUND_W-1:SAMPLE_W-1] != '1;
      assign limited[comp] = !over[comp] ? rounded[comp][SAMPLE_W-1:0] :
          rounded[comp][ROUND_W-1] ? {1'b1, {(SAMPLE_W - 1) {1'b0}}} :
          {1'b0, {(SAMPLE_W - 1) {1'b1}}};
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        out_q[lane]       <= '0;
        saturated_q[lane] <= 1'b0;
      end else if (step) begin
        if (bypass_q[OUT_STAGE-1]) begin
          out_q[lane]       <= data_q[OUT_STAGE-1][lane];
          saturated_q[lane] <= 1'b0;
        end else begin
          out_q[lane].i     <= limited[0];
          out_q[lane].q     <= limited[1];
          saturated_q[lane] <= |over;
        end
      end
    end
  end

  assign out_beat  = out_q;
  assign saturated = saturated_q;
  assign tap_beat  = data_q[OUT_STAGE];
  assign tap_amp   = amp_q[OUT_STAGE];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  localparam int unsigned VISIBLE_W = 2 * $bits(kcf_dpd_beat_t) + LANES * (AMP_W + 1);

  logic                 bypass_out_q;
  logic [VISIBLE_W-1:0] visible;

  assign visible = {out_beat, tap_beat, tap_amp, saturated};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bypass_out_q <= 1'b0;
    end else if (step) begin
      bypass_out_q <= bypass_q[OUT_STAGE-1];
    end
  end

  a_bypass_passes_input :
  assert property (@(posedge clk) disable iff (!rst_n) bypass_out_q |-> out_beat == tap_beat);

  a_bypass_never_saturated :
  assert property (@(posedge clk) disable iff (!rst_n) bypass_out_q |-> saturated == '0);

  a_held_without_step :
  assert property (@(posedge clk) disable iff (!rst_n) !step |=> $stable(visible));
`endif

endmodule
