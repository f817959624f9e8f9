// =============================================================================
// kcf_fair.sv
// Carrier weight loop, power reports and per-bank records
// =============================================================================

module kcf_fair #(
    parameter kcf_pkg::kcf_cfg_t CFG         = kcf_pkg::KCF_CFG,
    parameter type               band_sums_t = kcf_pkg::kcf_band_sums_t
) (
    input logic clk,
    input logic rst_n,
    input logic en,
    input logic in_win,
    input logic window_start,
    input kcf_pkg::kcf_winctx_t [1:0] ctx,
    input logic commit_request,
    input logic commit_open,
    input kcf_pkg::kcf_carrier_t [CFG.carriers-1:0] table_active,
    input kcf_pkg::kcf_carrier_t [CFG.carriers-1:0] table_shadow,
    output logic update_request,
    output logic weights_done,
    input logic pass_start,
    input logic pass_bank,
    output logic [1:0][CFG.carriers-1:0][kcf_pkg::WEIGHT_W-1:0] bank_weight,
    input kcf_pkg::kcf_inject_t inject,
    input band_sums_t band_sums,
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
    output logic evt_quiet_window,
    output logic evt_empty_band
);

  import kcf_pkg::*;

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------

  localparam int unsigned CARRIERS = CFG.carriers;
  localparam int unsigned CAR_W = $clog2(CARRIERS);
  localparam int unsigned D_W = 58;
  localparam int unsigned LEN_W = 24;

  localparam int unsigned DEADLINE = 1024;
  localparam int unsigned SINCE_W = $clog2(DEADLINE + 2);

  // The injected energy of a window is captured a few cycles after enable
  // block_lat of the next window.
  if (block_lat(CFG) + 8 >= WINDOW_MIN) begin : g_delay_check
    $error("kcf_fair: a window must be complete before the next one starts");
  end

  // ---------------------------------------------------------------------------
  // Injected energy and window lengths
  // ---------------------------------------------------------------------------

  // The first output beat of a window restarts the sum and takes the total of
  // the window before, pending carries included.
  logic [D_W-1:0] injected;
  logic           capture_q;
  logic           ended_q;

  kcf_fair_acc #(
      .CFG   (CFG),
      .WIDTH (D_W),
      .TERMS (1),
      .TERM_W(INJECT_W)
  ) u_injected (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(inject.start),
      .take (inject.start),
      .terms(inject.energy),
      .sum  (injected)
  );

  logic [1:0][LEN_W-1:0] length_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ended_q  <= 1'b0;
      length_q <= '0;
    end else if (en) begin
      if (window_start) begin
        ended_q          <= ~in_win;
        length_q[in_win] <= LEN_W'(1);
      end else if (length_q[in_win] != '1) begin
        length_q[in_win] <= length_q[in_win] + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Bank records and the record of the measured window
  // ---------------------------------------------------------------------------

  logic         [CARRIERS-1:0][  LOGW_W-1:0]               logw_q;
  logic         [CARRIERS-1:0][WEIGHT_W-1:0]               weight_q;

  logic         [         1:0][CARRIERS-1:0]               bank_enable_q;
  logic         [         1:0][CARRIERS-1:0][BUDGET_W-1:0] bank_budget_q;

  kcf_carrier_t [CARRIERS-1:0]                             source;

  // Same table choice as the pass that starts here
  assign source = commit_open ? table_shadow : table_active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_enable_q <= '0;
      bank_weight   <= '0;
      bank_budget_q <= '0;
    end else if (pass_start) begin
      for (int k = 0; k < CARRIERS; k++) begin
        bank_enable_q[pass_bank][k] <= source[k].enable;
        bank_weight[pass_bank][k]   <= weight_q[k];
        bank_budget_q[pass_bank][k] <= source[k].budget;
      end
    end
  end

  // The record is copied when the window ends. Its bank is still in use then,
  // while a pass may rewrite it before the injected energy is complete. The
  // captured sum itself is the held D.
  logic                              measured_q;
  logic [   LEN_W-1:0]               hold_length_q;
  logic [CARRIERS-1:0]               hold_enable_q;
  logic [CARRIERS-1:0][BUDGET_W-1:0] hold_budget_q;
  logic                              sum_ready_q;
  logic                              band_known_q;
  logic                              band_done;
  logic                              band_known;
  logic                              pair;
  logic                              ended_bank;

  assign ended_bank = ctx[~in_win].bank;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      measured_q    <= 1'b0;
      hold_length_q <= '0;
      hold_enable_q <= '0;
      hold_budget_q <= '0;
      capture_q     <= 1'b0;
      sum_ready_q   <= 1'b0;
      band_known_q  <= 1'b0;
    end else begin
      if (en && window_start) begin
        hold_enable_q <= bank_enable_q[ended_bank];
        hold_budget_q <= bank_budget_q[ended_bank];
      end

      capture_q <= inject.start;
      if (inject.start) begin
        measured_q    <= ctx[ended_q].bank_valid && ctx[ended_q].enable;
        hold_length_q <= length_q[ended_q];
      end

      if (en && window_start) begin
        sum_ready_q <= 1'b0;
      end else if (capture_q) begin
        sum_ready_q <= 1'b1;
      end else if (pair) begin
        sum_ready_q <= 1'b0;
      end

      if (en && window_start) begin
        band_known_q <= 1'b0;
      end else if (band_done) begin
        band_known_q <= 1'b1;
      end
    end
  end

  // The band sums of the ended window stay on the port until the next done,
  // which comes only after the next window start has dropped any update.
  assign band_done  = band_sums.done && band_sums.win == ended_q;
  assign band_known = band_known_q || band_done;

  // ---------------------------------------------------------------------------
  // Power reports
  // ---------------------------------------------------------------------------

  logic                           pwr_take;
  logic                           index_valid;
  logic                           report_end;
  logic [CARRIERS-1:0][PWR_W-1:0] power_next;
  logic [CARRIERS-1:0][PWR_W-1:0] snapshot_q;
  logic [ SINCE_W-1:0]            since_q;
  logic                           deadline;
  logic                           after_q;
  logic                           got_q;
  logic                           closed_q;

  // Reports are taken in every cycle, and the top masks the ready in reset
  assign pwr_ready   = 1'b1;
  assign pwr_take    = pwr_valid && pwr_ready;
  assign index_valid = (32'(pwr.carrier) < CARRIERS);
  assign report_end  = pwr_take && pwr.last;
  assign deadline    = (since_q == SINCE_W'(DEADLINE));

  always_comb begin
    power_next = car_power;
    if (pwr_take && index_valid) begin
      power_next[pwr.carrier[CAR_W-1:0]] = pwr.power;
    end
  end

  // The first report that ends after one deadline and up to the next belongs
  // to the window that ended between them.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      car_power          <= '0;
      snapshot_q         <= '0;
      evt_sideband_index <= 1'b0;
      since_q            <= SINCE_W'(DEADLINE + 1);
      after_q            <= 1'b1;
      got_q              <= 1'b0;
      closed_q           <= 1'b0;
    end else begin
      car_power          <= power_next;
      evt_sideband_index <= pwr_take && !index_valid;

      if (report_end && !got_q) begin
        snapshot_q <= power_next;
      end

      if (deadline) begin
        closed_q <= got_q || report_end;
        got_q    <= 1'b0;
      end else if (report_end) begin
        got_q <= 1'b1;
      end

      if (en && window_start) begin
        since_q <= SINCE_W'(1);
        after_q <= 1'b0;
      end else begin
        if (since_q <= SINCE_W'(DEADLINE)) begin
          since_q <= since_q + 1'b1;
        end
        if (deadline) begin
          after_q <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Update decision
  // ---------------------------------------------------------------------------

  logic decided;
  logic present;
  logic quiet;
  logic zero_power;
  logic pending_q;
  logic loop_busy;
  logic math_live_q;
  logic idle;
  logic start_update;
  logic update_full;

  assign decided = after_q || got_q;
  assign present = after_q ? closed_q : got_q;
  assign pair    = sum_ready_q && band_known && decided;
  assign quiet   = injected == '0 || band_sums.total == '0;

  always_comb begin
    zero_power = 1'b0;
    for (int k = 0; k < CARRIERS; k++) begin
      if (table_active[k].enable && snapshot_q[k] == '0) begin
        zero_power = 1'b1;
      end
    end
  end

  assign idle         = !loop_busy && !math_live_q;
  assign start_update = pending_q && idle && !commit_request;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q          <= 1'b0;
      evt_missing_report <= 1'b0;
      evt_quiet_window   <= 1'b0;
      evt_zero_power     <= 1'b0;
      evt_empty_band     <= 1'b0;
    end else begin
      evt_missing_report <= pair && measured_q && !present;
      evt_quiet_window   <= pair && measured_q && present && quiet;
      evt_zero_power     <= pair && measured_q && present && zero_power;
      evt_empty_band     <= pair && measured_q && present && band_sums.empty != '0;

      if (en && window_start) begin
        pending_q <= 1'b0;
      end else if (pair && measured_q && present && !quiet) begin
        pending_q <= 1'b1;
      end else if (start_update) begin
        pending_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Weight programs
  // ---------------------------------------------------------------------------

  logic                            evm_write;
  logic [CARRIERS-1:0]             evm_mask;
  logic [CARRIERS-1:0][ EVM_W-1:0] evm;
  logic                            loop_done;
  logic                            loop_norm;
  logic [CARRIERS-1:0][LOGW_W-1:0] loop_logw;
  logic [CARRIERS-1:0]             loop_use;
  logic [CARRIERS-1:0]             loop_old;

  kcf_fair_loop #(
      .CFG  (CFG),
      .D_W  (D_W),
      .LEN_W(LEN_W)
  ) u_loop (
      .clk         (clk),
      .rst_n       (rst_n),
      .start_update(start_update),
      .start_commit(commit_request),
      .injected    (injected),
      .beats       (hold_length_q),
      .rec_enable  (hold_enable_q),
      .rec_budget  (hold_budget_q),
      .band_total  (band_sums.total),
      .band_energy (band_sums.band),
      .power       (snapshot_q),
      .table_active(table_active),
      .table_shadow(table_shadow),
      .slot_energy (slot_energy),
      .commit_open (commit_open),
      .fairctl     (fairctl),
      .logw        (logw_q),
      .busy        (loop_busy),
      .update_full (update_full),
      .evm_write   (evm_write),
      .evm_mask    (evm_mask),
      .evm         (evm),
      .done        (loop_done),
      .norm        (loop_norm),
      .logw_out    (loop_logw),
      .use_mask    (loop_use),
      .old_mask    (loop_old)
  );

  assign update_request = start_update && update_full;

  // ---------------------------------------------------------------------------
  // Normalization
  // ---------------------------------------------------------------------------

  logic                              math_start;
  logic                              engine_done;
  logic                              engine_take;
  logic [CARRIERS-1:0][  LOGW_W-1:0] engine_logw;
  logic [CARRIERS-1:0][WEIGHT_W-1:0] engine_weight;

  assign math_start  = loop_done && loop_norm && !commit_request;
  assign engine_take = engine_done && math_live_q && !commit_request;

  kcf_fair_math #(
      .CFG(CFG)
  ) u_math (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (math_start),
      .use_mask  (loop_use),
      .old_mask  (loop_old),
      .logw_in   (loop_logw),
      .done      (engine_done),
      .logw_out  (engine_logw),
      .weight_out(engine_weight)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      math_live_q <= 1'b0;
      logw_q      <= '0;
      weight_q    <= '0;
      car_evm     <= '0;
    end else begin
      if (commit_request || engine_done) begin
        math_live_q <= 1'b0;
      end else if (math_start) begin
        math_live_q <= 1'b1;
      end

      if (engine_take) begin
        logw_q   <= engine_logw;
        weight_q <= engine_weight;
      end

      if (evm_write && !commit_request) begin
        for (int k = 0; k < CARRIERS; k++) begin
          if (evm_mask[k]) begin
            car_evm[k] <= evm[k];
          end
        end
      end
    end
  end

  assign weights_done = engine_take;
  assign car_weight   = weight_q;
  assign car_logw     = logw_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_always_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pwr_ready);

  a_power_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !pwr_take |=> $stable(car_power));

  a_capture_once :
  assert property (@(posedge clk) disable iff (!rst_n) capture_q |-> !sum_ready_q);

  a_window_complete :
  assert property (@(posedge clk) disable iff (!rst_n) capture_q |-> !(en && window_start));

  a_update_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start_update |-> !loop_busy && !math_live_q);

  a_sums_held :
  assert property (@(posedge clk) disable iff (!rst_n) band_sums.done |-> !pending_q);

  a_request_not_commit :
  assert property (@(posedge clk) disable iff (!rst_n) update_request |-> !commit_open);
`endif

endmodule
