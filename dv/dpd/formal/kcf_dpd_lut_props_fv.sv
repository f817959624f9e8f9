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
    input logic active_bank,
    input logic pending,
    input logic [$clog2(kcf_dpd_pkg::PEND_STEPS+1)-1:0] pend_count,
    input logic table_write,
    input logic write_bank,
    input logic setting_write,

    // Settings of both banks
    input kcf_dpd_pkg::kcf_dpd_branch_t [1:0][CFG.branches-1:0] settings,

    // Tags of the interpolation stages
    input kcf_dpd_pkg::kcf_dpd_tag_t tag_1,
    input kcf_dpd_pkg::kcf_dpd_tag_t tag_2,
    input kcf_dpd_pkg::kcf_dpd_tag_t tag_3,

    // Output
    input kcf_dpd_pkg::kcf_dpd_tag_t                       out_tag,
    input kcf_dpd_pkg::kcf_dpd_branch_t [CFG.branches-1:0] out_settings
);

  import kcf_dpd_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------

  localparam int unsigned STAGES = LUT_LAT;
  localparam int unsigned FLIGHT = PEND_STEPS;

  // ---------------------------------------------------------------------------
  // Beats in flight
  // ---------------------------------------------------------------------------

  // flight_q[s] is the tag of the beat at stage ENV_LAT + s, up to the last
  // stage of the block. Stage ENV_LAT itself is the envelope tap. touched_q
  // marks a beat in the unit whose bank took a write after its read.
  kcf_dpd_tag_t [FLIGHT-1:1] flight_q;
  kcf_dpd_tag_t [FLIGHT-1:0] flight;
  logic         [  STAGES:1] live_q;
  logic         [  STAGES:1] touched_q;
  logic         [  STAGES:1] touched;
  logic         [  STAGES:0] flight_written;
  logic                      bank_write;

  // A write in this cycle lands at the clock edge, a table write in the bank
  // that the unit gives it and a setting write in the shadow bank
  assign bank_write = table_write || setting_write;

  always_comb begin
    for (int stage = 0; stage <= STAGES; stage++) begin
      flight_written[stage] = table_write && flight[stage].bank == write_bank
                              || setting_write && flight[stage].bank != active_bank;
    end
  end

  always_comb begin
    for (int stage = 1; stage <= STAGES; stage++) begin
      if (step) begin
        touched[stage] = (stage > 1 && touched_q[stage-1]) || flight_written[stage-1];
      end else begin
        touched[stage] = touched_q[stage] || flight_written[stage];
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
    end else if (step) begin
      flight_q <= {flight_q[FLIGHT-2:1], env_tag};
      live_q   <= {live_q[STAGES-1:1], 1'b1};
    end
  end

  assign flight = {flight_q, env_tag};

  /* verilator lint_off SYNCASYNCNET */  // reset also disables the properties

  // ---------------------------------------------------------------------------
  // Bank rule
  // ---------------------------------------------------------------------------

  // A write reaches the shadow bank only, and no beat in flight holds it
  a_write_shadow :
  assert property (@(posedge clk) disable iff (!rst_n) !table_write || write_bank != active_bank);

  for (genvar stage = 0; stage < FLIGHT; stage++) begin : g_write_bank
    a_write_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
      !bank_write || flight[stage].bank == active_bank);
  end

  // Every output carries its own tag and the settings of its bank
  a_out_tag :
  assert property (@(posedge clk) disable iff (!rst_n) out_tag == flight_q[STAGES]);

  a_out_settings :
  assert property (@(posedge clk) disable iff (!rst_n) out_settings == settings[out_tag.bank]);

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
