// =============================================================================
// kcf_dpd_isqrt.sv
// Pipelined integer square root, rounded down
// =============================================================================

module kcf_dpd_isqrt #(
    // The root does not depend on the build
    /* verilator lint_off UNUSEDPARAM */
    parameter kcf_dpd_pkg::kcf_dpd_cfg_t CFG            = kcf_dpd_pkg::KCF_DPD_CFG,
    /* verilator lint_on UNUSEDPARAM */
    parameter int unsigned               RADICAND_W     = 32,
    parameter int unsigned               BITS_PER_STAGE = 2
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    step,
    input  logic [  RADICAND_W-1:0] radicand,
    output logic [RADICAND_W/2-1:0] root
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------

  localparam int unsigned ROOT_W = RADICAND_W / 2;
  localparam int unsigned STAGES = ROOT_W / BITS_PER_STAGE;
  localparam int unsigned REM_W = ROOT_W + 1;
  localparam int unsigned TRIAL_W = REM_W + 2;

  if (RADICAND_W % 2 != 0 || ROOT_W % BITS_PER_STAGE != 0) begin : g_size_check
    $error("kcf_dpd_isqrt: the root must split into whole stages");
  end

  typedef struct packed {
    logic [REM_W-1:0]      remainder;
    logic [ROOT_W-1:0]     root;
    logic [RADICAND_W-1:0] rest;
  } state_t;

  // ---------------------------------------------------------------------------
  // One root bit
  // ---------------------------------------------------------------------------

  // The remainder never exceeds twice the partial root, so it fits REM_W bits
  // and every trial subtraction is TRIAL_W bits wide.
  function automatic state_t root_bit(input state_t state);
    logic   [TRIAL_W-1:0] partial;
    logic   [TRIAL_W-1:0] trial;
    logic   [  TRIAL_W:0] diff;
    state_t               next;

    partial = {state.remainder, state.rest[RADICAND_W-1-:2]};
    trial   = TRIAL_W'({state.root, 2'b01});
    diff    = {1'b0, partial} - {1'b0, trial};

    next.rest = state.rest << 2;
    if (!diff[TRIAL_W]) begin
      next.remainder = diff[REM_W-1:0];
      next.root      = {state.root[ROOT_W-2:0], 1'b1};
    end else begin
      next.remainder = partial[REM_W-1:0];
      next.root      = {state.root[ROOT_W-2:0], 1'b0};
    end
    return next;
  endfunction

  // ---------------------------------------------------------------------------
  // Pipeline
  // ---------------------------------------------------------------------------

  state_t [STAGES:1] stage_q;
  state_t [STAGES:1] stage_d;

  always_comb begin
    for (int st = 1; st <= STAGES; st++) begin
      stage_d[st] = (st == 1) ? '{remainder: '0, root: '0, rest: radicand} : stage_q[st-1];
      for (int bit_index = 0; bit_index < BITS_PER_STAGE; bit_index++) begin
        stage_d[st] = root_bit(stage_d[st]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q <= '0;
    end else if (step) begin
      stage_q <= stage_d;
    end
  end

  assign root = stage_q[STAGES].root;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // reset also disables the assertions

  // Every stage has consumed its radicand bits and keeps the remainder bound
  for (genvar st = 1; st <= STAGES; st++) begin : g_stage
    a_rest_consumed :
    assert property (@(posedge clk) disable iff (!rst_n)
      stage_q[st].rest[2*BITS_PER_STAGE*st-1:0] == '0);

    a_remainder_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
      stage_q[st].remainder <= {stage_q[st].root, 1'b0});
  end

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
