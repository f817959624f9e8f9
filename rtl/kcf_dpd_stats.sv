// =============================================================================
// kcf_dpd_stats.sv
// DPD event counters and interrupt status
// =============================================================================

module kcf_dpd_stats #(
    parameter kcf_dpd_pkg::kcf_dpd_cfg_t CFG   = kcf_dpd_pkg::KCF_DPD_CFG,
    parameter int unsigned               IRQ_W = 3
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic [           CFG.lanes-1:0] saturated,
    input  logic                            sat_valid,
    input  logic                            capture_done,
    input  logic                            capture_abort,
    input  logic                            swap_done,
    input  logic                            swap_refused,
    input  logic                            align_done,
    input  logic                            align_not_found,
    input  logic                            clear,
    input  logic                            irq_clear,
    input  logic                            irq_mask_write,
    input  logic [               IRQ_W-1:0] irq_wdata,
    output logic [kcf_dpd_pkg::COUNT_W-1:0] saturated_count,
    output logic [kcf_dpd_pkg::COUNT_W-1:0] capture_count,
    output logic [kcf_dpd_pkg::COUNT_W-1:0] abort_count,
    output logic [kcf_dpd_pkg::COUNT_W-1:0] swap_count,
    output logic [               IRQ_W-1:0] irq_status,
    output logic [               IRQ_W-1:0] irq_mask,
    output logic                            irq
);

  import kcf_dpd_pkg::*;

  // ---------------------------------------------------------------------------
  // Constants and types
  // ---------------------------------------------------------------------------

  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned HALF_W = COUNT_W / 2;
  localparam int unsigned STEP_W = $clog2(LANES + 1);

  if (COUNT_W % 2 != 0 || IRQ_W != 3) begin : g_width_check
    $error("counts split into two equal halves, and three interrupts");
  end

  typedef logic [COUNT_W-1:0] count_t;

  // A count is kept in two halves with an adder each. The carry out of the
  // low half waits in its own flop and enters the high half at the next
  // cycle, so no adder spans the count. The value is
  // (high + carry) * 2^HALF_W + low, and high + carry never overflows.
  typedef struct packed {
    logic [HALF_W-1:0] high;
    logic              carry;
    logic [HALF_W-1:0] low;
  } split_t;

  localparam split_t SPLIT_FULL = '{high: '1, carry: 1'b0, low: '1};

  function automatic count_t split_value(split_t count);
    return {count.high + HALF_W'(count.carry), count.low};
  endfunction

  // Saturates at 2^COUNT_W - 1
  function automatic split_t split_add(split_t count, logic [STEP_W-1:0] step);
    logic   [  HALF_W:0] low_sum;
    logic   [HALF_W-1:0] high_sum;
    split_t              sum;

    low_sum  = {1'b0, count.low} + (HALF_W + 1)'(step);
    high_sum = count.high + HALF_W'(count.carry);

    if (high_sum == '1 && low_sum[HALF_W]) begin
      sum = SPLIT_FULL;
    end else begin
      sum.high  = high_sum;
      sum.carry = low_sum[HALF_W];
      sum.low   = low_sum[HALF_W-1:0];
    end
    return sum;
  endfunction

  // ---------------------------------------------------------------------------
  // Events per cycle
  // ---------------------------------------------------------------------------

  logic [STEP_W-1:0] saturated_step;

  always_comb begin
    saturated_step = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      saturated_step += STEP_W'(sat_valid && saturated[lane]);
    end
  end

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------

  split_t saturated_q;
  split_t capture_q;
  split_t abort_q;
  split_t swap_q;

  // A clear wins over an event of the same cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      saturated_q <= '0;
      capture_q   <= '0;
      abort_q     <= '0;
      swap_q      <= '0;
    end else if (clear) begin
      saturated_q <= '0;
      capture_q   <= '0;
      abort_q     <= '0;
      swap_q      <= '0;
    end else begin
      saturated_q <= split_add(saturated_q, saturated_step);
      capture_q   <= split_add(capture_q, STEP_W'(capture_done));
      abort_q     <= split_add(abort_q, STEP_W'(capture_abort));
      swap_q      <= split_add(swap_q, STEP_W'(swap_done));
    end
  end

  assign saturated_count = split_value(saturated_q);
  assign capture_count   = split_value(capture_q);
  assign abort_count     = split_value(abort_q);
  assign swap_count      = split_value(swap_q);

  // ---------------------------------------------------------------------------
  // Interrupts
  // ---------------------------------------------------------------------------

  localparam int unsigned IRQ_CAPTURE_DONE = 0;
  localparam int unsigned IRQ_ALIGN_DONE = 1;
  localparam int unsigned IRQ_ERROR = 2;

  logic [IRQ_W-1:0] irq_set;
  logic [IRQ_W-1:0] irq_status_d;
  logic [IRQ_W-1:0] irq_mask_d;

  always_comb begin
    irq_set                   = '0;
    irq_set[IRQ_CAPTURE_DONE] = capture_done;
    irq_set[IRQ_ALIGN_DONE]   = align_done;
    irq_set[IRQ_ERROR]        = swap_refused || capture_abort || align_not_found;

    // An event wins over a clear of the same cycle
    irq_status_d              = (irq_status & ~(irq_clear ? irq_wdata : '0)) | irq_set;
    irq_mask_d                = irq_mask_write ? irq_wdata : irq_mask;
  end

  // The output flop takes the next status and mask, so irq matches them in
  // every cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status <= '0;
      irq_mask   <= '0;
      irq        <= 1'b0;
    end else begin
      irq_status <= irq_status_d;
      irq_mask   <= irq_mask_d;
      irq        <= |(irq_status_d & irq_mask_d);
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // reset also disables the assertions

  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status & irq_mask));

  a_irq_event_kept :
  assert property (@(posedge clk) disable iff (!rst_n) |irq_set |=> (irq_status & $past(
      irq_set
  )) == $past(
      irq_set
  ));

  a_clear_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) clear |=> !clear);

  a_split_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(saturated_q.carry && saturated_q.high == '1) && !(capture_q.carry && capture_q.high == '1) &&
    !(abort_q.carry && abort_q.high == '1) && !(swap_q.carry && swap_q.high == '1));

  a_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
    clear |=> saturated_count == '0 && capture_count == '0 && abort_count == '0 &&
              swap_count == '0);

  a_saturated_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n) !clear |=> saturated_count >= $past(
      saturated_count
  ));

  a_saturated_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    !clear && saturated_count == '1 |=> saturated_count == '1);

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
