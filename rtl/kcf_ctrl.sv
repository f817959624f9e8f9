// =============================================================================
// kcf_ctrl.sv
// Window control, pulse synthesis and carrier weights
// =============================================================================

module kcf_ctrl #(
    parameter kcf_pkg::kcf_cfg_t CFG         = kcf_pkg::KCF_CFG,
    parameter type               proto_req_t = kcf_pkg::kcf_proto_req_t,
    parameter type               proto_rsp_t = kcf_pkg::kcf_proto_rsp_t,
    parameter type               pulse_wr_t  = kcf_pkg::kcf_pulse_wr_t,
    parameter type               band_sums_t = kcf_pkg::kcf_band_sums_t
) (
    input  logic                                                               clk,
    input  logic                                                               rst_n,
    input  logic                                                               en,
    input  logic                                                               in_marker,
    output logic                                                               in_win,
    output kcf_pkg::kcf_winctx_t  [                1:0]                        ctx,
    output kcf_pkg::kcf_levels_t  [                1:0]                        level_ctx,
    input  logic                  [ CFG.iterations-1:0][                  1:0] bank_busy,
    output pulse_wr_t                                                          pulse_wr,
    input  kcf_pkg::kcf_inject_t                                               inject,
    input  band_sums_t                                                         band_sums,
    input  logic                                                               pwr_valid,
    output logic                                                               pwr_ready,
    input  kcf_pkg::kcf_pwr_t                                                  pwr,
    input  kcf_pkg::kcf_dpctl_t                                                ctl_active,
    input  kcf_pkg::kcf_dpctl_t                                                ctl_shadow,
    input  kcf_pkg::kcf_levels_t                                               level_active,
    input  kcf_pkg::kcf_levels_t                                               level_shadow,
    input  kcf_pkg::kcf_carrier_t [   CFG.carriers-1:0]                        table_active,
    input  kcf_pkg::kcf_carrier_t [   CFG.carriers-1:0]                        table_shadow,
    input  kcf_pkg::kcf_fairctl_t                                              fairctl,
    input  logic                  [      CFG.slots-1:0][kcf_pkg::ENERGY_W-1:0] slot_energy,
    input  logic                                                               commit_pending,
    input  logic                                                               commit_request,
    output logic                                                               commit_apply,
    input  proto_req_t                                                         proto_req,
    output proto_rsp_t                                                         proto_rsp,
    output logic                  [      CFG.slots-1:0]                        slots_in_use,
    output logic                                                               bank_valid,
    output logic                                                               active_bank,
    output logic                                                               building,
    output logic                                                               pulse_ready,
    output logic                  [kcf_pkg::COEF_W-1:0]                        center_i,
    output logic                  [kcf_pkg::COEF_W-1:0]                        center_q,
    output logic                  [   CFG.carriers-1:0][   kcf_pkg::PWR_W-1:0] car_power,
    output logic                  [   CFG.carriers-1:0][   kcf_pkg::EVM_W-1:0] car_evm,
    output logic                  [   CFG.carriers-1:0][kcf_pkg::WEIGHT_W-1:0] car_weight,
    output logic                  [   CFG.carriers-1:0][  kcf_pkg::LOGW_W-1:0] car_logw,
    output logic                                                               evt_overrun,
    output logic                                                               evt_missing_report,
    output logic                                                               evt_zero_power,
    output logic                                                               evt_sideband_index,
    output logic                                                               evt_short_window,
    output logic                                                               evt_quiet_window,
    output logic                                                               evt_empty_band
);

  import kcf_pkg::*;

  // ---------------------------------------------------------------------------
  // Shared terms
  // ---------------------------------------------------------------------------

  logic                                       shadow_empty;
  logic                                       commit_open;
  logic                                       window_start;
  logic                                       window_take;
  logic                                       weights_done;
  logic                                       pass_start;
  logic                                       pass_bank;
  logic                                       update_request;
  logic [1:0]                                 busy_q;
  logic                                       bank_free;

  logic [1:0][CFG.carriers-1:0][WEIGHT_W-1:0] bank_weight;

  logic [1:0]                                 busy_any;

  always_comb begin
    busy_any = '0;
    for (int i = 0; i < CFG.iterations; i++) begin
      busy_any = busy_any | bank_busy[i];
    end
  end

  // Bank holds come from every iteration, so they are registered once here
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= '0;
    end else begin
      busy_q <= busy_any;
    end
  end

  // The window at the pipeline input always uses the active bank, never the
  // target, so only the holds of the iterations decide.
  assign bank_free = !busy_q[pass_bank];

  // ---------------------------------------------------------------------------
  // Units
  // ---------------------------------------------------------------------------

  kcf_window #(
      .CFG(CFG)
  ) u_window (
      .clk             (clk),
      .rst_n           (rst_n),
      .en              (en),
      .in_marker       (in_marker),
      .in_win          (in_win),
      .ctx             (ctx),
      .level_ctx       (level_ctx),
      .ctl_active      (ctl_active),
      .ctl_shadow      (ctl_shadow),
      .level_active    (level_active),
      .level_shadow    (level_shadow),
      .table_shadow    (table_shadow),
      .shadow_empty    (shadow_empty),
      .commit_request  (commit_request),
      .commit_apply    (commit_apply),
      .commit_open     (commit_open),
      .pulse_ready     (pulse_ready),
      .building        (building),
      .window_start    (window_start),
      .window_take     (window_take),
      .active_bank     (active_bank),
      .bank_valid      (bank_valid),
      .evt_overrun     (evt_overrun),
      .evt_short_window(evt_short_window)
  );

  kcf_synth #(
      .CFG        (CFG),
      .proto_req_t(proto_req_t),
      .proto_rsp_t(proto_rsp_t),
      .pulse_wr_t (pulse_wr_t)
  ) u_synth (
      .clk           (clk),
      .rst_n         (rst_n),
      .commit_request(commit_request),
      .update_request(update_request),
      .commit_open   (commit_open),
      .shadow_empty  (shadow_empty),
      .table_active  (table_active),
      .table_shadow  (table_shadow),
      .weights_done  (weights_done),
      .bank_weight   (bank_weight),
      .pass_start    (pass_start),
      .pass_bank     (pass_bank),
      .window_start  (window_start),
      .window_take   (window_take),
      .active_bank   (active_bank),
      .bank_free     (bank_free),
      .proto_req     (proto_req),
      .proto_rsp     (proto_rsp),
      .slots_in_use  (slots_in_use),
      .pulse_wr      (pulse_wr),
      .building      (building),
      .pulse_ready   (pulse_ready),
      .center_i      (center_i),
      .center_q      (center_q)
  );

  kcf_fair #(
      .CFG        (CFG),
      .band_sums_t(band_sums_t)
  ) u_fair (
      .clk               (clk),
      .rst_n             (rst_n),
      .en                (en),
      .in_win            (in_win),
      .window_start      (window_start),
      .ctx               (ctx),
      .commit_request    (commit_request),
      .commit_open       (commit_open),
      .table_active      (table_active),
      .table_shadow      (table_shadow),
      .update_request    (update_request),
      .weights_done      (weights_done),
      .pass_start        (pass_start),
      .pass_bank         (pass_bank),
      .bank_weight       (bank_weight),
      .inject            (inject),
      .band_sums         (band_sums),
      .fairctl           (fairctl),
      .slot_energy       (slot_energy),
      .pwr_valid         (pwr_valid),
      .pwr_ready         (pwr_ready),
      .pwr               (pwr),
      .car_power         (car_power),
      .car_evm           (car_evm),
      .car_weight        (car_weight),
      .car_logw          (car_logw),
      .evt_missing_report(evt_missing_report),
      .evt_zero_power    (evt_zero_power),
      .evt_sideband_index(evt_sideband_index),
      .evt_quiet_window  (evt_quiet_window),
      .evt_empty_band    (evt_empty_band)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_commit_bit :
  assert property (@(posedge clk) disable iff (!rst_n) commit_apply |-> commit_pending);

  a_commit_tracked :
  assert property (@(posedge clk) disable iff (!rst_n) commit_open |-> commit_pending);
`endif

endmodule
