// =============================================================================
// kcf_rsqrt.sv
// Pipelined reciprocal square root of the peak energy
// =============================================================================

module kcf_rsqrt #(
    parameter kcf_pkg::kcf_cfg_t CFG = kcf_pkg::KCF_CFG
) (
    input  logic        clk,
    /* verilator lint_off UNUSEDSIGNAL */  // reset and valid only feed assertions
    input  logic        rst_n,
    input  logic        valid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        en,
    input  logic [35:0] energy,
    output logic [24:0] root,
    output logic [ 4:0] shift
);

  import kcf_excess_seed_pkg::*;

  // ---------------------------------------------------------------------------
  // Stage numbers
  // ---------------------------------------------------------------------------

  // root and shift leave stage 14, fourteen enabled cycles after energy
  localparam int unsigned ST_ZEROS = 1;
  localparam int unsigned ST_NORM = 2;
  localparam int unsigned ST_SEED = 3;
  localparam int unsigned ST_SQUARE0 = 4;
  localparam int unsigned ST_PROD0 = 5;
  localparam int unsigned ST_RESIDUAL0 = 6;
  localparam int unsigned ST_CORR0 = 7;
  localparam int unsigned ST_STEP1 = 8;
  localparam int unsigned ST_SQUARE1 = 9;
  localparam int unsigned ST_PROD1 = 11;
  localparam int unsigned ST_RESIDUAL1 = 12;
  localparam int unsigned ST_CORR1 = 13;
  localparam int unsigned ST_STEP2 = 14;

  localparam logic [36:0] ONE_34 = 37'd1 << 34;
  localparam logic [52:0] ONE_50 = 53'd1 << 50;

  function automatic logic [5:0] lead_zeros(input logic [35:0] value);
    lead_zeros = 6'd36;
    for (int bit_index = 0; bit_index < 36; bit_index++) begin
      if (value[bit_index]) lead_zeros = 6'(35 - bit_index);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Normalization and seed
  // ---------------------------------------------------------------------------

  logic [35:0] energy_q;
  logic [ST_STEP2:ST_ZEROS][4:0] shift_q;
  logic [ST_SQUARE1:ST_NORM][35:0] mantissa_q;
  logic [6:0] seed_index;
  logic [ST_STEP1-1:ST_SEED][8:0] seed_q;

  // Index 96 and above only comes from a zero energy, whose result is unused
  assign seed_index = mantissa_q[ST_NORM][35:29] - 7'd32;

  always_ff @(posedge clk) begin
    if (en) begin
      energy_q            <= energy;
      shift_q[ST_ZEROS]   <= 5'(lead_zeros(energy) >> 1);
      mantissa_q[ST_NORM] <= energy_q << (2 * shift_q[ST_ZEROS]);
      seed_q[ST_SEED]     <= (seed_index < 7'd96) ? RSQRT_SEED[seed_index] : '0;

      for (int st = ST_ZEROS + 1; st <= ST_STEP2; st++) shift_q[st] <= shift_q[st-1];
      for (int st = ST_NORM + 1; st <= ST_SQUARE1; st++) mantissa_q[st] <= mantissa_q[st-1];
      for (int st = ST_SEED + 1; st < ST_STEP1; st++) seed_q[st] <= seed_q[st-1];
    end
  end

  // ---------------------------------------------------------------------------
  // First Newton step
  // ---------------------------------------------------------------------------

  logic        [             17:0]       square0_q;
  logic        [             35:0]       prod0_q;
  logic signed [             17:0]       residual0_q;
  logic signed [             27:0]       corr0_q;
  logic        [ST_CORR1:ST_STEP1][16:0] step1_q;
  /* verilator lint_off UNUSEDSIGNAL */  // dropped low bits and sign extension
  logic        [             36:0]       residual0_full;
  logic signed [             17:0]       step1_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  assign residual0_full = ONE_34 - {1'b0, prod0_q};
  assign step1_sum = {1'b0, seed_q[ST_CORR0], 8'd0} + 18'(corr0_q >>> 15);

  always_ff @(posedge clk) begin
    if (en) begin
      square0_q         <= 18'(seed_q[ST_SEED] * seed_q[ST_SEED]);
      prod0_q           <= mantissa_q[ST_SQUARE0][35:18] * square0_q;
      residual0_q       <= residual0_full[29:12];
      corr0_q           <= $signed({1'b0, seed_q[ST_RESIDUAL0]}) * residual0_q;
      step1_q[ST_STEP1] <= step1_sum[16:0];

      for (int st = ST_STEP1 + 1; st <= ST_CORR1; st++) step1_q[st] <= step1_q[st-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Second Newton step
  // ---------------------------------------------------------------------------

  logic        [51:0] prod1;
  logic signed [17:0] residual1_q;
  logic signed [35:0] corr1_q;
  /* verilator lint_off UNUSEDSIGNAL */  // dropped low bits and sign extension
  logic        [33:0] square1_q;
  logic        [52:0] residual1_full;
  logic signed [25:0] step2_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  kcf_excess_mul #(
      .CFG(CFG),
      .A_W(26),
      .B_W(26)
  ) u_prod1 (
      .clk    (clk),
      .en     (en),
      .a      (mantissa_q[ST_SQUARE1][35:10]),
      .b      (square1_q[33:8]),
      .product(prod1)
  );

  assign residual1_full = ONE_50 - {1'b0, prod1};
  assign step2_sum = {2'b0, step1_q[ST_CORR1], 7'd0} + 26'(corr1_q >>> 22);

  always_ff @(posedge clk) begin
    if (en) begin
      square1_q   <= step1_q[ST_STEP1] * step1_q[ST_STEP1];
      residual1_q <= residual1_full[39:22];
      corr1_q     <= $signed({1'b0, step1_q[ST_RESIDUAL1]}) * residual1_q;
      root        <= step2_sum[24:0];
    end
  end

  assign shift = shift_q[ST_STEP2];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // reset also disables the assertions

  // A live stage holds a valid request with a nonzero energy
  logic [ST_STEP2:ST_ZEROS] live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= '0;
    end else if (en) begin
      live_q <= {live_q[ST_STEP2-1:ST_ZEROS], valid && energy != '0};
    end
  end

  a_mant_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    live_q[ST_NORM] |-> mantissa_q[ST_NORM][35:34] != 2'b00);

  a_residual0_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    live_q[ST_PROD0] |-> residual0_full[36:29] == '0 || residual0_full[36:29] == '1);

  a_residual1_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    live_q[ST_PROD1] |-> residual1_full[52:39] == '0 || residual1_full[52:39] == '1);

  a_root_range :
  assert property (@(posedge clk) disable iff (!rst_n) live_q[ST_STEP2] |-> root[24:23] == 2'b01);

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
