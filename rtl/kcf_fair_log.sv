// =============================================================================
// kcf_fair_log.sv
// Sequential base-2 logarithm by repeated squaring
// =============================================================================

module kcf_fair_log #(
    /* verilator lint_off UNUSEDPARAM */
    // Taken for uniformity with every other module, no build dependence here
    parameter kcf_pkg::kcf_cfg_t CFG    = kcf_pkg::KCF_CFG,
    /* verilator lint_on UNUSEDPARAM */
    parameter int unsigned       IN_W   = 48,
    parameter int unsigned       FRAC_W = 16
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           start,
    input  logic [               IN_W-1:0] operand,
    output logic [$clog2(IN_W)+FRAC_W-1:0] result,
    output logic                           busy
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------

  localparam int unsigned LEAD_W = $clog2(IN_W);
  localparam int unsigned MANT_W = 18;
  localparam int unsigned SQUARE_W = 2 * MANT_W;
  localparam int unsigned STEP_W = 5;
  localparam int unsigned LAST_STEP = FRAC_W + 2;

  // ---------------------------------------------------------------------------
  // Normalization
  // ---------------------------------------------------------------------------

  logic [  IN_W-1:0] operand_q;
  logic [LEAD_W-1:0] lead;
  logic [MANT_W-1:0] mantissa;

  // Zero gives a lead of zero and an all-zero result
  always_comb begin
    lead = '0;
    for (int b = 0; b < IN_W; b++) begin
      if (operand_q[b]) begin
        lead = LEAD_W'(b);
      end
    end
  end

  always_comb begin
    if (lead >= LEAD_W'(MANT_W - 1)) begin
      mantissa = MANT_W'(operand_q >> (lead - LEAD_W'(MANT_W - 1)));
    end else begin
      mantissa = MANT_W'(operand_q << (LEAD_W'(MANT_W - 1) - lead));
    end
  end

  // ---------------------------------------------------------------------------
  // Squaring
  // ---------------------------------------------------------------------------

  logic [  STEP_W-1:0] step_q;
  logic [  LEAD_W-1:0] lead_q;
  logic [  MANT_W-1:0] mant_q;
  logic [SQUARE_W-1:0] square_q;
  logic [  FRAC_W-1:0] frac_q;
  logic                high;
  logic [  MANT_W-1:0] next_mant;

  // A square of 2 or more gives a one bit and is halved
  assign high      = square_q[SQUARE_W-1];
  assign next_mant = high ? square_q[SQUARE_W-1-:MANT_W] : square_q[SQUARE_W-2-:MANT_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q    <= '0;
      operand_q <= '0;
      lead_q    <= '0;
      mant_q    <= '0;
      square_q  <= '0;
      frac_q    <= '0;
    end else if (start) begin
      step_q    <= STEP_W'(1);
      operand_q <= operand;
      frac_q    <= '0;
    end else if (step_q != '0) begin
      step_q <= (step_q == STEP_W'(LAST_STEP)) ? '0 : step_q + 1'b1;
      if (step_q == STEP_W'(1)) begin
        lead_q <= lead;
        mant_q <= mantissa;
      end else if (step_q == STEP_W'(2)) begin
        square_q <= SQUARE_W'(mant_q) * SQUARE_W'(mant_q);
      end else begin
        square_q <= SQUARE_W'(next_mant) * SQUARE_W'(next_mant);
        frac_q   <= {frac_q[FRAC_W-2:0], high};
      end
    end
  end

  assign result = {lead_q, frac_q};
  assign busy   = (step_q != '0);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_square_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    step_q > STEP_W'(2) && operand_q != '0 |-> square_q[SQUARE_W-1-:2] != 2'b00);
`endif

endmodule
