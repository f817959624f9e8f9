// =============================================================================
// kcf_stats.sv
// Per-window peak and residual statistics
// =============================================================================

module kcf_stats #(
    parameter kcf_pkg::kcf_cfg_t CFG     = kcf_pkg::KCF_CFG,
    parameter int unsigned       COUNT_W = 32
) (
    input  logic                                                     clk,
    input  logic                                                     rst_n,
    input  logic                                                     en,
    input  kcf_pkg::kcf_peak_evt_t [CFG.iterations-1:0]              peak_evt,
    input  kcf_pkg::kcf_over_evt_t                                   over_evt,
    input  logic                                                     out_win,
    input  logic                                                     clear,
    output logic                   [CFG.iterations-1:0][COUNT_W-1:0] accepted_last,
    output logic                   [CFG.iterations-1:0][COUNT_W-1:0] merged_last,
    output logic                   [CFG.iterations-1:0][COUNT_W-1:0] dropped_last,
    output logic                   [CFG.iterations-1:0][COUNT_W-1:0] accepted_total,
    output logic                   [CFG.iterations-1:0][COUNT_W-1:0] merged_total,
    output logic                   [CFG.iterations-1:0][COUNT_W-1:0] dropped_total,
    output logic                   [       COUNT_W-1:0]              residual_last,
    output logic                   [       COUNT_W-1:0]              residual_total,
    output logic                   [       COUNT_W-1:0]              window_count
);

  import kcf_pkg::*;

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------

  localparam int unsigned ITERATIONS = CFG.iterations;

  typedef logic [COUNT_W-1:0] count_t;

  function automatic count_t saturating_add(count_t base, count_t step);
    logic [COUNT_W:0] sum;
    sum = {1'b0, base} + {1'b0, step};
    return sum[COUNT_W] ? '1 : sum[COUNT_W-1:0];
  endfunction

  typedef struct packed {
    count_t accepted;
    count_t merged;
    count_t dropped;
  } peak_count_t;

  // Adds the events of one beat when they belong to the window of this parity
  function automatic peak_count_t add_peaks(peak_count_t count, kcf_peak_evt_t evt, logic parity);
    peak_count_t sum;
    logic        take;
    take         = evt.win == parity;
    sum.accepted = saturating_add(count.accepted, count_t'(take && evt.accepted));
    sum.merged   = saturating_add(count.merged, take ? count_t'(evt.merged) : '0);
    sum.dropped  = saturating_add(count.dropped, count_t'(take && evt.dropped));
    return sum;
  endfunction

  // ---------------------------------------------------------------------------
  // Window boundary at the output
  // ---------------------------------------------------------------------------

  logic win_q;
  logic publish;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_q <= 1'b0;
    end else if (en) begin
      win_q <= out_win;
    end
  end

  assign publish = en && (out_win != win_q);

  // ---------------------------------------------------------------------------
  // Accumulators
  // ---------------------------------------------------------------------------

  // The current window is the one leaving the last iteration. Peak events of
  // the next window already arrive from the allocation stages, so they are
  // kept apart and become the current count at the publication.
  peak_count_t [ITERATIONS-1:0] current_count;
  peak_count_t [ITERATIONS-1:0] next_count;
  peak_count_t [ITERATIONS-1:0] current_sum;
  peak_count_t [ITERATIONS-1:0] next_sum;
  count_t                       residual_current;
  count_t                       residual_next;
  count_t                       residual_current_sum;
  count_t                       residual_next_sum;

  always_comb begin
    for (int i = 0; i < ITERATIONS; i++) begin
      current_sum[i] = add_peaks(current_count[i], peak_evt[i], win_q);
      next_sum[i]    = add_peaks(next_count[i], peak_evt[i], !win_q);
    end

    residual_current_sum =
        saturating_add(residual_current, (over_evt.win == win_q) ? count_t'(over_evt.overs) : '0);
    residual_next_sum =
        saturating_add(residual_next, (over_evt.win != win_q) ? count_t'(over_evt.overs) : '0);
  end

  // Events of the current window have all arrived before its publication,
  // which the assertion a_no_late_event checks.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current_count    <= '0;
      next_count       <= '0;
      residual_current <= '0;
      residual_next    <= '0;
    end else if (publish) begin
      current_count    <= next_sum;
      next_count       <= '0;
      residual_current <= residual_next_sum;
      residual_next    <= '0;
    end else if (en) begin
      current_count    <= current_sum;
      next_count       <= next_sum;
      residual_current <= residual_current_sum;
      residual_next    <= residual_next_sum;
    end
  end

  // ---------------------------------------------------------------------------
  // Publication
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted_last <= '0;
      merged_last   <= '0;
      dropped_last  <= '0;
      residual_last <= '0;
    end else if (publish) begin
      for (int i = 0; i < ITERATIONS; i++) begin
        accepted_last[i] <= current_count[i].accepted;
        merged_last[i]   <= current_count[i].merged;
        dropped_last[i]  <= current_count[i].dropped;
      end
      residual_last <= residual_current;
    end
  end

  // A clear in the cycle of a publication wins over the totals
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted_total <= '0;
      merged_total   <= '0;
      dropped_total  <= '0;
      residual_total <= '0;
      window_count   <= '0;
    end else if (clear) begin
      accepted_total <= '0;
      merged_total   <= '0;
      dropped_total  <= '0;
      residual_total <= '0;
      window_count   <= '0;
    end else if (publish) begin
      for (int i = 0; i < ITERATIONS; i++) begin
        accepted_total[i] <= saturating_add(accepted_total[i], current_count[i].accepted);
        merged_total[i]   <= saturating_add(merged_total[i], current_count[i].merged);
        dropped_total[i]  <= saturating_add(dropped_total[i], current_count[i].dropped);
      end
      residual_total <= saturating_add(residual_total, residual_current);
      window_count   <= window_count + COUNT_W'(1);
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // reset also disables the assertions

  logic late_event;

  always_comb begin
    late_event = (over_evt.win == win_q) && (over_evt.overs != '0);
    for (int i = 0; i < ITERATIONS; i++) begin
      if (peak_evt[i].win == win_q) begin
        late_event = late_event || peak_evt[i].accepted || peak_evt[i].dropped;
        late_event = late_event || (peak_evt[i].merged != '0);
      end
    end
  end

  a_no_late_event :
  assert property (@(posedge clk) disable iff (!rst_n) publish |-> !late_event);

  a_residual_parity :
  assert property (@(posedge clk) disable iff (!rst_n) en |-> over_evt.win == out_win);

  a_overs_range :
  assert property (@(posedge clk) disable iff (!rst_n) en |-> over_evt.overs <= 2'd2);

  for (genvar i = 0; i < ITERATIONS; i++) begin : g_iteration_assert
    a_dropped_accepted :
    assert property (@(posedge clk) disable iff (!rst_n)
      en && peak_evt[i].dropped |-> peak_evt[i].accepted);

    a_merged_range :
    assert property (@(posedge clk) disable iff (!rst_n) en |-> peak_evt[i].merged <= 2'd2);
  end

  a_clear_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) clear |=> !clear);

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
