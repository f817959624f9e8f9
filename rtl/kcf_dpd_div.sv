// =============================================================================
// kcf_dpd_div.sv
// Sequential saturating division with a power-of-two scale
// =============================================================================

module kcf_dpd_div #(
    /* verilator lint_off UNUSEDPARAM */
    // Taken for uniformity with every other module, no build dependence here
    parameter kcf_dpd_pkg::kcf_dpd_cfg_t CFG     = kcf_dpd_pkg::KCF_DPD_CFG,
    /* verilator lint_on UNUSEDPARAM */
    parameter int unsigned               NUM_W   = 36,
    parameter int unsigned               DEN_W   = 18,
    parameter int unsigned               QUO_W   = 19,
    parameter int unsigned               SHIFT_W = 8
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      start,
    input  logic        [  NUM_W-1:0] numerator,
    input  logic signed [SHIFT_W-1:0] shift,
    input  logic        [  DEN_W-1:0] denominator,
    output logic        [  QUO_W-1:0] quotient,
    output logic                      busy,
    output logic                      done
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------

  // A dividend of more than DIVIDEND_W bits gives a quotient of at least
  // 2^QUO_W, so it saturates without a division.
  localparam int unsigned DIVIDEND_W = QUO_W + DEN_W;
  localparam int unsigned WIDE_W = NUM_W + DIVIDEND_W;
  localparam int unsigned STEP_W = $clog2(DIVIDEND_W + 1);
  localparam int unsigned BITLEN_W = $clog2(NUM_W + 1);
  localparam int unsigned REM_W = DEN_W + 1;

  // ---------------------------------------------------------------------------
  // Scaled dividend
  // ---------------------------------------------------------------------------

  logic        [DIVIDEND_W-1:0] scaled;
  logic        [  BITLEN_W-1:0] num_bits;
  logic signed [   SHIFT_W+1:0] top_bit;
  logic                         too_large;

  always_comb begin
    num_bits = '0;
    for (int i = 0; i < NUM_W; i++) begin
      if (numerator[i]) num_bits = BITLEN_W'(i + 1);
    end
  end

  always_comb begin
    if (shift < 0) begin
      scaled = DIVIDEND_W'(WIDE_W'(numerator) >> (-shift));
    end else begin
      scaled = DIVIDEND_W'(WIDE_W'(numerator) << shift);
    end
  end

  assign top_bit   = (SHIFT_W + 2)'(signed'({1'b0, num_bits})) + (SHIFT_W + 2)'(shift);
  assign too_large = top_bit > (SHIFT_W + 2)'(DIVIDEND_W);

  // ---------------------------------------------------------------------------
  // Restoring division
  // ---------------------------------------------------------------------------

  logic [    STEP_W-1:0] step_q;
  logic [DIVIDEND_W-1:0] dividend_q;
  logic [     DEN_W-1:0] denominator_q;
  logic [     REM_W-1:0] remainder_q;
  logic [     QUO_W-1:0] bits_q;
  logic                  overflow_q;
  logic                  running_q;
  logic [     REM_W-1:0] remainder_shift;
  logic                  fits;
  logic                  high_bit;

  assign remainder_shift = {remainder_q[DEN_W-1:0], dividend_q[DIVIDEND_W-1]};
  assign fits            = remainder_shift >= REM_W'(denominator_q);
  assign high_bit        = step_q < STEP_W'(DIVIDEND_W - QUO_W);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q        <= '0;
      dividend_q    <= '0;
      denominator_q <= '0;
      remainder_q   <= '0;
      bits_q        <= '0;
      overflow_q    <= 1'b0;
      running_q     <= 1'b0;
      done          <= 1'b0;
    end else begin
      done <= 1'b0;
      if (start) begin
        step_q        <= '0;
        dividend_q    <= scaled;
        denominator_q <= denominator;
        remainder_q   <= '0;
        bits_q        <= '0;
        overflow_q    <= too_large;
        running_q     <= 1'b1;
      end else if (running_q) begin
        remainder_q <= fits ? remainder_shift - REM_W'(denominator_q) : remainder_shift;
        dividend_q  <= dividend_q << 1;
        bits_q      <= {bits_q[QUO_W-2:0], fits};
        if (fits && high_bit) overflow_q <= 1'b1;
        step_q <= step_q + 1'b1;
        if (step_q == STEP_W'(DIVIDEND_W - 1)) begin
          running_q <= 1'b0;
          done      <= 1'b1;
        end
      end
    end
  end

  assign quotient = overflow_q ? '1 : bits_q;
  assign busy     = running_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // reset also disables the assertions
  a_no_restart :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !running_q);

  a_nonzero_denominator :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> denominator != '0);

  a_remainder_below :
  assert property (@(posedge clk) disable iff (!rst_n)
    running_q |-> remainder_q < REM_W'(denominator_q));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
