// =============================================================================
// kcf_dpd_align.sv
// Capture alignment engine, lag search and sequencing
// =============================================================================

module kcf_dpd_align
  import kcf_dpd_pkg::*;
#(
    parameter kcf_dpd_cfg_t CFG      = KCF_DPD_CFG,
    parameter type          rd_req_t = kcf_dpd_cap_rd_req_t,
    parameter type          rd_rsp_t = kcf_dpd_cap_rd_rsp_t
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  kcf_dpd_align_cfg_t    cfg,
    /* verilator lint_off UNUSEDSIGNAL */  // only the delay and gain compose with a result
    input  kcf_dpd_cap_cfg_t      cap_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  start,
    output kcf_dpd_align_status_t status,
    output kcf_dpd_write_back_t   write_back,
    output logic                  clear_valid,
    output rd_req_t               rd_req,
    input  rd_rsp_t               rd_rsp
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------

  localparam int unsigned L = CFG.lanes;
  localparam int unsigned LANE_SHIFT = $clog2(L);
  localparam int unsigned LAGS = 8 / L;
  localparam int unsigned AHEAD = (L == 2) ? 2 : 7;
  localparam int unsigned PHASE_W = (L > 1) ? $clog2(L) : 1;
  localparam int unsigned SUM_W = 45;
  localparam int unsigned SEG_START = 1536;
  localparam int unsigned SEARCH_SLOTS = SEGMENT / L + AHEAD;
  localparam int unsigned FULL_SLOTS = CAP_SAMPLES / L + AHEAD;
  localparam int unsigned SLOT_W = $clog2(FULL_SLOTS + 1);
  localparam int unsigned ADDR_W = CAP_BEAT_ADDR_W;
  localparam int unsigned POS_W = CAP_ADDR_W + 2;  // signed sample positions
  localparam int unsigned LEFT_W = LAG_COUNT_W + 1;

  // Fixed waits for the peak decision and the post-processing keep the run
  // length independent of the data.
  localparam int unsigned PEAK_CYCLES = 40;
  localparam int unsigned POST_CYCLES = 560;
  localparam int unsigned WAIT_W = $clog2(POST_CYCLES + 1);

  localparam int unsigned EXP_W = 6;
  localparam int unsigned UMANT_W = 17;
  localparam int unsigned KEY_W = 2 * UMANT_W + 1;

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  typedef enum logic [2:0] {
    S_IDLE,
    S_SETUP,
    S_SEARCH,
    S_PEAK,
    S_FULL,
    S_POST,
    S_DONE
  } state_e;

  state_e                                  state_q;
  logic signed           [      LAG_W-1:0] first_lag_q;
  logic                  [LAG_COUNT_W-1:0] lag_count_q;
  logic                                    write_back_on_q;
  logic                  [   METRIC_W-1:0] floor_q;
  logic                  [     SLOT_W-1:0] slot_q;
  logic                                    half_q;
  logic                  [     LEFT_W-1:0] lags_left_q;
  logic                  [     ADDR_W-1:0] tx_addr_q;
  logic                  [     ADDR_W-1:0] obs_addr_q;
  logic                  [     ADDR_W-1:0] base_q;
  logic                  [    PHASE_W-1:0] phase_q;
  logic                  [     WAIT_W-1:0] wait_q;
  logic signed           [      POS_W-1:0] obs_first_q;
  logic signed           [      POS_W-1:0] obs_last_q;
  logic signed           [      LAG_W-1:0] peak_q;
  logic                                    edge_q;
  logic                                    post_seen_q;

  logic                                    requesting;
  logic                                    full_pass;
  logic                  [     SLOT_W-1:0] slots;
  logic                                    slot_end;
  logic                                    pass_end;
  logic signed           [      POS_W-1:0] search_origin;
  logic signed           [      POS_W-1:0] full_origin;
  logic signed           [      POS_W-1:0] peak_pos;

  logic                                    post_done;
  kcf_dpd_align_result_t                   post_result;
  kcf_dpd_write_back_t                     post_write_back;

  assign full_pass     = (state_q == S_FULL);
  assign requesting    = (state_q == S_SEARCH) || full_pass;
  assign slots         = full_pass ? SLOT_W'(FULL_SLOTS) : SLOT_W'(SEARCH_SLOTS);
  assign slot_end      = half_q;
  assign pass_end      = slot_end && (slot_q == slots - 1'b1);

  // First transmit sample of a pass, n_s - t_lo - K + 1
  assign search_origin = POS_W'(SEG_START + 1 - LAGS) - POS_W'(first_lag_q);
  assign peak_pos      = POS_W'(peak_q);
  assign full_origin   = POS_W'(2 - LAGS) - peak_pos;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q         <= S_IDLE;
      first_lag_q     <= '0;
      lag_count_q     <= '0;
      write_back_on_q <= 1'b0;
      floor_q         <= '0;
      slot_q          <= '0;
      half_q          <= 1'b0;
      lags_left_q     <= '0;
      tx_addr_q       <= '0;
      obs_addr_q      <= '0;
      base_q          <= '0;
      phase_q         <= '0;
      wait_q          <= '0;
      obs_first_q     <= '0;
      obs_last_q      <= '0;
    end else begin
      unique case (state_q)
        S_IDLE: begin
          if (start) begin
            first_lag_q     <= cfg.lag_first;
            lag_count_q     <= cfg.lag_count;
            write_back_on_q <= cfg.write_back;
            floor_q         <= cfg.floor;
            state_q         <= S_SETUP;
          end
        end

        S_SETUP: begin
          base_q      <= ADDR_W'(search_origin >>> LANE_SHIFT);
          tx_addr_q   <= ADDR_W'(search_origin >>> LANE_SHIFT);
          phase_q     <= PHASE_W'(search_origin) & PHASE_W'(L - 1);
          obs_addr_q  <= ADDR_W'(SEG_START / L);
          lags_left_q <= LEFT_W'(lag_count_q);
          slot_q      <= '0;
          half_q      <= 1'b0;
          state_q     <= S_SEARCH;
        end

        // Passes over the captures, one beat request per cycle
        S_SEARCH, S_FULL: begin
          half_q <= !half_q;
          if (!half_q) begin
            tx_addr_q <= tx_addr_q + 1'b1;
          end else if (slot_q >= SLOT_W'(AHEAD)) begin
            obs_addr_q <= obs_addr_q + 1'b1;
          end
          if (slot_end) slot_q <= slot_q + 1'b1;
          if (pass_end) begin
            slot_q <= '0;
            if (full_pass) begin
              wait_q  <= '0;
              state_q <= S_POST;
            end else if (lags_left_q > LEFT_W'(LAGS)) begin
              lags_left_q <= lags_left_q - LEFT_W'(LAGS);
              base_q      <= base_q - ADDR_W'(LAGS / L);
              tx_addr_q   <= base_q - ADDR_W'(LAGS / L);
              obs_addr_q  <= ADDR_W'(SEG_START / L);
            end else begin
              wait_q  <= '0;
              state_q <= S_PEAK;
            end
          end
        end

        // Peak decision, then the full-length pass
        S_PEAK: begin
          wait_q <= wait_q + 1'b1;
          if (wait_q == WAIT_W'(PEAK_CYCLES - 1)) begin
            if (edge_q) begin
              state_q <= S_DONE;
            end else begin
              tx_addr_q <= ADDR_W'(full_origin >>> LANE_SHIFT);
              phase_q <= PHASE_W'(full_origin) & PHASE_W'(L - 1);
              obs_addr_q <= '0;
              obs_first_q <= (peak_pos < 0) ? '0 : peak_pos + 1'b1;
              obs_last_q  <= (peak_pos > 0) ? POS_W'(CAP_SAMPLES - 1) :
                                              POS_W'(CAP_SAMPLES - 2) + peak_pos;
              slot_q <= '0;
              half_q <= 1'b0;
              state_q <= S_FULL;
            end
          end
        end

        S_POST: begin
          wait_q <= wait_q + 1'b1;
          if (wait_q == WAIT_W'(POST_CYCLES - 1)) state_q <= S_DONE;
        end

        S_DONE: state_q <= S_IDLE;

        default: state_q <= S_IDLE;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Requests and their tags
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic               valid;
    logic               is_obs;
    logic               first;
    logic               last;
    logic               full;
    logic [L-1:0]       mask;
    logic [PHASE_W-1:0] phase;
  } tag_t;

  tag_t                    tag_now;
  tag_t                    tag_q      [RD_LAT];
  logic signed [POS_W-1:0] sample_pos;

  always_comb begin
    tag_now        = '0;
    tag_now.valid  = requesting && (!half_q || slot_q >= SLOT_W'(AHEAD));
    tag_now.is_obs = half_q;
    tag_now.first  = half_q && (slot_q == SLOT_W'(AHEAD));
    tag_now.last   = pass_end;
    tag_now.full   = full_pass;
    tag_now.phase  = phase_q;
    for (int l = 0; l < L; l++) begin
      sample_pos = (POS_W'(obs_addr_q) << LANE_SHIFT) + POS_W'(l);
      tag_now.mask[l] = !full_pass || (sample_pos >= obs_first_q && sample_pos <= obs_last_q);
    end
  end

  always_comb begin
    rd_req       = '0;
    rd_req.valid = tag_now.valid;
    rd_req.addr  = half_q ? obs_addr_q : tx_addr_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int d = 0; d < RD_LAT; d++) tag_q[d] <= '0;
    end else begin
      tag_q[0] <= tag_now;
      for (int d = 1; d < RD_LAT; d++) tag_q[d] <= tag_q[d-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Correlator
  // ---------------------------------------------------------------------------

  logic                    hold_valid;
  logic signed [SUM_W-1:0] hold_re    [LAGS];
  logic signed [SUM_W-1:0] hold_im    [LAGS];

  kcf_dpd_corr #(
      .CFG  (CFG),
      .SUM_W(SUM_W)
  ) u_corr (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (tag_q[RD_LAT-1].valid),
      .in_is_obs (tag_q[RD_LAT-1].is_obs),
      .in_first  (tag_q[RD_LAT-1].first),
      .in_last   (tag_q[RD_LAT-1].last),
      .in_full   (tag_q[RD_LAT-1].full),
      .in_mask   (tag_q[RD_LAT-1].mask),
      .in_phase  (tag_q[RD_LAT-1].phase),
      .in_tx     (rd_rsp.tx),
      .in_obs    (rd_rsp.obs),
      .hold_valid(hold_valid),
      .hold_re   (hold_re),
      .hold_im   (hold_im)
  );

  // ---------------------------------------------------------------------------
  // Peak search on the segment sums
  // ---------------------------------------------------------------------------

  logic                           scan_active_q;
  logic        [$clog2(LAGS)-1:0] scan_index_q;
  logic signed [         LAG_W:0] scan_lag_q;
  logic        [      LEFT_W-1:0] scan_left_q;

  logic                           key_valid_q   [6];
  logic signed [         LAG_W:0] key_lag_q     [6];
  logic signed [       SUM_W-1:0] key_re_q;
  logic signed [       SUM_W-1:0] key_im_q;
  logic        [       SUM_W-1:0] key_re_mag_q;
  logic        [       SUM_W-1:0] key_im_mag_q;
  logic        [       SUM_W-1:0] key_re_mag2_q;
  logic        [       SUM_W-1:0] key_im_mag2_q;
  logic        [       EXP_W-1:0] key_exp_q     [4];
  logic        [     UMANT_W-1:0] key_a_q;
  logic        [     UMANT_W-1:0] key_b_q;
  logic        [   2*UMANT_W-1:0] key_a2_q;
  logic        [   2*UMANT_W-1:0] key_b2_q;
  logic        [       KEY_W-1:0] key_q;

  logic                           best_any_q;
  logic        [       EXP_W-1:0] best_exp_q;
  logic        [       KEY_W-1:0] best_key_q;
  logic signed [         LAG_W:0] best_lag_q;
  logic                           greater;

  function automatic logic [EXP_W-1:0] norm_shift(input logic [SUM_W-1:0] value);
    int bits;
    bits = 0;
    for (int i = 0; i < SUM_W; i++) begin
      if (value[i]) bits = i + 1;
    end
    return (bits > UMANT_W) ? EXP_W'(bits - UMANT_W) : '0;
  endfunction

  // Keys are 4^e P with P below 2^35 and, for e > 0, at least 2^32, so an
  // exponent two above the other always wins.
  always_comb begin
    logic [KEY_W+1:0] new_key;
    logic [KEY_W+1:0] old_key;
    new_key = (KEY_W + 2)'(key_q);
    old_key = (KEY_W + 2)'(best_key_q);
    if (!best_any_q) greater = 1'b1;
    else if (key_exp_q[3] >= best_exp_q + EXP_W'(2)) greater = 1'b1;
    else if (key_exp_q[3] == best_exp_q + EXP_W'(1)) greater = (new_key << 2) > old_key;
    else if (key_exp_q[3] == best_exp_q) greater = new_key > old_key;
    else if (key_exp_q[3] + EXP_W'(1) == best_exp_q) greater = new_key > (old_key << 2);
    else greater = 1'b0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_active_q <= 1'b0;
      scan_index_q  <= '0;
      scan_lag_q    <= '0;
      scan_left_q   <= '0;
      for (int d = 0; d < 6; d++) begin
        key_valid_q[d] <= 1'b0;
        key_lag_q[d]   <= '0;
      end
      for (int d = 0; d < 4; d++) key_exp_q[d] <= '0;
      key_re_q      <= '0;
      key_im_q      <= '0;
      key_re_mag_q  <= '0;
      key_im_mag_q  <= '0;
      key_re_mag2_q <= '0;
      key_im_mag2_q <= '0;
      key_a_q       <= '0;
      key_b_q       <= '0;
      key_a2_q      <= '0;
      key_b2_q      <= '0;
      key_q         <= '0;
      best_any_q    <= 1'b0;
      best_exp_q    <= '0;
      best_key_q    <= '0;
      best_lag_q    <= '0;
    end else begin
      if (state_q == S_SETUP) begin
        scan_lag_q  <= (LAG_W + 1)'(first_lag_q);
        scan_left_q <= LEFT_W'(lag_count_q);
        best_any_q  <= 1'b0;
      end

      // Lags of a finished pass, one per cycle
      if (hold_valid && (state_q == S_SEARCH || state_q == S_PEAK)) begin
        scan_active_q <= 1'b1;
        scan_index_q  <= '0;
      end else if (scan_active_q) begin
        scan_index_q <= scan_index_q + 1'b1;
        if (scan_index_q == $clog2(LAGS)'(LAGS - 1)) scan_active_q <= 1'b0;
      end

      key_valid_q[0] <= scan_active_q && scan_left_q != '0;
      key_lag_q[0]   <= scan_lag_q;
      key_re_q       <= hold_re[scan_index_q];
      key_im_q       <= hold_im[scan_index_q];
      if (scan_active_q && scan_left_q != '0) begin
        scan_lag_q  <= scan_lag_q + 1'b1;
        scan_left_q <= scan_left_q - 1'b1;
      end

      for (int d = 1; d < 6; d++) begin
        key_valid_q[d] <= key_valid_q[d-1];
        key_lag_q[d]   <= key_lag_q[d-1];
      end

      // Magnitudes, scale, mantissas, squares, key
      key_re_mag_q  <= key_re_q[SUM_W-1] ? SUM_W'(-key_re_q) : SUM_W'(key_re_q);
      key_im_mag_q  <= key_im_q[SUM_W-1] ? SUM_W'(-key_im_q) : SUM_W'(key_im_q);
      key_exp_q[0]  <= norm_shift(key_re_mag_q | key_im_mag_q);
      key_re_mag2_q <= key_re_mag_q;
      key_im_mag2_q <= key_im_mag_q;
      key_a_q       <= UMANT_W'(key_re_mag2_q >> key_exp_q[0]);
      key_b_q       <= UMANT_W'(key_im_mag2_q >> key_exp_q[0]);
      key_a2_q      <= key_a_q * key_a_q;
      key_b2_q      <= key_b_q * key_b_q;
      key_q         <= KEY_W'(key_a2_q) + KEY_W'(key_b2_q);
      for (int d = 1; d < 4; d++) key_exp_q[d] <= key_exp_q[d-1];

      // Strictly greater replaces, so the lowest lag wins a tie
      if (key_valid_q[5] && greater) begin
        best_any_q <= 1'b1;
        best_exp_q <= key_exp_q[3];
        best_key_q <= key_q;
        best_lag_q <= key_lag_q[5];
      end
    end
  end

  assign peak_q = LAG_W'(best_lag_q);
  assign edge_q = (best_lag_q == (LAG_W + 1)'(first_lag_q)) ||
                  (best_lag_q == (LAG_W + 1)'(first_lag_q) + (LAG_W + 1)'(lag_count_q) - 1'b1);

  // ---------------------------------------------------------------------------
  // Post-processing
  // ---------------------------------------------------------------------------

  kcf_dpd_align_post #(
      .CFG  (CFG),
      .SUM_W(SUM_W)
  ) u_post (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (hold_valid && (state_q == S_FULL || state_q == S_POST)),
      .minus_re     (hold_re[0]),
      .minus_im     (hold_im[0]),
      .zero_re      (hold_re[1]),
      .zero_im      (hold_im[1]),
      .plus_re      (hold_re[2]),
      .plus_im      (hold_im[2]),
      .energy_obs   (hold_re[3]),
      .energy_tx    (hold_im[3]),
      .peak         (peak_q),
      .write_back_on(write_back_on_q),
      .metric_floor (floor_q),
      .cap_delay    (cap_cfg.idelay),
      .cap_fraction (cap_cfg.fdelay),
      .cap_gain     (cap_cfg.gain),
      .done         (post_done),
      .result       (post_result),
      .write_back   (post_write_back)
  );

  // ---------------------------------------------------------------------------
  // Status and write-back
  // ---------------------------------------------------------------------------

  logic finishing;

  assign finishing = (state_q == S_POST && wait_q == WAIT_W'(POST_CYCLES - 1)) ||
                     (state_q == S_PEAK && wait_q == WAIT_W'(PEAK_CYCLES - 1) && edge_q);

  kcf_dpd_align_result_t result_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_q    <= '0;
      write_back  <= '0;
      clear_valid <= 1'b0;
      post_seen_q <= 1'b0;
    end else begin
      write_back.valid <= 1'b0;
      clear_valid      <= 1'b0;
      if (state_q == S_SETUP) post_seen_q <= 1'b0;
      if (post_done) post_seen_q <= 1'b1;
      if (finishing) begin
        if (state_q == S_PEAK) begin
          result_q           <= '0;
          result_q.lag       <= peak_q;
          result_q.not_found <= 1'b1;
        end else begin
          result_q    <= post_result;
          write_back  <= post_write_back;
          clear_valid <= post_write_back.valid;
        end
      end
    end
  end

  always_comb begin
    status        = '0;
    status.busy   = (state_q != S_IDLE);
    status.done   = (state_q == S_DONE);
    status.result = result_q;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // reset also disables the assertions
  a_range_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
    start && state_q == S_IDLE |->
      cfg.lag_count >= LAG_COUNT_W'(3) && cfg.lag_count <= LAG_COUNT_W'(LAGS_MAX) &&
      $signed(
      {cfg.lag_first[LAG_W-1], cfg.lag_first}
  ) + $signed(
      {1'b0, cfg.lag_count}
  ) <= 1024);

  a_response_in_step :
  assert property (@(posedge clk) disable iff (!rst_n) tag_q[RD_LAT-1].valid |-> rd_rsp.valid);

  a_no_stray_response :
  assert property (@(posedge clk) disable iff (!rst_n)
    status.busy && rd_rsp.valid |-> tag_q[RD_LAT-1].valid);

  a_post_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) finishing && state_q == S_POST |-> post_seen_q);

  a_write_back_with_clear :
  assert property (@(posedge clk) disable iff (!rst_n) write_back.valid == clear_valid);

  a_write_back_on_done :
  assert property (@(posedge clk) disable iff (!rst_n) write_back.valid |-> status.done);

  a_no_request_idle :
  assert property (@(posedge clk) disable iff (!rst_n) rd_req.valid |-> status.busy);

  a_capture_settings_held :
  assert property (@(posedge clk) disable iff (!rst_n) status.busy |-> $stable(cap_cfg));

  a_scan_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
    state_q == S_PEAK && wait_q == WAIT_W'(PEAK_CYCLES - 1) |->
      !scan_active_q && !key_valid_q[0] && !key_valid_q[5]);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
