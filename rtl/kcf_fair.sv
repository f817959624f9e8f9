// =============================================================================
// kcf_fair.sv
// Carrier weights, power reports and per-bank weight records
// =============================================================================

module kcf_fair #(
    parameter kcf_pkg::kcf_cfg_t CFG = kcf_pkg::KCF_CFG
) (
    input logic clk,
    input logic rst_n,
    input logic commit_request,
    input kcf_pkg::kcf_carrier_t [CFG.carriers-1:0] table_active,
    input kcf_pkg::kcf_carrier_t [CFG.carriers-1:0] table_shadow,
    output logic weights_done,
    input logic pass_start,
    input logic pass_bank,
    output logic [1:0][CFG.carriers-1:0][kcf_pkg::WEIGHT_W-1:0] bank_weight,
    input kcf_pkg::kcf_csq_t [CFG.iterations-1:0] csq,
    input kcf_pkg::kcf_fairctl_t fairctl,
    input logic [CFG.slots-1:0][kcf_pkg::ENERGY_W-1:0] slot_energy,
    input logic pwr_valid,
    output logic pwr_ready,
    input kcf_pkg::kcf_pwr_t pwr,
    output logic [CFG.carriers-1:0][kcf_pkg::PWR_W-1:0] car_power,
    output logic [CFG.carriers-1:0][kcf_pkg::EVM_W-1:0] car_evm,
    output logic [CFG.carriers-1:0][kcf_pkg::WEIGHT_W-1:0] car_weight,
    output logic [CFG.carriers-1:0][kcf_pkg::LOGW_W-1:0] car_logw,
    output logic evt_missing_report,
    output logic evt_zero_power,
    output logic evt_sideband_index,
    output logic evt_quiet_window
);

  import kcf_pkg::*;

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------

  localparam int unsigned CARRIERS = CFG.carriers;
  localparam int unsigned CAR_W = $clog2(CARRIERS);

  // ---------------------------------------------------------------------------
  // Normalization
  // ---------------------------------------------------------------------------

  logic [CARRIERS-1:0]               use_mask;
  logic [CARRIERS-1:0]               old_mask;
  logic [CARRIERS-1:0][  LOGW_W-1:0] logw_q;
  logic [CARRIERS-1:0][WEIGHT_W-1:0] weight_q;
  logic                              engine_done;
  logic [CARRIERS-1:0][  LOGW_W-1:0] engine_logw;
  logic [CARRIERS-1:0][WEIGHT_W-1:0] engine_weight;

  always_comb begin
    for (int k = 0; k < CARRIERS; k++) begin
      use_mask[k] = table_shadow[k].enable;
      old_mask[k] = table_active[k].enable;
    end
  end

  kcf_fair_math #(
      .CFG(CFG)
  ) u_math (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (commit_request),
      .use_mask  (use_mask),
      .old_mask  (old_mask),
      .logw_in   (logw_q),
      .done      (engine_done),
      .logw_out  (engine_logw),
      .weight_out(engine_weight)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      logw_q      <= '0;
      weight_q    <= '0;
      bank_weight <= '0;
    end else begin
      if (engine_done) begin
        logw_q   <= engine_logw;
        weight_q <= engine_weight;
      end

      if (pass_start) begin
        bank_weight[pass_bank] <= weight_q;
      end
    end
  end

  assign weights_done = engine_done;
  assign car_weight   = weight_q;
  assign car_logw     = logw_q;

  // ---------------------------------------------------------------------------
  // Power reports
  // ---------------------------------------------------------------------------

  logic pwr_take;
  logic index_valid;

  // Reports are taken in every cycle, and the top masks the ready in reset
  assign pwr_ready   = 1'b1;
  assign pwr_take    = pwr_valid && pwr_ready;
  assign index_valid = (32'(pwr.carrier) < CARRIERS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      car_power          <= '0;
      evt_sideband_index <= 1'b0;
    end else begin
      evt_sideband_index <= pwr_take && !index_valid;
      if (pwr_take && index_valid) begin
        car_power[pwr.carrier[CAR_W-1:0]] <= pwr.power;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Weight update
  // ---------------------------------------------------------------------------

  // The per-window estimate and controller are not part of this release, so the
  // estimates read zero and their events never fire.
  /* verilator lint_off UNUSEDSIGNAL */
  // Inputs of the per-window weight update
  kcf_csq_t     [CFG.iterations-1:0]               unused_csq;
  kcf_fairctl_t                                    unused_fairctl;
  logic         [     CFG.slots-1:0][ENERGY_W-1:0] unused_energy;
  logic                                            unused_last;
  /* verilator lint_on UNUSEDSIGNAL */

  assign unused_csq         = csq;
  assign unused_fairctl     = fairctl;
  assign unused_energy      = slot_energy;
  assign unused_last        = pwr.last;

  assign car_evm            = '0;
  assign evt_missing_report = 1'b0;
  assign evt_zero_power     = 1'b0;
  assign evt_quiet_window   = 1'b0;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_done_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) commit_request |-> !engine_done);

  a_power_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !pwr_take |=> $stable(car_power));
`endif

endmodule
