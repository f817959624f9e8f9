// =============================================================================
// kcf_fair.sv
// Carrier weight loop, power reports and per-bank records
// =============================================================================

module kcf_fair #(
    parameter kcf_pkg::kcf_cfg_t CFG = kcf_pkg::KCF_CFG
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
  localparam int unsigned ITERS = CFG.iterations;
  localparam int unsigned SLOT_BITS = $clog2(CFG.slots);
  localparam int unsigned S_W = 48;
  localparam int unsigned LEN_W = 24;

  localparam int unsigned ITER_LAT = iteration_lat(CFG);
  localparam int unsigned START_LAT = detect_lat(CFG) + ALLOC_LAT + EXCESS_LAT;

  // A window's correction sum is complete this many enables after the next
  // window starts. The count replaces a watch on the last iteration's window
  // tag, which is meaningful only on beats that carry a start.
  localparam int unsigned S_DELAY = (ITERS - 1) * ITER_LAT + START_LAT;
  localparam int unsigned TRACK_W = $clog2(S_DELAY + 2);

  localparam int unsigned DEADLINE = 1024;
  localparam int unsigned SINCE_W = $clog2(DEADLINE + 2);

  if (S_DELAY >= WINDOW_MIN) begin : g_delay_check
    $error("kcf_fair: a window must be complete before the next one starts");
  end

  // ---------------------------------------------------------------------------
  // Correction sums per window parity
  // ---------------------------------------------------------------------------

  logic [1:0][ITERS-1:0][CSQ_W-1:0] term_q;
  logic [1:0][  S_W-1:0]            sum;
  logic [1:0]                       settled;
  logic                             capture;
  logic                             ended_q;

  // Each parity takes only the starts of its own windows. The terms are
  // registered on every cycle and are zero while the pipeline holds, so a sum
  // is complete a fixed number of cycles after its last enable.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      term_q <= '0;
    end else begin
      for (int p = 0; p < 2; p++) begin
        for (int i = 0; i < ITERS; i++) begin
          term_q[p][i] <= (en && csq[i].valid && csq[i].win == 1'(p)) ? csq[i].csq : '0;
        end
      end
    end
  end

  for (genvar p = 0; p < 2; p++) begin : g_sum
    kcf_fair_acc #(
        .CFG   (CFG),
        .WIDTH (S_W),
        .TERMS (ITERS),
        .TERM_W(CSQ_W)
    ) u_acc (
        .clk    (clk),
        .rst_n  (rst_n),
        .clear  (capture && ended_q == 1'(p)),
        .terms  (term_q[p]),
        .sum    (sum[p]),
        .settled(settled[p])
    );
  end

  // ---------------------------------------------------------------------------
  // Window ends and lengths
  // ---------------------------------------------------------------------------

  logic [TRACK_W-1:0]            track_q;
  logic [        2:0]            fire_q;
  logic [        1:0][LEN_W-1:0] length_q;
  logic                          fire;

  assign fire    = en && (track_q == TRACK_W'(S_DELAY));
  assign capture = fire_q[2];

  // Reset leaves the tracker idle, so the window before the first marker ends
  // without a capture.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_q  <= TRACK_W'(S_DELAY + 1);
      ended_q  <= 1'b0;
      fire_q   <= '0;
      length_q <= '0;
    end else begin
      fire_q <= {fire_q[1:0], fire};
      if (en) begin
        if (window_start) begin
          track_q          <= TRACK_W'(1);
          ended_q          <= ~in_win;
          length_q[in_win] <= LEN_W'(1);
        end else begin
          if (track_q <= TRACK_W'(S_DELAY)) begin
            track_q <= track_q + 1'b1;
          end
          if (length_q[in_win] != '1) begin
            length_q[in_win] <= length_q[in_win] + 1'b1;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Bank records and the record of the measured window
  // ---------------------------------------------------------------------------

  logic         [CARRIERS-1:0][  LOGW_W-1:0]               logw_q;
  logic         [CARRIERS-1:0][WEIGHT_W-1:0]               weight_q;

  logic         [         1:0][CARRIERS-1:0]               bank_enable_q;
  logic         [         1:0][CARRIERS-1:0][ENERGY_W-1:0] bank_energy_q;
  logic         [         1:0][CARRIERS-1:0][BUDGET_W-1:0] bank_budget_q;

  kcf_carrier_t [CARRIERS-1:0]                             source;

  // Same table choice as the pass that starts here
  assign source = commit_open ? table_shadow : table_active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_enable_q <= '0;
      bank_weight   <= '0;
      bank_energy_q <= '0;
      bank_budget_q <= '0;
    end else if (pass_start) begin
      for (int k = 0; k < CARRIERS; k++) begin
        bank_enable_q[pass_bank][k] <= source[k].enable;
        bank_weight[pass_bank][k]   <= weight_q[k];
        bank_energy_q[pass_bank][k] <= slot_energy[source[k].slot[SLOT_BITS-1:0]];
        bank_budget_q[pass_bank][k] <= source[k].budget;
      end
    end
  end

  // A pass into the measured bank can start before the update reads it, so
  // the record is copied when the correction sum is complete.
  logic                              measured_q;
  logic [     S_W-1:0]               hold_sum_q;
  logic [   LEN_W-1:0]               hold_length_q;
  logic [CARRIERS-1:0]               hold_enable_q;
  logic [CARRIERS-1:0][WEIGHT_W-1:0] hold_weight_q;
  logic [CARRIERS-1:0][ENERGY_W-1:0] hold_energy_q;
  logic [CARRIERS-1:0][BUDGET_W-1:0] hold_budget_q;
  logic                              sum_ready_q;
  logic                              pair;
  logic                              capture_bank;

  assign capture_bank = ctx[ended_q].bank;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      measured_q    <= 1'b0;
      hold_sum_q    <= '0;
      hold_length_q <= '0;
      hold_enable_q <= '0;
      hold_weight_q <= '0;
      hold_energy_q <= '0;
      hold_budget_q <= '0;
      sum_ready_q   <= 1'b0;
    end else begin
      if (capture) begin
        measured_q    <= ctx[ended_q].bank_valid && ctx[ended_q].enable;
        hold_sum_q    <= sum[ended_q];
        hold_length_q <= length_q[ended_q];
        hold_enable_q <= bank_enable_q[capture_bank];
        hold_weight_q <= bank_weight[capture_bank];
        hold_energy_q <= bank_energy_q[capture_bank];
        hold_budget_q <= bank_budget_q[capture_bank];
      end

      if (en && window_start) begin
        sum_ready_q <= 1'b0;
      end else if (capture) begin
        sum_ready_q <= 1'b1;
      end else if (pair) begin
        sum_ready_q <= 1'b0;
      end
    end
  end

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
  logic zero_power;
  logic pending_q;
  logic loop_busy;
  logic math_live_q;
  logic idle;
  logic start_update;
  logic update_full;

  assign decided = after_q || got_q;
  assign present = after_q ? closed_q : got_q;
  assign pair    = sum_ready_q && decided;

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
    end else begin
      evt_missing_report <= pair && measured_q && !present;
      evt_quiet_window   <= pair && measured_q && present && hold_sum_q == '0;
      evt_zero_power     <= pair && measured_q && present && zero_power;

      if (en && window_start) begin
        pending_q <= 1'b0;
      end else if (pair && measured_q && present && hold_sum_q != '0) begin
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
      .S_W  (S_W),
      .LEN_W(LEN_W)
  ) u_loop (
      .clk         (clk),
      .rst_n       (rst_n),
      .start_update(start_update),
      .start_commit(commit_request),
      .correction  (hold_sum_q),
      .beats       (hold_length_q),
      .rec_enable  (hold_enable_q),
      .rec_weight  (hold_weight_q),
      .rec_energy  (hold_energy_q),
      .rec_budget  (hold_budget_q),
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
  assert property (@(posedge clk) disable iff (!rst_n) capture |-> !sum_ready_q);

  a_window_complete :
  assert property (@(posedge clk) disable iff (!rst_n) capture |-> !(en && window_start));

  a_update_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start_update |-> !loop_busy && !math_live_q);

  a_request_not_commit :
  assert property (@(posedge clk) disable iff (!rst_n) update_request |-> !commit_open);

  // The parity tag of every start matches the window being summed
  a_sum_parity :
  assert property (@(posedge clk) disable iff (!rst_n) capture |-> term_q[ended_q] == '0);

  a_sum_settled :
  assert property (@(posedge clk) disable iff (!rst_n) capture |-> settled[ended_q]);
`endif

endmodule
