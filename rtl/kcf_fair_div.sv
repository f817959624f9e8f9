// =============================================================================
// kcf_fair_div.sv
// Sequential signed division by a carrier count
// =============================================================================

module kcf_fair_div #(
    /* verilator lint_off UNUSEDPARAM */
    // Taken for uniformity with every other module, no build dependence here
    parameter kcf_pkg::kcf_cfg_t CFG   = kcf_pkg::KCF_CFG,
    /* verilator lint_on UNUSEDPARAM */
    parameter int unsigned       NUM_W = 32,
    parameter int unsigned       DEN_W = 4
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    start,
    input  logic signed [NUM_W-1:0] numerator,
    input  logic        [DEN_W-1:0] denominator,
    output logic signed [NUM_W-1:0] quotient,
    output logic                    busy
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------

  localparam int unsigned STEP_W = $clog2(NUM_W + 3);
  localparam int unsigned LAST_STEP = NUM_W + 2;
  localparam int unsigned REM_W = DEN_W + 1;

  // ---------------------------------------------------------------------------
  // Restoring division of the magnitude
  // ---------------------------------------------------------------------------

  logic        [STEP_W-1:0] step_q;
  logic signed [ NUM_W-1:0] num_q;
  logic        [ DEN_W-1:0] den_q;
  logic                     negative_q;
  logic        [ NUM_W-1:0] mag_q;
  logic        [ REM_W-1:0] rem_q;
  logic        [ NUM_W-1:0] bits_q;
  logic        [ REM_W-1:0] rem_shift;
  logic                     fits;

  assign rem_shift = {rem_q[DEN_W-1:0], mag_q[NUM_W-1]};
  assign fits      = (rem_shift >= REM_W'(den_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q     <= '0;
      num_q      <= '0;
      den_q      <= '0;
      negative_q <= 1'b0;
      mag_q      <= '0;
      rem_q      <= '0;
      bits_q     <= '0;
      quotient   <= '0;
    end else if (start) begin
      step_q <= STEP_W'(1);
      num_q  <= numerator;
      den_q  <= denominator;
    end else if (step_q != '0) begin
      step_q <= (step_q == STEP_W'(LAST_STEP)) ? '0 : step_q + 1'b1;
      if (step_q == STEP_W'(1)) begin
        negative_q <= num_q[NUM_W-1];
        mag_q      <= num_q[NUM_W-1] ? NUM_W'(-num_q) : NUM_W'(num_q);
        rem_q      <= '0;
      end else if (step_q == STEP_W'(LAST_STEP)) begin
        if (den_q == '0) begin
          quotient <= '0;
        end else begin
          quotient <= negative_q ? -signed'(bits_q) : signed'(bits_q);
        end
      end else begin
        rem_q  <= fits ? rem_shift - REM_W'(den_q) : rem_shift;
        mag_q  <= mag_q << 1;
        bits_q <= {bits_q[NUM_W-2:0], fits};
      end
    end
  end

  assign busy = (step_q != '0);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_remainder_below :
  assert property (@(posedge clk) disable iff (!rst_n)
    step_q > STEP_W'(1) && den_q != '0 |-> rem_q < REM_W'(den_q));
`endif

endmodule
