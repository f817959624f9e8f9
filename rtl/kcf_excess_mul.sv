// =============================================================================
// kcf_excess_mul.sv
// Two-stage unsigned multiplier from 18-bit partial products
// =============================================================================

module kcf_excess_mul #(
    /* verilator lint_off UNUSEDPARAM */
    // Taken for uniformity with every other module, no build dependence here
    parameter kcf_pkg::kcf_cfg_t CFG = kcf_pkg::KCF_CFG,
    /* verilator lint_on UNUSEDPARAM */
    parameter int unsigned       A_W = 36,
    parameter int unsigned       B_W = 36
) (
    input  logic               clk,
    input  logic               en,
    input  logic [    A_W-1:0] a,
    input  logic [    B_W-1:0] b,
    output logic [A_W+B_W-1:0] product
);

  // ---------------------------------------------------------------------------
  // Operand split
  // ---------------------------------------------------------------------------

  localparam int unsigned PART_W = 18;
  localparam int unsigned PROD_W = A_W + B_W;
  localparam int unsigned A_LO_W = (A_W < PART_W) ? A_W : PART_W;
  localparam int unsigned B_LO_W = (B_W < PART_W) ? B_W : PART_W;
  localparam int unsigned A_HI_W = (A_W > PART_W) ? A_W - PART_W : 1;
  localparam int unsigned B_HI_W = (B_W > PART_W) ? B_W - PART_W : 1;
  localparam int unsigned LL_W = A_LO_W + B_LO_W;
  localparam int unsigned HH_W = A_HI_W + B_HI_W;

  if (A_W > 2 * PART_W || B_W > 2 * PART_W) begin : g_width_check
    $error("operands are limited to two partial widths");
  end

  // A missing upper part is a constant zero, and synthesis drops its products
  logic [A_LO_W-1:0] a_lo;
  logic [A_HI_W-1:0] a_hi;
  logic [B_LO_W-1:0] b_lo;
  logic [B_HI_W-1:0] b_hi;

  if (A_W > PART_W) begin : g_a_split
    assign a_lo = a[A_LO_W-1:0];
    assign a_hi = a[A_W-1:A_LO_W];
  end else begin : g_a_whole
    assign a_lo = a;
    assign a_hi = '0;
  end

  if (B_W > PART_W) begin : g_b_split
    assign b_lo = b[B_LO_W-1:0];
    assign b_hi = b[B_W-1:B_LO_W];
  end else begin : g_b_whole
    assign b_lo = b;
    assign b_hi = '0;
  end

  // ---------------------------------------------------------------------------
  // Stage 1: partial products
  // ---------------------------------------------------------------------------

  logic [         LL_W-1:0] ll_q;
  logic [A_LO_W+B_HI_W-1:0] lh_q;
  logic [A_HI_W+B_LO_W-1:0] hl_q;
  logic [         HH_W-1:0] hh_q;

  always_ff @(posedge clk) begin
    if (en) begin
      ll_q <= a_lo * b_lo;
      lh_q <= a_lo * b_hi;
      hl_q <= a_hi * b_lo;
      hh_q <= a_hi * b_hi;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: carry-save sum
  // ---------------------------------------------------------------------------

  // The outer products do not overlap, so they sum by concatenation
  /* verilator lint_off UNUSEDSIGNAL */  // padding of a missing upper part is zero
  logic [HH_W+LL_W-1:0] outer;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [PROD_W-1:0]    sum;

  assign outer = {hh_q, ll_q};

  always_comb begin
    sum = PROD_W'(outer) + (PROD_W'(lh_q) << B_LO_W) + (PROD_W'(hl_q) << A_LO_W);
  end

  always_ff @(posedge clk) begin
    if (en) begin
      product <= sum;
    end
  end

endmodule
