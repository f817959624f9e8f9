// =============================================================================
// kcf_dpd_lut_tb.sv
// Envelope tap register in front of kcf_dpd_lut
// =============================================================================

module kcf_dpd_lut_tb #(
    parameter kcf_dpd_pkg::kcf_dpd_cfg_t CFG = kcf_dpd_pkg::KCF_DPD_CFG
) (
    input  logic                                                               clk,
    input  logic                                                               rst_n,
    input  logic                                                               step,
    input  logic                                                               bypass,
    input  kcf_dpd_pkg::kcf_dpd_pos_t        [CFG.branches-1:0][CFG.lanes-1:0] pos,
    input  kcf_dpd_pkg::kcf_dpd_lut_req_t                                      lut_req,
    output kcf_dpd_pkg::kcf_dpd_lut_out_t                                      lut_out,
    output logic                                                               active_bank,
    output kcf_dpd_pkg::kcf_dpd_settings_t                                     active_settings,
    output kcf_dpd_pkg::kcf_dpd_lut_rsp_t                                      lut_rsp,
    output kcf_dpd_pkg::kcf_dpd_lut_status_t                                   lut_status,
    output logic                                                               swap_done
);

  import kcf_dpd_pkg::*;

  // ---------------------------------------------------------------------------
  // Envelope tap
  // ---------------------------------------------------------------------------

  // Tagged with the bank in force at the step, as kcf_dpd_env does
  kcf_dpd_env_t env_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      env_q <= '0;
    end else if (step) begin
      env_q.tag.bank   <= active_bank;
      env_q.tag.bypass <= bypass;
      env_q.pos        <= pos;
    end
  end

  // ---------------------------------------------------------------------------
  // Unit under test
  // ---------------------------------------------------------------------------

  kcf_dpd_lut #(
      .CFG(CFG)
  ) u_lut (
      .clk            (clk),
      .rst_n          (rst_n),
      .step           (step),
      .env_in         (env_q),
      .lut_out        (lut_out),
      .active_bank    (active_bank),
      .active_settings(active_settings),
      .lut_req        (lut_req),
      .lut_rsp        (lut_rsp),
      .lut_status     (lut_status),
      .swap_done      (swap_done)
  );

endmodule
