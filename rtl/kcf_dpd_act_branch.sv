// =============================================================================
// kcf_dpd_act_branch.sv
// Data tap and complex product of one branch
// =============================================================================

module kcf_dpd_act_branch #(
    parameter kcf_dpd_pkg::kcf_dpd_cfg_t CFG = kcf_dpd_pkg::KCF_DPD_CFG
) (
    input logic clk,
    input logic rst_n,
    input logic step,
    input kcf_dpd_pkg::kcf_dpd_iq_t [CFG.lanes-1:0][kcf_dpd_pkg::MAX_DELAY:0] taps,
    input logic enable,
    input logic [kcf_dpd_pkg::DELAY_W-1:0] data_delay,
    input kcf_dpd_pkg::kcf_dpd_coef_t [CFG.lanes-1:0] gain,
    output logic [CFG.lanes-1:0][1:0][kcf_dpd_pkg::PROD_W-1:0] term
);

  import kcf_dpd_pkg::*;

  // ---------------------------------------------------------------------------
  // Constants and types
  // ---------------------------------------------------------------------------

  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned MUL_W = SAMPLE_W + COEF_W;

  typedef struct packed {
    logic signed [MUL_W-1:0] ii;
    logic signed [MUL_W-1:0] qq;
    logic signed [MUL_W-1:0] iq;
    logic signed [MUL_W-1:0] qi;
  } product_t;

  // ---------------------------------------------------------------------------
  // Sample select
  // ---------------------------------------------------------------------------

  // A disabled branch takes a zero sample, so its product and sum are zero.
  kcf_dpd_iq_t   [LANES-1:0] sample_q;
  kcf_dpd_coef_t [LANES-1:0] gain_q;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_select
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        sample_q[lane] <= '0;
        gain_q[lane]   <= '0;
      end else if (step) begin
        sample_q[lane] <= enable ? taps[lane][data_delay] : '0;
        gain_q[lane]   <= gain[lane];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Complex products
  // ---------------------------------------------------------------------------

  // term[lane][0] is the real part and term[lane][1] the imaginary part
  product_t [LANES-1:0] product_q;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_product
    kcf_dpd_iq_t   x;
    kcf_dpd_coef_t f;

    assign x = sample_q[lane];
    assign f = gain_q[lane];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        product_q[lane] <= '0;
        term[lane]      <= '0;
      end else if (step) begin
        product_q[lane].ii <= MUL_W'(x.i) * MUL_W'(f.i);
        product_q[lane].qq <= MUL_W'(x.q) * MUL_W'(f.q);
        product_q[lane].iq <= MUL_W'(x.i) * MUL_W'(f.q);
        product_q[lane].qi <= MUL_W'(x.q) * MUL_W'(f.i);
        term[lane][0] <= PROD_W'(product_q[lane].ii) - PROD_W'(product_q[lane].qq);
        term[lane][1] <= PROD_W'(product_q[lane].iq) + PROD_W'(product_q[lane].qi);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // reset also disables the assertions

  // The products of a disabled branch are zero
  logic [1:0] enable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= '0;
    end else if (step) begin
      enable_q <= {enable_q[0], enable};
    end
  end

  a_disabled_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !enable_q[1] |-> product_q == '0);

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
