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
  // Constants and types
  // ---------------------------------------------------------------------------

  localparam int unsigned ITERATIONS = CFG.iterations;
  localparam int unsigned HALF_W = COUNT_W / 2;
  localparam int unsigned HIGH_SUM_W = HALF_W + 2;

  if (COUNT_W % 2 != 0) begin : g_width_check
    $error("counts split into two equal halves");
  end

  typedef logic [COUNT_W-1:0] count_t;

  // A count is kept in two halves, each with its own adder. The carry out of
  // the low half waits in its own bit and enters the high half at the next
  // add, so no adder spans the full count. The value is
  // (high + carry) * 2^HALF_W + low, and high + carry never overflows.
  typedef struct packed {
    logic [HALF_W-1:0] high;
    logic              carry;
    logic [HALF_W-1:0] low;
  } split_t;

  localparam split_t SPLIT_FULL = '{high: '1, carry: 1'b0, low: '1};
  localparam logic [HIGH_SUM_W-1:0] HIGH_MAX = HIGH_SUM_W'({HALF_W{1'b1}});

  function automatic count_t split_value(split_t count);
    return {count.high + HALF_W'(count.carry), count.low};
  endfunction

  function automatic split_t split_of(logic [1:0] step);
    return '{high: '0, carry: 1'b0, low: HALF_W'(step)};
  endfunction

  // Saturates at 2^COUNT_W - 1
  function automatic split_t split_add(split_t base, split_t step);
    logic   [      HALF_W:0] low_sum;
    logic   [HIGH_SUM_W-1:0] high_sum;
    split_t                  sum;

    low_sum = {1'b0, base.low} + {1'b0, step.low};
    high_sum = HIGH_SUM_W'(base.high) + HIGH_SUM_W'(step.high)
             + HIGH_SUM_W'(base.carry) + HIGH_SUM_W'(step.carry);

    if (high_sum > HIGH_MAX || (high_sum == HIGH_MAX && low_sum[HALF_W])) begin
      sum = SPLIT_FULL;
    end else begin
      sum.high  = high_sum[HALF_W-1:0];
      sum.carry = low_sum[HALF_W];
      sum.low   = low_sum[HALF_W-1:0];
    end
    return sum;
  endfunction

  // Wraps at 2^COUNT_W
  function automatic split_t split_increment(split_t count);
    logic   [HALF_W:0] low_sum;
    split_t            sum;

    low_sum   = {1'b0, count.low} + (HALF_W + 1)'(1);
    sum.high  = count.high + HALF_W'(count.carry);
    sum.carry = low_sum[HALF_W];
    sum.low   = low_sum[HALF_W-1:0];
    return sum;
  endfunction

  typedef struct packed {
    split_t accepted;
    split_t merged;
    split_t dropped;
  } peak_count_t;

  // Adds the events of one beat when they belong to the window of this parity
  function automatic peak_count_t add_peaks(peak_count_t count, kcf_peak_evt_t evt, logic parity);
    peak_count_t sum;
    logic        take;
    take         = evt.win == parity;
    sum.accepted = split_add(count.accepted, split_of({1'b0, take && evt.accepted}));
    sum.merged   = split_add(count.merged, split_of(take ? evt.merged : 2'd0));
    sum.dropped  = split_add(count.dropped, split_of({1'b0, take && evt.dropped}));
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
  // Window counts
  // ---------------------------------------------------------------------------

  // The current window is the one leaving the last iteration. Peak events of
  // the next window already arrive from the allocation stages, so they are
  // kept apart and become the current count at the publication.
  peak_count_t [ITERATIONS-1:0] current_count;
  peak_count_t [ITERATIONS-1:0] next_count;
  peak_count_t [ITERATIONS-1:0] current_sum;
  peak_count_t [ITERATIONS-1:0] next_sum;
  split_t                       residual_current;
  split_t                       residual_next;
  split_t                       residual_current_sum;
  split_t                       residual_next_sum;

  always_comb begin
    for (int i = 0; i < ITERATIONS; i++) begin
      current_sum[i] = add_peaks(current_count[i], peak_evt[i], win_q);
      next_sum[i]    = add_peaks(next_count[i], peak_evt[i], !win_q);
    end

    residual_current_sum =
        split_add(residual_current, split_of((over_evt.win == win_q) ? over_evt.overs : 2'd0));
    residual_next_sum =
        split_add(residual_next, split_of((over_evt.win != win_q) ? over_evt.overs : 2'd0));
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
        accepted_last[i] <= split_value(current_count[i].accepted);
        merged_last[i]   <= split_value(current_count[i].merged);
        dropped_last[i]  <= split_value(current_count[i].dropped);
      end
      residual_last <= split_value(residual_current);
    end
  end

  // ---------------------------------------------------------------------------
  // Totals
  // ---------------------------------------------------------------------------

  peak_count_t [ITERATIONS-1:0] total_q;
  split_t                       residual_total_q;
  split_t                       window_count_q;

  // A clear in the cycle of a publication wins over the totals
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      total_q          <= '0;
      residual_total_q <= '0;
      window_count_q   <= '0;
    end else if (clear) begin
      total_q          <= '0;
      residual_total_q <= '0;
      window_count_q   <= '0;
    end else if (publish) begin
      for (int i = 0; i < ITERATIONS; i++) begin
        total_q[i].accepted <= split_add(total_q[i].accepted, current_count[i].accepted);
        total_q[i].merged   <= split_add(total_q[i].merged, current_count[i].merged);
        total_q[i].dropped  <= split_add(total_q[i].dropped, current_count[i].dropped);
      end
      residual_total_q <= split_add(residual_total_q, residual_current);
      window_count_q   <= split_increment(window_count_q);
    end
  end

  always_comb begin
    for (int i = 0; i < ITERATIONS; i++) begin
      accepted_total[i] = split_value(total_q[i].accepted);
      merged_total[i]   = split_value(total_q[i].merged);
      dropped_total[i]  = split_value(total_q[i].dropped);
    end
    residual_total = split_value(residual_total_q);
    window_count   = split_value(window_count_q);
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
