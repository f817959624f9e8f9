// =============================================================================
// kcf_dpd_corr.sv
// Capture correlator with four complex multipliers
// =============================================================================

module kcf_dpd_corr
  import kcf_dpd_pkg::*;
#(
    parameter  kcf_dpd_cfg_t CFG     = KCF_DPD_CFG,
    parameter  int unsigned  SUM_W   = 45,
    localparam int unsigned  LAGS    = 8 / CFG.lanes,
    localparam int unsigned  PHASE_W = (CFG.lanes > 1) ? $clog2(CFG.lanes) : 1
) (
    input  logic                          clk,
    input  logic                          rst_n,
    // Capture beat and the tag of its request
    input  logic                          in_valid,
    input  logic                          in_is_obs,
    input  logic                          in_first,
    input  logic                          in_last,
    input  logic                          in_full,
    input  logic          [CFG.lanes-1:0] in_mask,
    input  logic          [  PHASE_W-1:0] in_phase,
    input  kcf_dpd_beat_t                 in_tx,
    input  kcf_dpd_beat_t                 in_obs,
    // Sums of the last pass
    output logic                          hold_valid,
    output logic signed   [    SUM_W-1:0] hold_re   [LAGS],
    output logic signed   [    SUM_W-1:0] hold_im   [LAGS]
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------

  localparam int unsigned L = CFG.lanes;
  localparam int unsigned AHEAD = (L == 2) ? 2 : 7;
  localparam int unsigned WINDOW = (AHEAD + 1) * L;
  localparam int unsigned UNITS = 4;
  localparam int unsigned ACC_IDX_W = $clog2(LAGS);
  localparam int unsigned IDX_W = $clog2(WINDOW);
  localparam int unsigned MUL_W = 2 * SAMPLE_W;
  localparam int unsigned PAIR_W = MUL_W + 1;
  localparam int unsigned LOW_W = 24;
  localparam int unsigned HIGH_W = SUM_W - LOW_W;

  // ---------------------------------------------------------------------------
  // Response register
  // ---------------------------------------------------------------------------

  logic                        resp_valid_q;
  logic                        resp_is_obs_q;
  logic                        resp_first_q;
  logic                        resp_last_q;
  logic                        resp_full_q;
  logic          [      L-1:0] resp_mask_q;
  logic          [PHASE_W-1:0] resp_phase_q;
  kcf_dpd_beat_t               resp_tx_q;
  kcf_dpd_beat_t               resp_obs_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resp_valid_q  <= 1'b0;
      resp_is_obs_q <= 1'b0;
      resp_first_q  <= 1'b0;
      resp_last_q   <= 1'b0;
      resp_full_q   <= 1'b0;
      resp_mask_q   <= '0;
      resp_phase_q  <= '0;
      resp_tx_q     <= '0;
      resp_obs_q    <= '0;
    end else begin
      resp_valid_q  <= in_valid;
      resp_is_obs_q <= in_is_obs;
      resp_first_q  <= in_first;
      resp_last_q   <= in_last;
      resp_full_q   <= in_full;
      resp_mask_q   <= in_mask;
      resp_phase_q  <= in_phase;
      if (in_valid) begin
        resp_tx_q  <= in_tx;
        resp_obs_q <= in_obs;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Transmit window and snapshot
  // ---------------------------------------------------------------------------

  // window_q[0] is the oldest sample
  kcf_dpd_iq_t                 window_q     [WINDOW];
  kcf_dpd_iq_t                 snap_win_q   [WINDOW];
  kcf_dpd_beat_t               snap_obs_q;
  logic                        snap_new_q;
  logic                        snap_first_q;
  logic                        snap_last_q;
  logic                        snap_full_q;
  logic          [      L-1:0] snap_mask_q;
  logic          [PHASE_W-1:0] snap_phase_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < WINDOW; i++) begin
        window_q[i]   <= '0;
        snap_win_q[i] <= '0;
      end
      snap_obs_q   <= '0;
      snap_new_q   <= 1'b0;
      snap_first_q <= 1'b0;
      snap_last_q  <= 1'b0;
      snap_full_q  <= 1'b0;
      snap_mask_q  <= '0;
      snap_phase_q <= '0;
    end else begin
      snap_new_q <= resp_valid_q && resp_is_obs_q;

      if (resp_valid_q && !resp_is_obs_q) begin
        for (int i = 0; i < WINDOW - L; i++) window_q[i] <= window_q[i+L];
        for (int l = 0; l < L; l++) window_q[WINDOW-L+l] <= resp_tx_q[l];
      end

      if (resp_valid_q && resp_is_obs_q) begin
        for (int i = 0; i < WINDOW; i++) snap_win_q[i] <= window_q[i];
        snap_obs_q   <= resp_obs_q;
        snap_first_q <= resp_first_q;
        snap_last_q  <= resp_last_q;
        snap_full_q  <= resp_full_q;
        snap_mask_q  <= resp_mask_q;
        snap_phase_q <= resp_phase_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Operand selection, two groups per observation beat
  // ---------------------------------------------------------------------------

  // Large build: group g is lane g, unit u is lag u. Small build: group g
  // holds lags 4g to 4g + 3 of the one lane. In a full-length pass unit 3
  // forms the two energies at lag 1 instead of a fourth correlation.
  logic                       group_q;
  logic                       op_valid_q;
  logic                       op_group_q;
  logic                       op_first_q;
  logic                       op_last_q;
  logic                       op_use_q;
  logic                       op_energy_q;
  logic signed [SAMPLE_W-1:0] op_a_q       [UNITS] [4];
  logic signed [SAMPLE_W-1:0] op_b_q       [UNITS] [4];
  logic                       group_active;
  logic                       group_now;
  kcf_dpd_iq_t                obs_sample;
  kcf_dpd_iq_t                tx_sample    [UNITS];
  logic                       lane_use;
  logic        [   IDX_W-1:0] tx_index     [UNITS];

  assign group_active = snap_new_q || group_q;
  assign group_now    = group_q;

  always_comb begin
    int lane;
    int lag;
    lane       = (L == 2) ? int'(group_now) : 0;
    obs_sample = snap_obs_q[lane];
    lane_use   = snap_full_q ? (snap_mask_q[lane] && (L == 2 || !group_now)) : 1'b1;
    for (int u = 0; u < UNITS; u++) begin
      lag = (L == 2) ? u : 4 * int'(group_now) + u;
      if (snap_full_q && u == UNITS - 1) lag = 1;
      tx_index[u]  = IDX_W'(int'(snap_phase_q) + lane + LAGS - 1 - lag);
      tx_sample[u] = snap_win_q[tx_index[u]];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_q     <= 1'b0;
      op_valid_q  <= 1'b0;
      op_group_q  <= 1'b0;
      op_first_q  <= 1'b0;
      op_last_q   <= 1'b0;
      op_use_q    <= 1'b0;
      op_energy_q <= 1'b0;
      for (int u = 0; u < UNITS; u++) begin
        for (int m = 0; m < 4; m++) begin
          op_a_q[u][m] <= '0;
          op_b_q[u][m] <= '0;
        end
      end
    end else begin
      group_q    <= snap_new_q;
      op_valid_q <= group_active;
      if (group_active) begin
        op_group_q  <= group_now;
        op_first_q  <= snap_first_q;
        op_last_q   <= snap_last_q && group_now;
        op_use_q    <= lane_use;
        op_energy_q <= snap_full_q;
        for (int u = 0; u < UNITS; u++) begin
          if (snap_full_q && u == UNITS - 1) begin
            op_a_q[u][0] <= obs_sample.i;
            op_b_q[u][0] <= obs_sample.i;
            op_a_q[u][1] <= obs_sample.q;
            op_b_q[u][1] <= obs_sample.q;
            op_a_q[u][2] <= tx_sample[u].i;
            op_b_q[u][2] <= tx_sample[u].i;
            op_a_q[u][3] <= tx_sample[u].q;
            op_b_q[u][3] <= tx_sample[u].q;
          end else begin
            op_a_q[u][0] <= obs_sample.i;
            op_b_q[u][0] <= tx_sample[u].i;
            op_a_q[u][1] <= obs_sample.q;
            op_b_q[u][1] <= tx_sample[u].q;
            op_a_q[u][2] <= obs_sample.q;
            op_b_q[u][2] <= tx_sample[u].i;
            op_a_q[u][3] <= obs_sample.i;
            op_b_q[u][3] <= tx_sample[u].q;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Products
  // ---------------------------------------------------------------------------

  logic                    mul_valid_q;
  logic                    mul_group_q;
  logic                    mul_first_q;
  logic                    mul_last_q;
  logic                    mul_use_q;
  logic                    mul_energy_q;
  logic signed [MUL_W-1:0] mul_q        [UNITS][4];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mul_valid_q  <= 1'b0;
      mul_group_q  <= 1'b0;
      mul_first_q  <= 1'b0;
      mul_last_q   <= 1'b0;
      mul_use_q    <= 1'b0;
      mul_energy_q <= 1'b0;
      for (int u = 0; u < UNITS; u++) begin
        for (int m = 0; m < 4; m++) mul_q[u][m] <= '0;
      end
    end else begin
      mul_valid_q  <= op_valid_q;
      mul_group_q  <= op_group_q;
      mul_first_q  <= op_first_q;
      mul_last_q   <= op_last_q;
      mul_use_q    <= op_use_q;
      mul_energy_q <= op_energy_q;
      for (int u = 0; u < UNITS; u++) begin
        for (int m = 0; m < 4; m++) mul_q[u][m] <= op_a_q[u][m] * op_b_q[u][m];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Complex sums
  // ---------------------------------------------------------------------------

  logic                     pair_valid_q;
  logic                     pair_group_q;
  logic                     pair_first_q;
  logic                     pair_last_q;
  logic                     pair_use_q;
  logic signed [PAIR_W-1:0] pair_re_q    [UNITS];
  logic signed [PAIR_W-1:0] pair_im_q    [UNITS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_valid_q <= 1'b0;
      pair_group_q <= 1'b0;
      pair_first_q <= 1'b0;
      pair_last_q  <= 1'b0;
      pair_use_q   <= 1'b0;
      for (int u = 0; u < UNITS; u++) begin
        pair_re_q[u] <= '0;
        pair_im_q[u] <= '0;
      end
    end else begin
      pair_valid_q <= mul_valid_q;
      pair_group_q <= mul_group_q;
      pair_first_q <= mul_first_q;
      pair_last_q  <= mul_last_q;
      pair_use_q   <= mul_use_q;
      for (int u = 0; u < UNITS; u++) begin
        pair_re_q[u] <= PAIR_W'(mul_q[u][0]) + PAIR_W'(mul_q[u][1]);
        if (mul_energy_q && u == UNITS - 1) begin
          pair_im_q[u] <= PAIR_W'(mul_q[u][2]) + PAIR_W'(mul_q[u][3]);
        end else begin
          pair_im_q[u] <= PAIR_W'(mul_q[u][2]) - PAIR_W'(mul_q[u][3]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Accumulators, low and high parts with a registered carry
  // ---------------------------------------------------------------------------

  logic        [ LOW_W-1:0] acc_re_low_q  [LAGS];
  logic signed [HIGH_W-1:0] acc_re_high_q [LAGS];
  logic                     acc_re_carry_q[LAGS];
  logic        [ LOW_W-1:0] acc_im_low_q  [LAGS];
  logic signed [HIGH_W-1:0] acc_im_high_q [LAGS];
  logic                     acc_im_carry_q[LAGS];
  logic                     last_q;

  function automatic logic [HIGH_W-1:0] pair_high(input logic signed [PAIR_W-1:0] value);
    return HIGH_W'(value >>> LOW_W);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < LAGS; k++) begin
        acc_re_low_q[k]   <= '0;
        acc_re_high_q[k]  <= '0;
        acc_re_carry_q[k] <= 1'b0;
        acc_im_low_q[k]   <= '0;
        acc_im_high_q[k]  <= '0;
        acc_im_carry_q[k] <= 1'b0;
      end
      last_q <= 1'b0;
    end else begin
      last_q <= pair_valid_q && pair_last_q;
      if (pair_valid_q) begin
        for (int u = 0; u < UNITS; u++) begin
          logic [ACC_IDX_W-1:0] k;
          logic [LOW_W:0] re_low;
          logic [LOW_W:0] im_low;
          logic [LOW_W-1:0] re_add_low;
          logic [LOW_W-1:0] im_add_low;
          logic [HIGH_W-1:0] re_add_high;
          logic [HIGH_W-1:0] im_add_high;
          logic [HIGH_W-1:0] re_base;
          logic [HIGH_W-1:0] im_base;
          k           = ACC_IDX_W'((L == 2) ? u : 4 * int'(pair_group_q) + u);
          re_add_low  = pair_use_q ? pair_re_q[u][LOW_W-1:0] : '0;
          im_add_low  = pair_use_q ? pair_im_q[u][LOW_W-1:0] : '0;
          re_add_high = pair_use_q ? pair_high(pair_re_q[u]) : '0;
          im_add_high = pair_use_q ? pair_high(pair_im_q[u]) : '0;
          // The small build's first group loads lags 0 to 3 and its second
          // group lags 4 to 7, so both start a sum on the first beat.
          if (pair_first_q && (L == 1 || !pair_group_q)) begin
            re_low  = {1'b0, re_add_low};
            im_low  = {1'b0, im_add_low};
            re_base = '0;
            im_base = '0;
          end else begin
            re_low  = {1'b0, acc_re_low_q[k]} + {1'b0, re_add_low};
            im_low  = {1'b0, acc_im_low_q[k]} + {1'b0, im_add_low};
            re_base = acc_re_high_q[k] + HIGH_W'(acc_re_carry_q[k]);
            im_base = acc_im_high_q[k] + HIGH_W'(acc_im_carry_q[k]);
          end
          acc_re_low_q[k]   <= re_low[LOW_W-1:0];
          acc_im_low_q[k]   <= im_low[LOW_W-1:0];
          acc_re_carry_q[k] <= re_low[LOW_W];
          acc_im_carry_q[k] <= im_low[LOW_W];
          acc_re_high_q[k]  <= re_base + re_add_high;
          acc_im_high_q[k]  <= im_base + im_add_high;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Hold registers
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid <= 1'b0;
      for (int k = 0; k < LAGS; k++) begin
        hold_re[k] <= '0;
        hold_im[k] <= '0;
      end
    end else begin
      hold_valid <= last_q;
      if (last_q) begin
        for (int k = 0; k < LAGS; k++) begin
          hold_re[k] <= {acc_re_high_q[k] + HIGH_W'(acc_re_carry_q[k]), acc_re_low_q[k]};
          hold_im[k] <= {acc_im_high_q[k] + HIGH_W'(acc_im_carry_q[k]), acc_im_low_q[k]};
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // reset also disables the assertions
  // Observation beats come at most every second cycle
  a_obs_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) snap_new_q |-> !(resp_valid_q && resp_is_obs_q));

  a_group_order :
  assert property (@(posedge clk) disable iff (!rst_n) snap_new_q |=> group_q);

  a_index_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    group_active |-> 32'(tx_index[0]) < WINDOW && 32'(tx_index[UNITS-1]) < WINDOW);

  // A pass ends before the next one starts a sum
  a_last_before_first :
  assert property (@(posedge clk) disable iff (!rst_n) last_q |-> !(pair_valid_q && pair_first_q));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
