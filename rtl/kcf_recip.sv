// =============================================================================
// kcf_recip.sv
// Pipelined reciprocal of the parabola curvature
// =============================================================================

module kcf_recip #(
    parameter kcf_pkg::kcf_cfg_t CFG = kcf_pkg::KCF_CFG
) (
    input  logic        clk,
    /* verilator lint_off UNUSEDSIGNAL */  // reset and valid only feed assertions
    input  logic        rst_n,
    input  logic        valid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        en,
    input  logic [36:0] value,
    output logic [24:0] recip,
    output logic [ 5:0] shift
);

  import kcf_excess_seed_pkg::*;

  // ---------------------------------------------------------------------------
  // Stage numbers
  // ---------------------------------------------------------------------------

  // recip and shift leave stage 12, twelve enabled cycles after value
  localparam int unsigned ST_ZEROS = 1;
  localparam int unsigned ST_NORM = 2;
  localparam int unsigned ST_SEED = 3;
  localparam int unsigned ST_PROD0 = 4;
  localparam int unsigned ST_RESIDUAL0 = 5;
  localparam int unsigned ST_CORR0 = 6;
  localparam int unsigned ST_STEP1 = 7;
  localparam int unsigned ST_PROD1 = 9;
  localparam int unsigned ST_RESIDUAL1 = 10;
  localparam int unsigned ST_CORR1 = 11;
  localparam int unsigned ST_STEP2 = 12;

  localparam logic [27:0] ONE_26 = 28'd1 << 26;
  localparam logic [52:0] ONE_51 = 53'd1 << 51;

  function automatic logic [5:0] lead_zeros(input logic [36:0] value_in);
    lead_zeros = 6'd37;
    for (int bit_index = 0; bit_index < 37; bit_index++) begin
      if (value_in[bit_index]) lead_zeros = 6'(36 - bit_index);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Normalization and seed
  // ---------------------------------------------------------------------------

  logic [36:0] value_q;
  logic [ST_STEP2:ST_ZEROS][5:0] shift_q;
  logic [ST_STEP1:ST_NORM][36:0] mantissa_q;
  logic [ST_CORR0:ST_SEED][8:0] seed_q;

  always_ff @(posedge clk) begin
    if (en) begin
      value_q             <= value;
      shift_q[ST_ZEROS]   <= lead_zeros(value);
      mantissa_q[ST_NORM] <= value_q << shift_q[ST_ZEROS];
      seed_q[ST_SEED]     <= RECIP_SEED[mantissa_q[ST_NORM][35:30]];

      for (int st = ST_ZEROS + 1; st <= ST_STEP2; st++) shift_q[st] <= shift_q[st-1];
      for (int st = ST_NORM + 1; st <= ST_STEP1; st++) mantissa_q[st] <= mantissa_q[st-1];
      for (int st = ST_SEED + 1; st <= ST_CORR0; st++) seed_q[st] <= seed_q[st-1];
    end
  end

  // ---------------------------------------------------------------------------
  // First Newton step
  // ---------------------------------------------------------------------------

  logic        [             26:0]       prod0_q;
  logic signed [             17:0]       residual0_q;
  logic signed [             27:0]       corr0_q;
  logic        [ST_CORR1:ST_STEP1][16:0] step1_q;
  /* verilator lint_off UNUSEDSIGNAL */  // dropped low bits and sign extension
  logic        [             27:0]       residual0_full;
  logic signed [             17:0]       step1_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  assign residual0_full = ONE_26 - {1'b0, prod0_q};
  assign step1_sum = {1'b0, seed_q[ST_CORR0], 8'd0} + 18'(corr0_q >>> 14);

  always_ff @(posedge clk) begin
    if (en) begin
      prod0_q           <= mantissa_q[ST_SEED][36:19] * seed_q[ST_SEED];
      residual0_q       <= residual0_full[21:4];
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
  logic        [52:0] residual1_full;
  logic signed [25:0] step2_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  kcf_excess_mul #(
      .CFG(CFG),
      .A_W(35),
      .B_W(17)
  ) u_prod1 (
      .clk    (clk),
      .en     (en),
      .a      (mantissa_q[ST_STEP1][36:2]),
      .b      (step1_q[ST_STEP1]),
      .product(prod1)
  );

  assign residual1_full = ONE_51 - {1'b0, prod1};
  assign step2_sum = {2'b0, step1_q[ST_CORR1], 7'd0} + 26'(corr1_q >>> 23);

  always_ff @(posedge clk) begin
    if (en) begin
      residual1_q <= residual1_full[38:21];
      corr1_q  <= $signed({1'b0, step1_q[ST_RESIDUAL1]}) * residual1_q;
      recip    <= step2_sum[24:0];
    end
  end

  assign shift = shift_q[ST_STEP2];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // reset also disables the assertions

  // A live stage holds a valid request with a nonzero value
  logic [ST_STEP2:ST_ZEROS] live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= '0;
    end else if (en) begin
      live_q <= {live_q[ST_STEP2-1:ST_ZEROS], valid && value != '0};
    end
  end

  a_mant_range :
  assert property (@(posedge clk) disable iff (!rst_n) live_q[ST_NORM] |-> mantissa_q[ST_NORM][36]);

  a_residual0_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    live_q[ST_PROD0] |-> residual0_full[27:21] == '0 || residual0_full[27:21] == '1);

  a_residual1_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    live_q[ST_PROD1] |-> residual1_full[52:38] == '0 || residual1_full[52:38] == '1);

  a_recip_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    live_q[ST_STEP2] |-> recip[24:23] == 2'b01 || recip == 25'd8388607);

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
