// =============================================================================
// kcf_alloc.sv
// Peak merging and generator reservations
// =============================================================================

module kcf_alloc #(
    parameter kcf_pkg::kcf_cfg_t CFG    = kcf_pkg::KCF_CFG,
    parameter type               peak_t = kcf_pkg::kcf_peak_t,
    parameter type               req_t  = kcf_pkg::kcf_excess_req_t
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   en,
    input  peak_t                  [CFG.lanes-1:0] peak,
    input  logic                                   peak_win,
    input  kcf_pkg::kcf_winctx_t   [          1:0] ctx,
    output req_t                                   req,
    output kcf_pkg::kcf_peak_evt_t                 evt,
    output logic                   [          1:0] bank_busy
);

  import kcf_pkg::*;

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------

  localparam int unsigned PEAKS = CFG.lanes;
  localparam int unsigned GENS = CFG.generators;
  localparam int unsigned BEAT_STEP = 2 * CFG.lanes;
  localparam int unsigned DIST_W = GUARD_W + 1;
  localparam int unsigned DIST_MAX = 2 ** DIST_W - 1;
  localparam int unsigned BUSY_BEATS = gen_busy_beats(CFG);
  localparam int unsigned HOLD_BEATS = bank_hold_beats(CFG);
  localparam int unsigned BUSY_W = $clog2(BUSY_BEATS);
  localparam int unsigned HOLD_W = $clog2(HOLD_BEATS + 1);

  // The three detection samples close both the peak and the request struct
  localparam int unsigned SAMPLES_W = 3 * $bits(kcf_det_iq_t);

  // A generator keeps at most its current hold and the one before it
  if (HOLD_BEATS >= 2 * BUSY_BEATS) begin : g_hold_check
    $error("bank hold spans more than two reservations");
  end

  if (GENS > 2 ** GEN_IDX_W) begin : g_gen_check
    $error("generator count exceeds the index width");
  end

  typedef struct packed {
    logic                 win;
    logic [POS_W-1:0]     pos;
    logic                 bank;
    logic [THR_W-1:0]     threshold;
    logic [SAMPLES_W-1:0] samples;
  } peak_data_t;

  typedef struct packed {
    logic               eligible;
    logic [GUARD_W-1:0] guard;
    peak_data_t         data;
  } peak_ctx_t;

  typedef struct packed {
    logic win;
    logic bank_valid;
    logic bank;
  } beat_ctx_t;

  // ---------------------------------------------------------------------------
  // Stage 1: window context lookup
  // ---------------------------------------------------------------------------

  peak_ctx_t [PEAKS-1:0] in_peak;
  beat_ctx_t             in_beat;
  peak_ctx_t [PEAKS-1:0] s1_peak;
  beat_ctx_t             s1_beat;

  always_comb begin
    for (int k = 0; k < PEAKS; k++) begin
      in_peak[k].eligible = peak[k].valid && ctx[peak[k].win].enable && ctx[peak[k].win].bank_valid;
      in_peak[k].guard = ctx[peak[k].win].guard;
      in_peak[k].data.win = peak[k].win;
      in_peak[k].data.pos = peak[k].pos;
      in_peak[k].data.bank = ctx[peak[k].win].bank;
      in_peak[k].data.threshold = ctx[peak[k].win].threshold;
      in_peak[k].data.samples = peak[k][SAMPLES_W-1:0];
    end

    in_beat.win        = peak_win;
    in_beat.bank_valid = ctx[peak_win].bank_valid;
    in_beat.bank       = ctx[peak_win].bank;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_peak <= '0;
      s1_beat <= '0;
    end else if (en) begin
      s1_peak <= in_peak;
      s1_beat <= in_beat;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: guard merge against the last accepted peak
  // ---------------------------------------------------------------------------

  // Distance from the last accepted peak to position 0 of the stage 2 beat
  logic       [DIST_W-1:0]           dist_q;
  logic       [DIST_W-1:0]           dist_d;
  logic       [ PEAKS-1:0][DIST_W:0] distance;
  logic       [ PEAKS-1:0]           accept_vec;
  logic                              taken;
  peak_data_t                        taken_peak;
  logic       [       1:0]           merged_count;

  logic                              s2_accept;
  peak_data_t                        s2_peak;
  logic       [       1:0]           s2_merged;
  beat_ctx_t                         s2_beat;

  always_comb begin
    taken        = 1'b0;
    taken_peak   = '0;
    merged_count = '0;
    accept_vec   = '0;

    for (int k = 0; k < PEAKS; k++) begin
      if (taken) begin
        distance[k] = (DIST_W + 1)'(s1_peak[k].data.pos) - (DIST_W + 1)'(taken_peak.pos);
      end else begin
        distance[k] = (DIST_W + 1)'(dist_q) + (DIST_W + 1)'(s1_peak[k].data.pos);
      end

      if (s1_peak[k].eligible) begin
        if (distance[k] <= (DIST_W + 1)'(s1_peak[k].guard)) begin
          merged_count = merged_count + 2'd1;
        end else begin
          accept_vec[k] = 1'b1;
          if (!taken) begin
            taken      = 1'b1;
            taken_peak = s1_peak[k].data;
          end
        end
      end
    end

    if (taken) begin
      dist_d = DIST_W'(BEAT_STEP) - DIST_W'(taken_peak.pos);
    end else if (dist_q > DIST_W'(DIST_MAX - BEAT_STEP)) begin
      dist_d = DIST_W'(DIST_MAX);
    end else begin
      dist_d = dist_q + DIST_W'(BEAT_STEP);
    end
  end

  // After reset no peak has been accepted, so the distance starts saturated
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dist_q    <= DIST_W'(DIST_MAX);
      s2_accept <= 1'b0;
      s2_peak   <= '0;
      s2_merged <= '0;
      s2_beat   <= '0;
    end else if (en) begin
      dist_q    <= dist_d;
      s2_accept <= taken;
      s2_peak   <= taken_peak;
      s2_merged <= merged_count;
      s2_beat   <= s1_beat;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: generator assignment and reservations
  // ---------------------------------------------------------------------------

  function automatic logic [HOLD_W-1:0] count_down(logic [HOLD_W-1:0] count);
    return (count == '0) ? '0 : count - HOLD_W'(1);
  endfunction

  logic [     GENS-1:0][BUSY_W-1:0] busy_count;
  logic [     GENS-1:0][HOLD_W-1:0] hold_count;
  logic [     GENS-1:0]             hold_bank;
  logic [     GENS-1:0][HOLD_W-1:0] old_hold_count;
  logic [     GENS-1:0]             old_hold_bank;

  logic [     GENS-1:0]             free_vec;
  logic [     GENS-1:0]             lowest_free;
  logic [     GENS-1:0]             grant;
  logic [GEN_IDX_W-1:0]             grant_index;
  logic                             dropped;

  always_comb begin
    for (int g = 0; g < GENS; g++) begin
      free_vec[g] = (busy_count[g] == '0);
    end

    lowest_free = free_vec & (~free_vec + GENS'(1));
    grant       = s2_accept ? lowest_free : '0;
    dropped     = s2_accept && (free_vec == '0);

    grant_index = '0;
    for (int g = 0; g < GENS; g++) begin
      if (lowest_free[g]) begin
        grant_index = GEN_IDX_W'(g);
      end
    end
  end

  // A generator reassigned while its last bank hold runs keeps that hold in
  // its old slot, because the previous pulse may still be reading that bank.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_count     <= '0;
      hold_count     <= '0;
      hold_bank      <= '0;
      old_hold_count <= '0;
      old_hold_bank  <= '0;
    end else if (en) begin
      for (int g = 0; g < GENS; g++) begin
        if (grant[g]) begin
          busy_count[g]     <= BUSY_W'(BUSY_BEATS - 1);
          hold_count[g]     <= HOLD_W'(HOLD_BEATS);
          hold_bank[g]      <= s2_peak.bank;
          old_hold_count[g] <= count_down(hold_count[g]);
          old_hold_bank[g]  <= hold_bank[g];
        end else begin
          busy_count[g]     <= (busy_count[g] == '0) ? '0 : busy_count[g] - BUSY_W'(1);
          hold_count[g]     <= count_down(hold_count[g]);
          old_hold_count[g] <= count_down(old_hold_count[g]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Bank holds
  // ---------------------------------------------------------------------------

  // Beats between the input and the assignment hold their window's bank too
  always_comb begin
    bank_busy = '0;

    for (int g = 0; g < GENS; g++) begin
      if (hold_count[g] != '0) begin
        bank_busy[hold_bank[g]] = 1'b1;
      end
      if (old_hold_count[g] != '0) begin
        bank_busy[old_hold_bank[g]] = 1'b1;
      end
    end

    if (in_beat.bank_valid) begin
      bank_busy[in_beat.bank] = 1'b1;
    end
    if (s1_beat.bank_valid) begin
      bank_busy[s1_beat.bank] = 1'b1;
    end
    if (s2_beat.bank_valid) begin
      bank_busy[s2_beat.bank] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Stages 3 and 4: request and event outputs
  // ---------------------------------------------------------------------------

  kcf_excess_req_t s3_req;
  kcf_peak_evt_t   s3_evt;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_req <= '0;
      s3_evt <= '0;
      req    <= '0;
      evt    <= '0;
    end else if (en) begin
      s3_req.valid          <= s2_accept && !dropped;
      s3_req.win            <= s2_peak.win;
      s3_req.pos            <= s2_peak.pos;
      s3_req.gen            <= grant_index;
      s3_req.bank           <= s2_peak.bank;
      s3_req.threshold      <= s2_peak.threshold;
      s3_req[SAMPLES_W-1:0] <= s2_peak.samples;

      s3_evt.win            <= s2_beat.win;
      s3_evt.merged         <= s2_merged;
      s3_evt.accepted       <= s2_accept;
      s3_evt.dropped        <= dropped;

      req                   <= s3_req;
      evt                   <= s3_evt;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // reset also disables the assertions

  for (genvar k = 0; k < PEAKS; k++) begin : g_peak_assert
    a_guard_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      en && s1_peak[k].eligible |->
        s1_peak[k].guard >= GUARD_W'(GUARD_MIN) && s1_peak[k].guard <= GUARD_W'(GUARD_MAX));
  end

  a_one_accept :
  assert property (@(posedge clk) disable iff (!rst_n) en |-> $onehot0(accept_vec));

  a_grant_free :
  assert property (@(posedge clk) disable iff (!rst_n) en |-> (grant & ~free_vec) == '0);

  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) en |-> $onehot0(grant));

  a_grant_lowest :
  assert property (@(posedge clk) disable iff (!rst_n)
    en && s2_accept && free_vec != '0 |-> grant == (free_vec & ~(free_vec - GENS'(1))));

  a_grant_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) en && !s2_accept |-> grant == '0);

  for (genvar g = 0; g < GENS; g++) begin : g_gen_assert
    a_busy_range :
    assert property (@(posedge clk) disable iff (!rst_n) busy_count[g] <= BUSY_W'(BUSY_BEATS - 1));

    a_hold_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      hold_count[g] <= HOLD_W'(HOLD_BEATS) && old_hold_count[g] <= HOLD_W'(HOLD_BEATS));

    a_hold_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
      en && grant[g] |-> old_hold_count[g] <= HOLD_W'(1));

    a_busy_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      busy_count[g] != '0 |-> hold_count[g] != '0);
  end

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
