// =============================================================================
// kcf_fair_acc.sv
// Wide accumulator in 24-bit parts with registered carries
// =============================================================================

module kcf_fair_acc #(
    /* verilator lint_off UNUSEDPARAM */
    // Taken for uniformity with every other module, no build dependence here
    parameter kcf_pkg::kcf_cfg_t CFG    = kcf_pkg::KCF_CFG,
    /* verilator lint_on UNUSEDPARAM */
    parameter int unsigned       WIDTH  = 58,
    parameter int unsigned       TERMS  = 1,
    parameter int unsigned       TERM_W = 34
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         clear,
    input  logic                         take,
    input  logic [TERMS-1:0][TERM_W-1:0] terms,
    output logic [WIDTH-1:0]             sum
);

  // ---------------------------------------------------------------------------
  // Geometry
  // ---------------------------------------------------------------------------

  localparam int unsigned PART_W = 24;
  localparam int unsigned PARTS = (WIDTH + PART_W - 1) / PART_W;
  localparam int unsigned TOP_W = WIDTH - (PARTS - 1) * PART_W;
  localparam int unsigned CARRY_W = $clog2(TERMS + 1);
  localparam int unsigned SUM_W = PART_W + CARRY_W;
  localparam int unsigned UPPER_W = WIDTH - PART_W;
  localparam int unsigned SPAN_W = PARTS * PART_W;

  if (PARTS < 2) begin : g_width_check
    $error("kcf_fair_acc: a sum of 24 bits or less needs no parts");
  end
  if (TERM_W > WIDTH) begin : g_term_check
    $error("kcf_fair_acc: a term is wider than the sum");
  end

  // ---------------------------------------------------------------------------
  // Parts
  // ---------------------------------------------------------------------------

  // Every part adds its slice of the terms and the carry that the part below
  // registered in the cycle before, so no adder here is wider than 24 bits.
  // The sum wraps at 2^WIDTH, which the caller sizes so that it never does.
  logic [PARTS-1:0][ PART_W-1:0] part_q;
  logic [PARTS-2:0][CARRY_W-1:0] carry_q;

  for (genvar p = 0; p < PARTS; p++) begin : g_part
    localparam int unsigned LOW = p * PART_W;

    logic [CARRY_W-1:0] carry_in;
    logic [  SUM_W-1:0] total;

    if (p == 0) begin : g_first
      assign carry_in = '0;
    end else begin : g_next
      assign carry_in = carry_q[p-1];
    end

    always_comb begin
      total = clear ? '0 : SUM_W'(part_q[p]) + SUM_W'(carry_in);
      for (int t = 0; t < TERMS; t++) begin
        total = total + SUM_W'(PART_W'(SPAN_W'(terms[t]) >> LOW));
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        part_q[p] <= '0;
      end else begin
        part_q[p] <= (p == PARTS - 1) ? PART_W'(TOP_W'(total)) : total[PART_W-1:0];
      end
    end

    if (p < PARTS - 1) begin : g_carry
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          carry_q[p] <= '0;
        end else begin
          carry_q[p] <= total[SUM_W-1:PART_W];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Captured total
  // ---------------------------------------------------------------------------

  // take captures the parts and the carries still pending before the terms of
  // the same cycle. The carries enter the upper parts in one adder.
  logic [UPPER_W-1:0] upper;
  logic [UPPER_W-1:0] pending;

  always_comb begin
    upper   = '0;
    pending = '0;
    for (int p = 1; p < PARTS; p++) begin
      upper   = upper | (UPPER_W'(part_q[p]) << ((p - 1) * PART_W));
      pending = pending | (UPPER_W'(carry_q[p-1]) << ((p - 1) * PART_W));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum <= '0;
    end else if (take) begin
      sum <= {upper + pending, part_q[0]};
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  for (genvar p = 0; p < PARTS - 1; p++) begin : g_check
    a_carry_bound :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(carry_q[p]) <= TERMS);
  end
`endif

endmodule
