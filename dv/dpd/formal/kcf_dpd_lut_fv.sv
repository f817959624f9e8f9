// =============================================================================
// kcf_dpd_lut_fv.sv
// Formal harness of the gain tables at a reduced size
// =============================================================================

module kcf_dpd_lut_fv #(
    parameter int unsigned LANES    = 2,
    parameter int unsigned BRANCHES = 2
) (
    input logic                                                    clk,
    input logic                                                    rst_n,
    input logic                                                    step,
    input logic                                                    bypass,
    input kcf_dpd_pkg::kcf_dpd_pos_t     [BRANCHES-1:0][LANES-1:0] pos,
    input kcf_dpd_pkg::kcf_dpd_lut_req_t                           lut_req
);

  import kcf_dpd_pkg::*;

  // ---------------------------------------------------------------------------
  // Types of the reduced size
  // ---------------------------------------------------------------------------

  localparam kcf_dpd_cfg_t CFG = '{lanes: LANES, branches: BRANCHES};

  typedef kcf_dpd_branch_t [BRANCHES-1:0] settings_t;

  typedef struct packed {
    kcf_dpd_tag_t                           tag;
    kcf_dpd_pos_t [BRANCHES-1:0][LANES-1:0] pos;
  } env_t;

  typedef struct packed {
    kcf_dpd_tag_t                            tag;
    settings_t                               settings;
    kcf_dpd_coef_t [BRANCHES-1:0][LANES-1:0] gain;
  } out_t;

  // ---------------------------------------------------------------------------
  // Envelope tap and unit under proof
  // ---------------------------------------------------------------------------

  // The tap takes the bank in force at each step, as kcf_dpd_env does
  env_t                env_q;
  logic                active_bank;
  settings_t           active_settings;
  kcf_dpd_lut_status_t lut_status;
  /* verilator lint_off UNUSEDSIGNAL */  // the bound checker reads the outputs
  out_t                lut_out;
  kcf_dpd_lut_rsp_t    lut_rsp;
  logic                swap_done;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      env_q <= '0;
    end else if (step) begin
      env_q.tag.bank   <= active_bank;
      env_q.tag.bypass <= bypass;
      env_q.pos        <= pos;
    end
  end

  kcf_dpd_lut #(
      .CFG       (CFG),
      .env_t     (env_t),
      .out_t     (out_t),
      .settings_t(settings_t)
  ) u_lut (
      .clk            (clk),
      .rst_n          (rst_n),
      .step           (step),
      .env_in         (env_q),
      .lut_out        (lut_out),
      .active_bank    (active_bank),
      .active_settings(active_settings),
      .lut_req        (lut_req),
      .lut_rsp        (lut_rsp),
      .lut_status     (lut_status),
      .swap_done      (swap_done)
  );

  // ---------------------------------------------------------------------------
  // Reset in the first cycle
  // ---------------------------------------------------------------------------

  // The only initial value in the proof, so every other register starts from
  // any value and is set by the reset in the first cycle
  /* verilator lint_off PROCASSINIT */
  logic started = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------

  // Requests come from the register block, one at a time and never in a
  // response cycle, and nothing moves while the block is in reset.
  // Positions are those of the envelope unit.
  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    if (!rst_n) begin
      assume (!step);
      assume (!lut_req.valid);
    end
    if (lut_req.valid) begin
      assume (!lut_rsp.valid);
      assume (lut_req.op == LUT_TABLE_WRITE || lut_req.op == LUT_TABLE_READ
              || lut_req.op == LUT_SETTING_WRITE || lut_req.op == LUT_SETTING_READ
              || lut_req.op == LUT_SWAP);
      assume (32'(lut_req.branch) < BRANCHES);
      assume (32'(lut_req.entry) < ENTRIES);
    end
    for (int branch = 0; branch < BRANCHES; branch++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        assume (pos[branch][lane].index < INDEX_W'(ENTRIES - 1)
                || pos[branch][lane].index == INDEX_W'(ENTRIES - 1)
                 && pos[branch][lane].frac == '0);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Harness lemmas
  // ---------------------------------------------------------------------------

  /* verilator lint_off SYNCASYNCNET */  // reset also disables the lemmas

  for (genvar branch = 0; branch < BRANCHES; branch++) begin : g_branch
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      l_tap_range :
      assert property (@(posedge clk) disable iff (!rst_n)
        env_q.pos[branch][lane].index <= INDEX_W'(ENTRIES - 1));
    end
  end

  l_status :
  assert property (@(posedge clk) disable iff (!rst_n)
    lut_status.active_bank == active_bank && active_settings == u_lut.settings_q[active_bank]);

  // Every branch checker follows the same beats as the unit checker
  for (genvar branch = 0; branch < BRANCHES; branch++) begin : g_link
    for (genvar stage = 1; stage <= LUT_LAT; stage++) begin : g_stage
      l_branch_beats :
      assert property (@(posedge clk) disable iff (!rst_n)
        u_lut.g_branch[branch].u_branch.u_branch_props.bank_q[stage]
          == u_lut.u_lut_props.flight_q[stage].bank
          && u_lut.g_branch[branch].u_branch.u_branch_props.live_q[stage]
          == u_lut.u_lut_props.live_q[stage]);
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------

  // A beat of the old bank leaves after a swap, a write is refused while the
  // swap is pending, and a write is accepted in the cycle after it ends
  logic pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
    end else begin
      pending_q <= lut_status.pending;
    end
  end

  c_old_bank_out :
  cover property (@(posedge clk) disable iff (!rst_n)
    lut_status.pending && lut_out.tag.bank != active_bank && u_lut.u_lut_props.live_q[LUT_LAT]);

  c_write_refused :
  cover property (@(posedge clk) disable iff (!rst_n)
    lut_rsp.valid && lut_rsp.refused && lut_status.pending);

  c_write_after_pending :
  cover property (@(posedge clk) disable iff (!rst_n)
    pending_q && !lut_status.pending && lut_req.valid && lut_req.op == LUT_TABLE_WRITE);

  /* verilator lint_on SYNCASYNCNET */

endmodule
