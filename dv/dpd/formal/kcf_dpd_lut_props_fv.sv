// =============================================================================
// kcf_dpd_lut_props_fv.sv
// Bank rule properties of the gain tables
// =============================================================================

module kcf_dpd_lut_props_fv #(
    parameter kcf_dpd_pkg::kcf_dpd_cfg_t CFG = kcf_dpd_pkg::KCF_DPD_CFG
) (
    input logic clk,
    input logic rst_n,
    input logic step,

    // Envelope tap and bank state
    input kcf_dpd_pkg::kcf_dpd_tag_t env_tag,
    input kcf_dpd_pkg::kcf_dpd_pos_t [CFG.branches-1:0][CFG.lanes-1:0] env_pos,
    input logic active_bank,
    input logic pending,
    input logic [$clog2(kcf_dpd_pkg::PEND_STEPS+1)-1:0] pend_count,
    input logic table_write,
    input logic setting_write,

    // Tables and settings of both banks
    input kcf_dpd_pkg::kcf_dpd_coef_t [1:0][CFG.branches-1:0][(kcf_dpd_pkg::ENTRIES+1)/2-1:0] even,
    input kcf_dpd_pkg::kcf_dpd_coef_t [1:0][CFG.branches-1:0][kcf_dpd_pkg::ENTRIES/2-1:0] odd,
    input kcf_dpd_pkg::kcf_dpd_branch_t [1:0][CFG.branches-1:0] settings,

    // Interpolation stages
    input kcf_dpd_pkg::kcf_dpd_tag_t tag_1,
    input kcf_dpd_pkg::kcf_dpd_coef_t [CFG.branches-1:0][CFG.lanes-1:0] low_1,
    input kcf_dpd_pkg::kcf_dpd_coef_t [CFG.branches-1:0][CFG.lanes-1:0] high_1,
    input logic [CFG.branches-1:0][CFG.lanes-1:0][kcf_dpd_pkg::FRAC_W-1:0] frac_1,
    input kcf_dpd_pkg::kcf_dpd_tag_t tag_2,
    input kcf_dpd_pkg::kcf_dpd_coef_t [CFG.branches-1:0][CFG.lanes-1:0] low_2,
    input logic [CFG.branches-1:0][CFG.lanes-1:0][1:0][kcf_dpd_pkg::DIFF_W-1:0] diff_2,
    input logic [CFG.branches-1:0][CFG.lanes-1:0][kcf_dpd_pkg::FRAC_W-1:0] frac_2,
    input kcf_dpd_pkg::kcf_dpd_tag_t tag_3,
    input kcf_dpd_pkg::kcf_dpd_coef_t [CFG.branches-1:0][CFG.lanes-1:0] low_3,
    input logic [CFG.branches-1:0][CFG.lanes-1:0][1:0][kcf_dpd_pkg::DIFF_W+kcf_dpd_pkg::FRAC_W:0] product_3,

    // Output
    input kcf_dpd_pkg::kcf_dpd_tag_t                                      out_tag,
    input kcf_dpd_pkg::kcf_dpd_branch_t [CFG.branches-1:0]                out_settings,
    input kcf_dpd_pkg::kcf_dpd_coef_t   [CFG.branches-1:0][CFG.lanes-1:0] out_gain
);

  import kcf_dpd_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------

  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned BRANCHES = CFG.branches;
  localparam int unsigned LAST = ENTRIES - 1;
  localparam int unsigned PRODUCT_W = DIFF_W + FRAC_W + 1;
  localparam int unsigned STAGES = LUT_LAT;
  localparam int unsigned FLIGHT = PEND_STEPS;

  typedef logic signed [COEF_W-1:0] value_t;

  // ---------------------------------------------------------------------------
  // Reference arithmetic
  // ---------------------------------------------------------------------------

  function automatic kcf_dpd_coef_t entry(input logic bank, input int unsigned branch,
                                          input logic [INDEX_W-1:0] index);
    if (index[0]) begin
      return odd[bank][branch][index>>1];
    end
    return even[bank][branch][index>>1];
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
  // Beats in flight
  // ---------------------------------------------------------------------------

  // flight_q[s] is the tag of the beat at stage ENV_LAT + s, up to the last
  // stage of the block. Stage ENV_LAT itself is the envelope tap. The entries
  // read at stage ENV_LAT + 1 are kept beside the beat to its output, and
  // touched_q marks a beat whose bank took a write after its read.
  kcf_dpd_tag_t  [FLIGHT-1:1]                                       flight_q;
  kcf_dpd_tag_t  [FLIGHT-1:0]                                       flight;
  logic          [  STAGES:1]                                       live_q;
  logic          [  STAGES:1][BRANCHES-1:0][LANES-1:0][INDEX_W-1:0] index_q;
  logic          [  STAGES:1][BRANCHES-1:0][LANES-1:0][ FRAC_W-1:0] frac_q;
  kcf_dpd_coef_t [  STAGES:2][BRANCHES-1:0][LANES-1:0]              low_q;
  kcf_dpd_coef_t [  STAGES:2][BRANCHES-1:0][LANES-1:0]              high_q;
  logic          [  STAGES:1]                                       touched_q;
  logic          [  STAGES:1]                                       touched;
  logic                                                             bank_write;

  // A write in this cycle lands in the shadow bank at the clock edge
  assign bank_write = table_write || setting_write;

  always_comb begin
    for (int stage = 1; stage <= STAGES; stage++) begin
      if (step) begin
        touched[stage] = (stage > 1 && touched_q[stage-1])
                         || bank_write && flight[stage-1].bank != active_bank;
      end else begin
        touched[stage] = touched_q[stage] || bank_write && flight[stage].bank != active_bank;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      touched_q <= '0;
    end else begin
      touched_q <= touched;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_q <= '0;
      live_q   <= '0;
      index_q  <= '0;
      frac_q   <= '0;
      low_q    <= '0;
      high_q   <= '0;
    end else if (step) begin
      flight_q  <= {flight_q[FLIGHT-2:1], env_tag};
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
      for (int branch = 0; branch < BRANCHES; branch++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          index_q[1][branch][lane] <= env_pos[branch][lane].index;
          frac_q[1][branch][lane]  <= env_pos[branch][lane].frac;
        end
      end
    end
  end

  assign flight = {flight_q, env_tag};

  /* verilator lint_off SYNCASYNCNET */  // reset also disables the properties

  // ---------------------------------------------------------------------------
  // Bank rule
  // ---------------------------------------------------------------------------

  // A write reaches the shadow bank only, and no beat in flight holds it
  for (genvar stage = 0; stage < FLIGHT; stage++) begin : g_write_bank
    a_write_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
      !(table_write || setting_write) || flight[stage].bank == active_bank);
  end

  // Every output carries its own tag and the settings of its bank
  a_out_tag :
  assert property (@(posedge clk) disable iff (!rst_n) out_tag == flight_q[STAGES]);

  a_out_settings :
  assert property (@(posedge clk) disable iff (!rst_n) out_settings == settings[out_tag.bank]);

  for (genvar branch = 0; branch < BRANCHES; branch++) begin : g_branch
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      kcf_dpd_coef_t low_ref;
      kcf_dpd_coef_t high_ref;

      assign low_ref  = entry(tag_1.bank, branch, index_q[1][branch][lane]);
      assign high_ref = entry(tag_1.bank, branch, upper(index_q[1][branch][lane]));

      // Both entries are read from the beat's bank
      a_read_entries :
      assert property (@(posedge clk) disable iff (!rst_n)
        !live_q[1]
          || low_1[branch][lane] == low_ref && high_1[branch][lane] == high_ref
           && frac_1[branch][lane] == frac_q[1][branch][lane]);

      // -----------------------------------------------------------------------
      // Stage lemmas
      // -----------------------------------------------------------------------

      l_stage_2 :
      assert property (@(posedge clk) disable iff (!rst_n)
        !live_q[2]
          || low_2[branch][lane] == low_q[2][branch][lane]
           && diff_2[branch][lane][0] == difference(
          low_q[2][branch][lane].i, high_q[2][branch][lane].i
      ) && diff_2[branch][lane][1] == difference(
          low_q[2][branch][lane].q, high_q[2][branch][lane].q
      ) && frac_2[branch][lane] == frac_q[2][branch][lane]);

      l_stage_3 :
      assert property (@(posedge clk) disable iff (!rst_n)
        !live_q[3] || low_3[branch][lane] == low_q[3][branch][lane]);

      for (genvar stage = 1; stage <= STAGES; stage++) begin : g_index
        l_index :
        assert property (@(posedge clk) disable iff (!rst_n)
          index_q[stage][branch][lane] <= INDEX_W'(LAST));
      end

      // -----------------------------------------------------------------------
      // Arithmetic, in simulation
      // -----------------------------------------------------------------------

      // The product, the rounding and the held entries against the table hold
      // no bank state of their own, and their multiply and table reads would
      // dominate the proof, so they are checked in simulation only.
`ifndef FORMAL
      a_product :
      assert property (@(posedge clk) disable iff (!rst_n)
        !live_q[3]
          || product_3[branch][lane][0]
             == PRODUCT_W'($signed(
          {1'b0, frac_q[3][branch][lane]}
      ) * difference(
          low_q[3][branch][lane].i, high_q[3][branch][lane].i
      )) && product_3[branch][lane][1] == PRODUCT_W'($signed(
          {1'b0, frac_q[3][branch][lane]}
      ) * difference(
          low_q[3][branch][lane].q, high_q[3][branch][lane].q
      )));

      kcf_dpd_coef_t low_out;
      kcf_dpd_coef_t high_out;

      assign low_out  = entry(out_tag.bank, branch, index_q[STAGES][branch][lane]);
      assign high_out = entry(out_tag.bank, branch, upper(index_q[STAGES][branch][lane]));

      a_out_held :
      assert property (@(posedge clk) disable iff (!rst_n)
        !live_q[STAGES]
          || low_q[STAGES][branch][lane] == low_out && high_q[STAGES][branch][lane] == high_out);

      a_out_gain :
      assert property (@(posedge clk) disable iff (!rst_n)
        !live_q[STAGES]
          || 32'(out_gain[branch][lane].i)
             == interpolate(
          low_out.i, high_out.i, frac_q[STAGES][branch][lane]
      ) && 32'(out_gain[branch][lane].q) == interpolate(
          low_out.q, high_out.q, frac_q[STAGES][branch][lane]
      ));
`endif
    end
  end

  // The bank of every beat keeps the entries it read until the beat leaves
  for (genvar stage = 1; stage <= STAGES; stage++) begin : g_kept
    a_entries_kept :
    assert property (@(posedge clk) disable iff (!rst_n) !live_q[stage] || !touched_q[stage]);
  end

  // ---------------------------------------------------------------------------
  // Tag and pending lemmas
  // ---------------------------------------------------------------------------

  l_tags :
  assert property (@(posedge clk) disable iff (!rst_n)
    tag_1 == flight_q[1] && tag_2 == flight_q[2] && tag_3 == flight_q[3]);

  l_live :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!live_q[2] || live_q[1]) && (!live_q[3] || live_q[2]) && (!live_q[4] || live_q[3]));

  l_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    pending == (pend_count != '0) && 32'(pend_count) <= PEND_STEPS);

  // The steps counted since the swap have filled the stages behind the tap
  // with beats of the bank in force
  for (genvar stage = 0; stage < FLIGHT; stage++) begin : g_flight
    l_flight :
    assert property (@(posedge clk) disable iff (!rst_n)
      flight[stage].bank == active_bank || 32'(stage) + 32'(pend_count) >= PEND_STEPS);
  end

  /* verilator lint_on SYNCASYNCNET */

endmodule
