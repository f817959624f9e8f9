// =============================================================================
// kcf_alloc.sv
// Peak merging and generator reservations
// =============================================================================

module kcf_alloc #(
    parameter kcf_pkg::kcf_cfg_t CFG       = kcf_pkg::KCF_CFG,
    parameter int unsigned       ITERATION = 0,
    parameter type               peak_t    = kcf_pkg::kcf_peak_t,
    parameter type               req_t     = kcf_pkg::kcf_excess_req_t
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   en,
    input  peak_t                  [CFG.lanes-1:0] peak,
    input  logic                                   peak_win,
    input  kcf_pkg::kcf_winctx_t   [          1:0] ctx,
    input  kcf_pkg::kcf_levels_t   [          1:0] level_ctx,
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
  localparam int unsigned GAP_W = DIST_W + 2;
  localparam int unsigned FREE_W = $clog2(GENS + 1);
  localparam bit FIRST = (ITERATION == 0);

  // The three detection samples close both the peak and the request struct
  localparam int unsigned SAMPLES_W = 3 * $bits(kcf_det_iq_t);

  // A generator keeps at most its current hold and the one before it
  if (HOLD_BEATS >= 2 * BUSY_BEATS) begin : g_hold_check
    $error("bank hold spans more than two reservations");
  end

  if (GENS > 2 ** GEN_IDX_W) begin : g_gen_check
    $error("generator count exceeds the index width");
  end

  if (ITERATION >= CFG.iterations) begin : g_iteration_check
    $error("iteration index beyond the build");
  end

  // Two peaks of one beat are closer than the start guard, so a start
  // blocks every later peak of its beat
  if (BEAT_STEP - 1 > START_GUARD) begin : g_start_guard_check
    $error("start guard is shorter than a beat");
  end

  typedef struct packed {
    logic                 win;
    logic [POS_W-1:0]     pos;
    logic                 bank;
    logic [THR_W-1:0]     threshold;
    logic [LEVEL_W-1:0]   level;
    logic [SAMPLES_W-1:0] samples;
  } peak_data_t;

  typedef struct packed {
    logic               eligible;
    logic               guarded;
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
      in_peak[k].guarded = peak[k].guarded;
      in_peak[k].guard = ctx[peak[k].win].guard;
      in_peak[k].data.win = peak[k].win;
      in_peak[k].data.pos = peak[k].pos;
      in_peak[k].data.bank = ctx[peak[k].win].bank;
      in_peak[k].data.threshold = ctx[peak[k].win].threshold;
      in_peak[k].data.level = level_ctx[peak[k].win][ITERATION];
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
  // Stage 2: merge, primary and secondary peaks
  // ---------------------------------------------------------------------------

  // Distances from the last accepted primary peak and from the last started
  // peak to position 0 of the stage 2 beat. The start distance leaves out
  // the peak in stage 3, which is added below once its generator is known.
  logic       [DIST_W-1:0]            dist_q;
  logic       [DIST_W-1:0]            dist_d;
  logic       [DIST_W-1:0]            start_dist_q;
  logic       [DIST_W-1:0]            start_dist_d;
  logic       [DIST_W-1:0]            start_base;

  // The gaps wrap below zero inside a beat, and every sum with a later
  // position is positive again
  logic       [ GAP_W-1:0]            last_gap;
  logic       [ GAP_W-1:0]            start_gap;
  logic       [ PEAKS-1:0][GAP_W-1:0] since_last;
  logic       [ PEAKS-1:0][GAP_W-1:0] since_start;
  logic       [ PEAKS-1:0]            primary;
  logic       [ PEAKS-1:0]            accept_vec;
  logic                               taken;
  logic                               taken_primary;
  logic                               last_moved;
  logic       [ POS_W-1:0]            last_pos;
  peak_data_t                         taken_peak;
  logic       [       1:0]            merged_count;

  logic       [  GENS-1:0]            free_vec;
  logic       [  GENS-1:0]            near_free;
  logic       [FREE_W-1:0]            near_free_count;
  logic                               stage3_start;
  logic                               spare;

  logic                               s2_accept;
  logic                               s2_primary;
  peak_data_t                         s2_peak;
  logic       [       1:0]            s2_merged;
  beat_ctx_t                          s2_beat;

  function automatic logic [DIST_W-1:0] advance(logic [DIST_W-1:0] distance);
    if (distance > DIST_W'(DIST_MAX - BEAT_STEP)) begin
      return DIST_W'(DIST_MAX);
    end
    return distance + DIST_W'(BEAT_STEP);
  endfunction

  // Generators free for the stage 2 beat when it reaches stage 3 are those
  // whose count runs out now, less the one that stage 3 takes
  always_comb begin
    near_free_count = '0;
    for (int g = 0; g < GENS; g++) begin
      near_free_count = near_free_count + FREE_W'(near_free[g]);
    end

    stage3_start = s2_accept && (free_vec != '0);
    start_base   = stage3_start ? DIST_W'(BEAT_STEP) - DIST_W'(s2_peak.pos) : start_dist_q;

    if (stage3_start) begin
      spare = near_free_count > FREE_W'(GEN_RESERVE + 1);
    end else begin
      spare = near_free_count > FREE_W'(GEN_RESERVE);
    end
  end

  // A primary peak moves m_last even where it is merged next to a start
  always_comb begin
    last_gap      = GAP_W'(dist_q);
    start_gap     = GAP_W'(start_base);
    taken         = 1'b0;
    taken_primary = 1'b0;
    taken_peak    = '0;
    last_moved    = 1'b0;
    last_pos      = '0;
    merged_count  = '0;
    accept_vec    = '0;

    for (int k = 0; k < PEAKS; k++) begin
      since_last[k]  = last_gap + GAP_W'(s1_peak[k].data.pos);
      since_start[k] = start_gap + GAP_W'(s1_peak[k].data.pos);
      primary[k]     = !s1_peak[k].guarded && since_last[k] > GAP_W'(s1_peak[k].guard);

      if (s1_peak[k].eligible && primary[k]) begin
        last_moved = 1'b1;
        last_pos   = s1_peak[k].data.pos;
        last_gap   = -GAP_W'(s1_peak[k].data.pos);
      end

      // A dropped primary blocks the rest of its beat as a start would,
      // because no generator is then left for a secondary peak
      if (s1_peak[k].eligible) begin
        if (since_start[k] <= GAP_W'(START_GUARD)) begin
          merged_count = merged_count + 2'd1;
        end else if (primary[k]) begin
          accept_vec[k] = 1'b1;
          taken         = 1'b1;
          taken_primary = 1'b1;
          taken_peak    = s1_peak[k].data;
          start_gap     = -GAP_W'(s1_peak[k].data.pos);
        end else if (!FIRST && spare) begin
          accept_vec[k] = 1'b1;
          taken         = 1'b1;
          taken_peak    = s1_peak[k].data;
          start_gap     = -GAP_W'(s1_peak[k].data.pos);
        end else begin
          merged_count = merged_count + 2'd1;
        end
      end
    end

    dist_d       = last_moved ? DIST_W'(BEAT_STEP) - DIST_W'(last_pos) : advance(dist_q);
    start_dist_d = advance(start_base);
  end

  // After reset no peak has been accepted or started, so both distances
  // start saturated
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dist_q       <= DIST_W'(DIST_MAX);
      start_dist_q <= DIST_W'(DIST_MAX);
      s2_accept    <= 1'b0;
      s2_primary   <= 1'b0;
      s2_peak      <= '0;
      s2_merged    <= '0;
      s2_beat      <= '0;
    end else if (en) begin
      dist_q       <= dist_d;
      start_dist_q <= start_dist_d;
      s2_accept    <= taken;
      s2_primary   <= taken_primary;
      s2_peak      <= taken_peak;
      s2_merged    <= merged_count;
      s2_beat      <= s1_beat;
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

  logic [     GENS-1:0]             lowest_free;
  logic [     GENS-1:0]             grant;
  logic [GEN_IDX_W-1:0]             grant_index;
  logic                             dropped;

  always_comb begin
    for (int g = 0; g < GENS; g++) begin
      free_vec[g]  = (busy_count[g] == '0);
      near_free[g] = (busy_count[g] <= BUSY_W'(1));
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
      s3_req.level          <= s2_peak.level;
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

  a_secondary_spare :
  assert property (@(posedge clk) disable iff (!rst_n)
    en && s2_accept && !s2_primary |-> $countones(
      free_vec
  ) > GEN_RESERVE);

  if (FIRST) begin : g_first_assert
    a_first_primary_only :
    assert property (@(posedge clk) disable iff (!rst_n) s2_accept |-> s2_primary);
  end

  a_secondary_not_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) en && dropped |-> s2_primary);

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
