// =============================================================================
// kcf_dpd_lut_branch_props_fv.sv
// Table read properties of one branch
// =============================================================================

module kcf_dpd_lut_branch_props_fv #(
    parameter kcf_dpd_pkg::kcf_dpd_cfg_t CFG = kcf_dpd_pkg::KCF_DPD_CFG
) (
    input logic clk,
    input logic rst_n,
    input logic step,

    // Envelope tap
    input logic read_bank,
    input kcf_dpd_pkg::kcf_dpd_pos_t [CFG.lanes-1:0] pos,

    // Tables of both banks
    input kcf_dpd_pkg::kcf_dpd_coef_t [1:0][(kcf_dpd_pkg::ENTRIES+1)/2-1:0] even,
    input kcf_dpd_pkg::kcf_dpd_coef_t [1:0][kcf_dpd_pkg::ENTRIES/2-1:0] odd,

    // Interpolation stages
    input kcf_dpd_pkg::kcf_dpd_coef_t [CFG.lanes-1:0] low_1,
    input kcf_dpd_pkg::kcf_dpd_coef_t [CFG.lanes-1:0] high_1,
    input logic [CFG.lanes-1:0][kcf_dpd_pkg::FRAC_W-1:0] frac_1,
    input kcf_dpd_pkg::kcf_dpd_coef_t [CFG.lanes-1:0] low_2,
    input logic [CFG.lanes-1:0][1:0][kcf_dpd_pkg::DIFF_W-1:0] diff_2,
    input logic [CFG.lanes-1:0][kcf_dpd_pkg::FRAC_W-1:0] frac_2,
    input kcf_dpd_pkg::kcf_dpd_coef_t [CFG.lanes-1:0] low_3,
    input logic [CFG.lanes-1:0][1:0][kcf_dpd_pkg::DIFF_W+kcf_dpd_pkg::FRAC_W:0] product_3,

    // Output
    input kcf_dpd_pkg::kcf_dpd_coef_t [CFG.lanes-1:0] gain
);

  import kcf_dpd_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------

  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned LAST = ENTRIES - 1;
  localparam int unsigned PRODUCT_W = DIFF_W + FRAC_W + 1;
  localparam int unsigned STAGES = LUT_LAT;

  typedef logic signed [COEF_W-1:0] value_t;

  // ---------------------------------------------------------------------------
  // Reference arithmetic
  // ---------------------------------------------------------------------------

  function automatic kcf_dpd_coef_t entry(input logic bank, input logic [INDEX_W-1:0] index);
    if (index[0]) begin
      return odd[bank][index>>1];
    end
    return even[bank][index>>1];
  endfunction

  function automatic logic [INDEX_W-1:0] upper(input logic [INDEX_W-1:0] index);
    return (index == INDEX_W'(LAST)) ? index : index + INDEX_W'(1);
  endfunction

  function automatic logic signed [DIFF_W-1:0] difference(input value_t low, input value_t high);
    return DIFF_W'(high) - DIFF_W'(low);
  endfunction

  // F = F_i + floor((f d + 512) / 1024), in 32-bit arithmetic, so that the
  // comparison also shows that F fits its COEF_W bits
  function automatic logic signed [31:0] interpolate(input value_t low, input value_t high,
                                                     input logic [FRAC_W-1:0] frac);
    logic signed [31:0] scaled;
    scaled = 32'($signed({1'b0, frac})) * 32'(difference(low, high)) + 32'sd512;
    return 32'(low) + (scaled >>> FRAC_W);
  endfunction

  // ---------------------------------------------------------------------------
  // Beats in the unit
  // ---------------------------------------------------------------------------

  // bank_q[s] is the bank of the beat at stage ENV_LAT + s. The entries read
  // at stage ENV_LAT + 1 are kept beside the beat to its output.
  logic          [STAGES:1]                         bank_q;
  logic          [STAGES:1]                         live_q;
  logic          [STAGES:1][LANES-1:0][INDEX_W-1:0] index_q;
  logic          [STAGES:1][LANES-1:0][ FRAC_W-1:0] frac_q;
  kcf_dpd_coef_t [STAGES:2][LANES-1:0]              low_q;
  kcf_dpd_coef_t [STAGES:2][LANES-1:0]              high_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_q  <= '0;
      live_q  <= '0;
      index_q <= '0;
      frac_q  <= '0;
      low_q   <= '0;
      high_q  <= '0;
    end else if (step) begin
      bank_q    <= {bank_q[STAGES-1:1], read_bank};
      live_q    <= {live_q[STAGES-1:1], 1'b1};
      low_q[2]  <= low_1;
      high_q[2] <= high_1;
      for (int stage = 2; stage <= STAGES; stage++) begin
        index_q[stage] <= index_q[stage-1];
        frac_q[stage]  <= frac_q[stage-1];
      end
      for (int stage = 3; stage <= STAGES; stage++) begin
        low_q[stage]  <= low_q[stage-1];
        high_q[stage] <= high_q[stage-1];
      end
      for (int lane = 0; lane < LANES; lane++) begin
        index_q[1][lane] <= pos[lane].index;
        frac_q[1][lane]  <= pos[lane].frac;
      end
    end
  end

  /* verilator lint_off SYNCASYNCNET */  // reset also disables the properties

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    kcf_dpd_coef_t low_ref;
    kcf_dpd_coef_t high_ref;

    assign low_ref  = entry(bank_q[1], index_q[1][lane]);
    assign high_ref = entry(bank_q[1], upper(index_q[1][lane]));

    // -------------------------------------------------------------------------
    // Read from the beat's bank
    // -------------------------------------------------------------------------

    a_read_entries :
    assert property (@(posedge clk) disable iff (!rst_n)
      !live_q[1]
        || low_1[lane] == low_ref && high_1[lane] == high_ref && frac_1[lane] == frac_q[1][lane]);

    // -------------------------------------------------------------------------
    // Stage lemmas
    // -------------------------------------------------------------------------

    l_stage_2 :
    assert property (@(posedge clk) disable iff (!rst_n)
      !live_q[2]
        || low_2[lane] == low_q[2][lane]
         && diff_2[lane][0] == difference(
        low_q[2][lane].i, high_q[2][lane].i
    ) && diff_2[lane][1] == difference(
        low_q[2][lane].q, high_q[2][lane].q
    ) && frac_2[lane] == frac_q[2][lane]);

    l_stage_3 :
    assert property (@(posedge clk) disable iff (!rst_n)
      !live_q[3] || low_3[lane] == low_q[3][lane]);

    for (genvar stage = 1; stage <= STAGES; stage++) begin : g_index
      l_index :
      assert property (@(posedge clk) disable iff (!rst_n) index_q[stage][lane] <= INDEX_W'(LAST));
    end

    // -------------------------------------------------------------------------
    // Arithmetic, in simulation
    // -------------------------------------------------------------------------

    // The product, the rounding and the held entries against the table hold
    // no bank state of their own, and their multiply and table reads would
    // dominate the proof, so they are checked in simulation only.
`ifndef FORMAL
    a_product :
    assert property (@(posedge clk) disable iff (!rst_n)
      !live_q[3]
        || product_3[lane][0]
           == PRODUCT_W'($signed(
        {1'b0, frac_q[3][lane]}
    ) * difference(
        low_q[3][lane].i, high_q[3][lane].i
    )) && product_3[lane][1] == PRODUCT_W'($signed(
        {1'b0, frac_q[3][lane]}
    ) * difference(
        low_q[3][lane].q, high_q[3][lane].q
    )));

    kcf_dpd_coef_t low_out;
    kcf_dpd_coef_t high_out;

    assign low_out  = entry(bank_q[STAGES], index_q[STAGES][lane]);
    assign high_out = entry(bank_q[STAGES], upper(index_q[STAGES][lane]));

    a_out_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      !live_q[STAGES] || low_q[STAGES][lane] == low_out && high_q[STAGES][lane] == high_out);

    a_out_gain :
    assert property (@(posedge clk) disable iff (!rst_n)
      !live_q[STAGES]
        || 32'(gain[lane].i) == interpolate(
        low_out.i, high_out.i, frac_q[STAGES][lane]
    ) && 32'(gain[lane].q) == interpolate(
        low_out.q, high_out.q, frac_q[STAGES][lane]
    ));
`endif
  end

  // ---------------------------------------------------------------------------
  // Lemmas
  // ---------------------------------------------------------------------------

  l_live :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!live_q[2] || live_q[1]) && (!live_q[3] || live_q[2]) && (!live_q[4] || live_q[3]));

  /* verilator lint_on SYNCASYNCNET */

endmodule
