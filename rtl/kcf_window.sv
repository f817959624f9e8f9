// =============================================================================
// kcf_window.sv
// Window starts, window contexts and bank swaps
// =============================================================================

module kcf_window #(
    parameter kcf_pkg::kcf_cfg_t CFG = kcf_pkg::KCF_CFG
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     en,
    input  logic                                     in_marker,
    output logic                                     in_win,
    output kcf_pkg::kcf_winctx_t  [             1:0] ctx,
    output kcf_pkg::kcf_levels_t  [             1:0] level_ctx,
    input  kcf_pkg::kcf_dpctl_t                      ctl_active,
    input  kcf_pkg::kcf_dpctl_t                      ctl_shadow,
    input  kcf_pkg::kcf_levels_t                     level_active,
    input  kcf_pkg::kcf_levels_t                     level_shadow,
    input  kcf_pkg::kcf_carrier_t [CFG.carriers-1:0] table_shadow,
    output logic                                     shadow_empty,
    input  logic                                     commit_request,
    output logic                                     commit_apply,
    output logic                                     commit_open,
    input  logic                                     pulse_ready,
    input  logic                                     building,
    output logic                                     window_start,
    output logic                                     window_take,
    output logic                                     active_bank,
    output logic                                     bank_valid,
    output logic                                     evt_overrun,
    output logic                                     evt_short_window
);

  import kcf_pkg::*;

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------

  localparam int unsigned COUNT_W = $clog2(WINDOW_MIN + 1);

  typedef enum logic [2:0] {
    CASE_COMMIT_PULSE,
    CASE_COMMIT_EMPTY,
    CASE_PULSE,
    CASE_OVERRUN,
    CASE_KEEP
  } start_case_e;

  // ---------------------------------------------------------------------------
  // Window start
  // ---------------------------------------------------------------------------

  logic [COUNT_W-1:0] beat_count_q;
  logic               win_q;
  logic               start_allowed;
  logic               marker_beat;

  assign start_allowed = (beat_count_q == COUNT_W'(WINDOW_MIN));
  assign marker_beat   = en && in_marker;
  assign window_start  = marker_beat && start_allowed;
  assign in_win        = win_q ^ window_start;

  // Reset leaves the count saturated, so the first marker always starts a window
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_count_q <= COUNT_W'(WINDOW_MIN);
      win_q        <= 1'b0;
    end else if (en) begin
      if (window_start) begin
        beat_count_q <= COUNT_W'(1);
        win_q        <= ~win_q;
      end else if (!start_allowed) begin
        beat_count_q <= beat_count_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Context of the new window
  // ---------------------------------------------------------------------------

  logic        commit_q;
  logic        active_bank_q;
  start_case_e start_case;
  kcf_winctx_t next_ctx;

  always_comb begin
    shadow_empty = 1'b1;
    for (int k = 0; k < CFG.carriers; k++) begin
      if (table_shadow[k].enable) begin
        shadow_empty = 1'b0;
      end
    end
  end

  always_comb begin
    if (commit_q && pulse_ready) begin
      start_case = CASE_COMMIT_PULSE;
    end else if (commit_q && shadow_empty) begin
      start_case = CASE_COMMIT_EMPTY;
    end else if (!commit_q && pulse_ready) begin
      start_case = CASE_PULSE;
    end else if (building) begin
      start_case = CASE_OVERRUN;
    end else begin
      start_case = CASE_KEEP;
    end
  end

  always_comb begin
    next_ctx = ctx[win_q];
    unique case (start_case)
      CASE_COMMIT_PULSE: begin
        next_ctx.enable     = ctl_shadow.enable;
        next_ctx.threshold  = ctl_shadow.threshold;
        next_ctx.guard      = ctl_shadow.guard;
        next_ctx.bank       = ~active_bank_q;
        next_ctx.bank_valid = 1'b1;
      end
      CASE_COMMIT_EMPTY: begin
        next_ctx.enable     = ctl_shadow.enable;
        next_ctx.threshold  = ctl_shadow.threshold;
        next_ctx.guard      = ctl_shadow.guard;
        next_ctx.bank       = active_bank_q;
        next_ctx.bank_valid = 1'b0;
      end
      CASE_PULSE: begin
        next_ctx.enable     = ctl_active.enable;
        next_ctx.threshold  = ctl_active.threshold;
        next_ctx.guard      = ctl_active.guard;
        next_ctx.bank       = ~active_bank_q;
        next_ctx.bank_valid = 1'b1;
      end
      default: begin
      end
    endcase
  end

  // The levels follow the same cases as the rest of the context
  kcf_levels_t next_level;

  always_comb begin
    unique case (start_case)
      CASE_COMMIT_PULSE, CASE_COMMIT_EMPTY: next_level = level_shadow;
      CASE_PULSE: next_level = level_active;
      default: next_level = level_ctx[win_q];
    endcase
  end

  assign window_take = window_start && (start_case inside {CASE_COMMIT_PULSE, CASE_PULSE});
  assign commit_apply = window_start && (start_case inside {CASE_COMMIT_PULSE, CASE_COMMIT_EMPTY});
  assign evt_overrun = window_start && (start_case == CASE_OVERRUN);
  assign evt_short_window = marker_beat && !start_allowed;

  // ---------------------------------------------------------------------------
  // Contexts, bank and commit state
  // ---------------------------------------------------------------------------

  // A commit requested in the cycle of a window start counts from the next start
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx           <= '0;
      level_ctx     <= '0;
      active_bank_q <= 1'b0;
      commit_q      <= 1'b0;
    end else begin
      if (window_start) begin
        ctx[~win_q]       <= next_ctx;
        level_ctx[~win_q] <= next_level;
      end

      if (window_take) begin
        active_bank_q <= ~active_bank_q;
      end

      if (commit_apply) begin
        commit_q <= 1'b0;
      end else if (commit_request) begin
        commit_q <= 1'b1;
      end
    end
  end

  assign commit_open = commit_q;
  assign active_bank = active_bank_q;
  assign bank_valid  = ctx[win_q].bank_valid;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_request_idle :
  assert property (@(posedge clk) disable iff (!rst_n) commit_request |-> !commit_q);

  a_apply_pending :
  assert property (@(posedge clk) disable iff (!rst_n) commit_apply |-> commit_q);

  a_ready_not_building :
  assert property (@(posedge clk) disable iff (!rst_n) !(pulse_ready && building));

  a_valid_bank_active :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctx[win_q].bank_valid |-> ctx[win_q].bank == active_bank_q);

  a_parity_toggle :
  assert property (@(posedge clk) disable iff (!rst_n) window_start |=> win_q != $past(win_q));
`endif

endmodule
