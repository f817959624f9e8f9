// =============================================================================
// kcf_dpd_env.sv
// Sample amplitude, table position and envelope delay
// =============================================================================

module kcf_dpd_env #(
    parameter kcf_dpd_pkg::kcf_dpd_cfg_t CFG = kcf_dpd_pkg::KCF_DPD_CFG
) (
    input  logic                                                                   clk,
    input  logic                                                                   rst_n,
    input  logic                                                                   step,
    input  kcf_dpd_pkg::kcf_dpd_beat_t                                             in_beat,
    input  logic                                                                   bypass,
    input  logic                                                                   active_bank,
    input  kcf_dpd_pkg::kcf_dpd_settings_t                                         active_settings,
    output kcf_dpd_pkg::kcf_dpd_env_t                                              env_out,
    output logic                           [CFG.lanes-1:0][kcf_dpd_pkg::AMP_W-1:0] amp_out
);

  import kcf_dpd_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes and stages
  // ---------------------------------------------------------------------------

  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned BRANCHES = CFG.branches;
  localparam int unsigned SQUARE_W = 2 * SAMPLE_W - 1;
  localparam int unsigned ROOT_BITS_PER_STAGE = 2;
  localparam int unsigned ROOT_STAGES = (POWER_W / 2) / ROOT_BITS_PER_STAGE;
  localparam int unsigned WINDOW = LANES + MAX_DELAY;

  localparam int unsigned ST_SQUARE = 1;
  localparam int unsigned ST_POWER = ST_SQUARE + 1;
  localparam int unsigned ST_ROOT = ST_POWER + ROOT_STAGES;
  localparam int unsigned ST_ENV = ST_ROOT + 1;

  // 4 S reaches 2^32 exactly when S reaches 2^30
  localparam int unsigned SAT_BIT = POWER_W - 2;
  localparam logic [AMPX_W-1:0] AMPX_FULL = AMPX_W'(1) << AMP_W;

  if (ST_ENV != ENV_LAT) begin : g_latency_check
    $error("kcf_dpd_env: the stages do not add up to ENV_LAT");
  end

  if (LANES != KCF_DPD_CFG.lanes || BRANCHES != KCF_DPD_CFG.branches) begin : g_cfg_check
    $error("kcf_dpd_env: CFG differs from the package types");
  end

  // ---------------------------------------------------------------------------
  // Power
  // ---------------------------------------------------------------------------

  logic [LANES-1:0][SQUARE_W-1:0] square_i_q;
  logic [LANES-1:0][SQUARE_W-1:0] square_q_q;
  logic [LANES-1:0][ POWER_W-1:0] power_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      square_i_q <= '0;
      square_q_q <= '0;
      power_q    <= '0;
    end else if (step) begin
      for (int lane = 0; lane < LANES; lane++) begin
        square_i_q[lane] <= SQUARE_W'(in_beat[lane].i * in_beat[lane].i);
        square_q_q[lane] <= SQUARE_W'(in_beat[lane].q * in_beat[lane].q);
        power_q[lane]    <= POWER_W'(square_i_q[lane]) + POWER_W'(square_q_q[lane]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Square root
  // ---------------------------------------------------------------------------

  logic [LANES-1:0][AMP_W-1:0] root;
  logic [ST_ROOT:ST_POWER+1][LANES-1:0] saturated_q;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    kcf_dpd_isqrt #(
        .CFG           (CFG),
        .RADICAND_W    (POWER_W),
        .BITS_PER_STAGE(ROOT_BITS_PER_STAGE)
    ) u_isqrt (
        .clk     (clk),
        .rst_n   (rst_n),
        .step    (step),
        .radicand({power_q[lane][SAT_BIT-1:0], 2'b00}),
        .root    (root[lane])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      saturated_q <= '0;
    end else if (step) begin
      for (int lane = 0; lane < LANES; lane++) begin
        saturated_q[ST_POWER+1][lane] <= |power_q[lane][POWER_W-1:SAT_BIT];
      end
      for (int st = ST_POWER + 2; st <= ST_ROOT; st++) begin
        saturated_q[st] <= saturated_q[st-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Extended amplitude
  // ---------------------------------------------------------------------------

  // The extended amplitude is the table position itself, index above frac
  logic [LANES-1:0][AMPX_W-1:0] amplitude;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      amplitude[lane] = saturated_q[ST_ROOT][lane] ? AMPX_FULL : AMPX_W'(root[lane]);
    end
  end

  // ---------------------------------------------------------------------------
  // Envelope delay line
  // ---------------------------------------------------------------------------

  // Samples by age, youngest first: the beat at stage ST_ROOT, last lane
  // first, then the MAX_DELAY samples before it
  logic [MAX_DELAY-1:0][AMPX_W-1:0] history_q;
  logic [   WINDOW-1:0][AMPX_W-1:0] window;

  always_comb begin
    for (int age = 0; age < WINDOW; age++) begin
      window[age] = (age < LANES) ? amplitude[LANES-1-age] : history_q[age-LANES];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_q <= '0;
    end else if (step) begin
      for (int age = 0; age < MAX_DELAY; age++) begin
        history_q[age] <= window[age];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Envelope tap
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      env_out <= '0;
      amp_out <= '0;
    end else if (step) begin
      env_out.tag.bank   <= active_bank;
      env_out.tag.bypass <= bypass;
      for (int branch = 0; branch < BRANCHES; branch++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          env_out.pos[branch][lane] <=
              kcf_dpd_pos_t'(window[LANES-1-lane+int'(active_settings[branch].env_delay)]);
        end
      end
      for (int lane = 0; lane < LANES; lane++) begin
        amp_out[lane] <= saturated_q[ST_ROOT][lane] ? '1 : root[lane];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // reset also disables the assertions

  // The position never passes full scale, and full scale has no fraction
  for (genvar branch = 0; branch < BRANCHES; branch++) begin : g_branch_check
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_check
      a_pos_range :
      assert property (@(posedge clk) disable iff (!rst_n)
        env_out.pos[branch][lane].index < INDEX_W'(ENTRIES - 1)
          || (env_out.pos[branch][lane].index == INDEX_W'(ENTRIES - 1)
           && env_out.pos[branch][lane].frac == '0));
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_amp_check
    a_amp_history :
    assert property (@(posedge clk) disable iff (!rst_n)
      AMPX_W'(amp_out[lane]) == ((history_q[LANES-1-lane] == AMPX_FULL)
        ? AMPX_FULL - 1 : history_q[LANES-1-lane]));
  end

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
