// =============================================================================
// kcf_alloc_fv.sv
// Formal harness of the peak allocator
// =============================================================================

module kcf_alloc_fv #(
    parameter int unsigned GENERATORS       = kcf_pkg::KCF_CFG.generators,
    parameter int unsigned PULSE_BEATS      = kcf_pkg::KCF_CFG.pulse_beats,
    parameter int unsigned ITERATION        = 0,
    parameter bit          SECONDARY_COVERS = 1'b0
) (
    input logic                                              clk,
    input logic                                              rst_n,
    input logic                                              en,
    input kcf_pkg::kcf_peak_t   [kcf_pkg::KCF_CFG.lanes-1:0] peak,
    input logic                                              peak_win,
    input kcf_pkg::kcf_winctx_t [                       1:0] ctx,
    input kcf_pkg::kcf_levels_t [                       1:0] level_ctx
);

  import kcf_pkg::*;

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------

  // The build's configuration, with the generator count and pulse length
  // open to a reduced proof
  localparam kcf_cfg_t CFG = '{
      lanes: KCF_CFG.lanes,
      carriers: KCF_CFG.carriers,
      iterations: KCF_CFG.iterations,
      generators: GENERATORS,
      pulse_beats: PULSE_BEATS,
      slots: KCF_CFG.slots
  };

  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned GENS = CFG.generators;
  localparam int unsigned BUSY_BEATS = gen_busy_beats(CFG);
  localparam int unsigned HOLD_BEATS = bank_hold_beats(CFG);
  localparam int unsigned AGE_W = $clog2(HOLD_BEATS + 1);
  localparam int unsigned REC_W = 1 + POS_W + 1 + THR_W + LEVEL_W + 3 * $bits(kcf_det_iq_t);
  localparam int unsigned STEP = 2 * LANES;
  localparam int unsigned DIST_W = GUARD_W + 1;
  localparam int unsigned DIST_MAX = 2 ** DIST_W - 1;
  localparam int unsigned GAP_W = DIST_W + 2;
  localparam int unsigned FREE_W = $clog2(GENS + 1);

  typedef logic [REC_W-1:0] rec_bits_t;

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------

  // The outputs are checked by the bound property module
  /* verilator lint_off UNUSEDSIGNAL */
  kcf_excess_req_t       req;
  kcf_peak_evt_t         evt;
  logic            [1:0] bank_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  kcf_alloc #(
      .CFG      (CFG),
      .ITERATION(ITERATION)
  ) u_alloc (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (en),
      .peak     (peak),
      .peak_win (peak_win),
      .ctx      (ctx),
      .level_ctx(level_ctx),
      .req      (req),
      .evt      (evt),
      .bank_busy(bank_busy)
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

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // The cover runs hold the reset released and the enable high after the
  // first cycle, because their long traces take minutes with both inputs free.
  // This only removes traces, and the proofs leave both inputs free.
`ifdef KCF_COVER_STEADY
  always_comb begin
    if (started) begin
      assume (rst_n);
      assume (en);
    end
  end
`endif

  // ---------------------------------------------------------------------------
  // Detector outputs
  // ---------------------------------------------------------------------------

  // Peaks carry the window of their beat and come in position order, and an
  // enabled window has its guard in range.
  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      if (peak[k].valid) begin
        assume (peak[k].win == peak_win);
        assume (32'(peak[k].pos) < 2 * LANES);
      end
    end

    for (int k = 1; k < LANES; k++) begin
      if (peak[k].valid && peak[k-1].valid) begin
        assume (peak[k].pos > peak[k-1].pos);
      end
    end

    for (int p = 0; p < 2; p++) begin
      if (ctx[p].enable && ctx[p].bank_valid) begin
        assume (ctx[p].guard >= GUARD_W'(GUARD_MIN));
        assume (ctx[p].guard <= GUARD_W'(GUARD_MAX));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assignment ages
  // ---------------------------------------------------------------------------

  // The lemmas below tie the unit's pipeline, counters and holds to the
  // checker's view from the ports, so that induction closes in a few steps
  // although the counters run for hundreds of enables. Each lemma is proved
  // like any property. They reach the checker through its bind instance name.
  function automatic logic [AGE_W-1:0] hold_left(logic [AGE_W-1:0] age);
    return (age >= AGE_W'(HOLD_BEATS)) ? '0 : AGE_W'(HOLD_BEATS - age);
  endfunction

  // Enables since the last and the previous assignment of each generator, as
  // seen from the requests, saturated where the hold has run out
  logic [GENS-1:0][AGE_W-1:0] last_age;
  logic [GENS-1:0]            last_bank;
  logic [GENS-1:0][AGE_W-1:0] prior_age;
  logic [GENS-1:0]            prior_bank;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int g = 0; g < GENS; g++) begin
        last_age[g]  <= AGE_W'(HOLD_BEATS);
        prior_age[g] <= AGE_W'(HOLD_BEATS);
      end
      last_bank  <= '0;
      prior_bank <= '0;
    end else if (en) begin
      for (int g = 0; g < GENS; g++) begin
        // A request is taken two enables after its assignment
        if (req.valid && req.gen == GEN_IDX_W'(g)) begin
          last_age[g] <= AGE_W'(2);
          last_bank[g] <= req.bank;
          prior_bank[g] <= last_bank[g];
          prior_age[g]  <= (last_age[g] < AGE_W'(HOLD_BEATS)) ? last_age[g] + AGE_W'(1) : last_age[g];
        end else begin
          if (last_age[g] < AGE_W'(HOLD_BEATS)) begin
            last_age[g] <= last_age[g] + AGE_W'(1);
          end
          if (prior_age[g] < AGE_W'(HOLD_BEATS)) begin
            prior_age[g] <= prior_age[g] + AGE_W'(1);
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pipeline lemmas
  // ---------------------------------------------------------------------------

  logic [GENS-1:0] pend_s3;
  logic [GENS-1:0] pend_req;
  logic [GENS-1:0] taken_s3;
  logic [GENS-1:0] below_s3;

  /* verilator lint_off SYNCASYNCNET */  // reset also disables the lemmas

  logic [3:0][LANES-1:0] stage_eligible;
  rec_bits_t [2:0][LANES-1:0] stage_peak;
  logic [3:0] stage_win;
  logic [3:0] stage_bank_valid;
  logic [3:0] stage_bank;
  logic [3:0][1:0] stage_count;
  logic [3:0][1:0] bank_eligible;

  always_comb begin
    for (int s = 0; s < 3; s++) begin
      for (int k = 0; k < LANES; k++) begin
        stage_peak[s][k] = u_alloc.u_alloc_props.line[s].peak[k];
      end
    end

    for (int s = 0; s < 4; s++) begin
      stage_eligible[s]   = u_alloc.u_alloc_props.line[s].eligible;
      stage_win[s]        = u_alloc.u_alloc_props.line[s].win;
      stage_bank_valid[s] = u_alloc.u_alloc_props.line[s].bank_valid;
      stage_bank[s]       = u_alloc.u_alloc_props.line[s].bank;
      stage_count[s]      = '0;
      bank_eligible[s]    = '0;
      for (int k = 0; k < LANES; k++) begin
        stage_count[s] = stage_count[s] + 2'(stage_eligible[s][k]);
        if (stage_eligible[s][k]) begin
          bank_eligible[s][u_alloc.u_alloc_props.line[s].peak[k].bank] = 1'b1;
        end
      end
    end
  end

  // Free generators at stages 2 and 3, and positions from the last start to
  // position 0 of the beats at stages 3 and 2
  function automatic logic [DIST_W-1:0] advance(logic [DIST_W-1:0] distance);
    return (distance > DIST_W'(DIST_MAX - STEP)) ? DIST_W'(DIST_MAX) : distance + DIST_W'(STEP);
  endfunction

  logic [FREE_W-1:0] free_now;
  logic [FREE_W-1:0] free_s3;
  logic [DIST_W-1:0] start_s3;
  logic [DIST_W-1:0] start_s2;

  always_comb begin
    free_now = '0;
    free_s3  = '0;
    for (int g = 0; g < GENS; g++) begin
      free_now = free_now + FREE_W'(u_alloc.free_vec[g]);
      free_s3  = free_s3 + FREE_W'(!taken_s3[g]);
    end

    start_s3 = req.valid ? DIST_W'(STEP) - DIST_W'(req.pos)
                         : advance(u_alloc.u_alloc_props.start_dist);
    start_s2 = u_alloc.s3_req.valid ? DIST_W'(STEP) - DIST_W'(u_alloc.s3_req.pos) : advance(start_s3);
  end

  // Request fields in the order of the beat line records
  rec_bits_t s2_rec;
  rec_bits_t s3_rec;
  logic      s2_match;
  logic      s3_match;
  logic      s2_primary;
  logic      s3_primary;

  always_comb begin
    s2_rec = u_alloc.s2_peak;
    s3_rec = {
      u_alloc.s3_req.win,
      u_alloc.s3_req.pos,
      u_alloc.s3_req.bank,
      u_alloc.s3_req.threshold,
      u_alloc.s3_req.level,
      u_alloc.s3_req.prev,
      u_alloc.s3_req.center,
      u_alloc.s3_req.next
    };
    s2_match   = 1'b0;
    s3_match   = 1'b0;
    s2_primary = 1'b0;
    s3_primary = 1'b0;
    for (int k = 0; k < LANES; k++) begin
      s2_match = s2_match || (stage_eligible[1][k] && stage_peak[1][k] == s2_rec);
      s3_match = s3_match || (stage_eligible[2][k] && stage_peak[2][k] == s3_rec);
      s2_primary = s2_primary || (stage_eligible[1][k] && stage_peak[1][k] == s2_rec
                                  && u_alloc.u_alloc_props.primary_line[1][k]);
      s3_primary = s3_primary || (stage_eligible[2][k] && stage_peak[2][k] == s3_rec
                                  && u_alloc.u_alloc_props.primary_line[2][k]);
    end
  end

  for (genvar s = 0; s < 4; s++) begin : g_stage_lemma
    for (genvar k = 0; k < LANES; k++) begin : g_lane
      l_peak_window :
      assert property (@(posedge clk) disable iff (!rst_n)
        !stage_eligible[s][k] || (u_alloc.u_alloc_props.line[s].peak[k].win == stage_win[s]
                               && stage_bank_valid[s]
                               && u_alloc.u_alloc_props.line[s].peak[k].bank == stage_bank[s]));
    end
    if (LANES == 2) begin : g_order
      l_peak_order :
      assert property (@(posedge clk) disable iff (!rst_n)
        !(stage_eligible[s] == 2'b11)
          || u_alloc.u_alloc_props.line[s].peak[1].pos > u_alloc.u_alloc_props.line[s].peak[0].pos);
    end
  end

  for (genvar s = 1; s < 4; s++) begin : g_primary_lemma
    l_primary_eligible :
    assert property (@(posedge clk) disable iff (!rst_n)
      (u_alloc.u_alloc_props.primary_line[s]
        & (~stage_eligible[s] | u_alloc.u_alloc_props.line[s].guarded)) == '0);
  end

  // Stage 1
  for (genvar k = 0; k < LANES; k++) begin : g_s1_lemma
    l_s1_eligible :
    assert property (@(posedge clk) disable iff (!rst_n)
      u_alloc.s1_peak[k].eligible == stage_eligible[0][k]);

    l_s1_data :
    assert property (@(posedge clk) disable iff (!rst_n) u_alloc.s1_peak[k].data == stage_peak[0][k]);

    l_s1_guard :
    assert property (@(posedge clk) disable iff (!rst_n)
      !u_alloc.s1_peak[k].eligible || (u_alloc.s1_peak[k].guard >= GUARD_W'(GUARD_MIN)
                                    && u_alloc.s1_peak[k].guard <= GUARD_W'(GUARD_MAX)));

    l_s1_class :
    assert property (@(posedge clk) disable iff (!rst_n)
      !stage_eligible[0][k]
        || (u_alloc.s1_peak[k].guarded == u_alloc.u_alloc_props.line[0].guarded[k]
         && u_alloc.s1_peak[k].guard == u_alloc.u_alloc_props.line[0].guard[k]));
  end

  l_s1_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    u_alloc.dist_q == u_alloc.u_alloc_props.last_dist);

  l_s1_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    u_alloc.s1_beat == {stage_win[0], stage_bank_valid[0], stage_bank[0]});

  // Stage 2
  l_s2_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    u_alloc.s2_beat == {stage_win[1], stage_bank_valid[1], stage_bank[1]});

  l_s2_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    3'(u_alloc.s2_merged) + 3'(u_alloc.s2_accept) == 3'(stage_count[1]));

  l_s2_source :
  assert property (@(posedge clk) disable iff (!rst_n) !u_alloc.s2_accept || s2_match);

  l_s2_primary :
  assert property (@(posedge clk) disable iff (!rst_n)
    !u_alloc.s2_accept || u_alloc.s2_primary == s2_primary);

  l_s2_spare :
  assert property (@(posedge clk) disable iff (!rst_n)
    !u_alloc.s2_accept || u_alloc.s2_primary || free_now > FREE_W'(GEN_RESERVE));

  l_s2_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
    !u_alloc.s2_accept || GAP_W'(start_s2) + GAP_W'(u_alloc.s2_peak.pos) > GAP_W'(START_GUARD));

  // Stage 3
  l_s3_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    3'(u_alloc.s3_evt.merged) + 3'(u_alloc.s3_evt.accepted) == 3'(stage_count[2]));

  l_s3_window :
  assert property (@(posedge clk) disable iff (!rst_n) u_alloc.s3_evt.win == stage_win[2]);

  l_s3_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    u_alloc.s3_req.valid == (u_alloc.s3_evt.accepted && !u_alloc.s3_evt.dropped));

  l_s3_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
    !u_alloc.s3_evt.dropped || u_alloc.s3_evt.accepted);

  l_s3_source :
  assert property (@(posedge clk) disable iff (!rst_n) !u_alloc.s3_req.valid || s3_match);

  l_s3_spare :
  assert property (@(posedge clk) disable iff (!rst_n)
    !u_alloc.s3_req.valid || s3_primary || free_s3 > FREE_W'(GEN_RESERVE));

  l_s3_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
    !u_alloc.s3_req.valid || GAP_W'(start_s3) + GAP_W'(u_alloc.s3_req.pos) > GAP_W'(START_GUARD));

  l_s3_drop_primary :
  assert property (@(posedge clk) disable iff (!rst_n)
    !u_alloc.s3_evt.dropped || (stage_eligible[2] & u_alloc.u_alloc_props.primary_line[2]) != '0);

  l_start_dist :
  assert property (@(posedge clk) disable iff (!rst_n) u_alloc.start_dist_q == advance(start_s2));

  if (ITERATION == 0) begin : g_first_lemma
    l_s2_first :
    assert property (@(posedge clk) disable iff (!rst_n) !u_alloc.s2_accept || u_alloc.s2_primary);

    l_s3_first :
    assert property (@(posedge clk) disable iff (!rst_n) !u_alloc.s3_req.valid || s3_primary);
  end

  if (GENS < 2 ** GEN_IDX_W) begin : g_index_lemma
    l_s3_index :
    assert property (@(posedge clk) disable iff (!rst_n)
      !u_alloc.s3_req.valid || 32'(u_alloc.s3_req.gen) < GENS);
  end

  // ---------------------------------------------------------------------------
  // Counter and hold lemmas
  // ---------------------------------------------------------------------------

  always_comb begin
    below_s3 = (GENS'(1) << u_alloc.s3_req.gen) - GENS'(1);
    for (int g = 0; g < GENS; g++) begin
      pend_s3[g]  = u_alloc.s3_req.valid && u_alloc.s3_req.gen == GEN_IDX_W'(g);
      pend_req[g] = req.valid && req.gen == GEN_IDX_W'(g);
      taken_s3[g] = pend_req[g] || last_age[g] < AGE_W'(BUSY_BEATS);
    end
  end

  for (genvar g = 0; g < GENS; g++) begin : g_gen_lemma
    logic [AGE_W-1:0] since_expect;
    logic [AGE_W-1:0] busy_expect;
    logic [AGE_W-1:0] hold_expect;
    logic hold_bank_expect;
    logic [AGE_W-1:0] old_expect;
    logic old_bank_expect;

    always_comb begin
      since_expect = (last_age[g] - AGE_W'(1) > AGE_W'(BUSY_BEATS)) ? AGE_W'(BUSY_BEATS)
                                                                   : last_age[g] - AGE_W'(1);
      if (pend_s3[g]) begin
        busy_expect = AGE_W'(BUSY_BEATS - 1);
      end else if (pend_req[g]) begin
        busy_expect = AGE_W'(BUSY_BEATS - 2);
      end else if (last_age[g] >= AGE_W'(BUSY_BEATS - 1)) begin
        busy_expect = '0;
      end else begin
        busy_expect = AGE_W'(BUSY_BEATS - 1) - last_age[g];
      end

      if (pend_s3[g]) begin
        hold_expect      = AGE_W'(HOLD_BEATS);
        hold_bank_expect = u_alloc.s3_req.bank;
        old_expect       = hold_left(last_age[g]);
        old_bank_expect  = last_bank[g];
      end else if (pend_req[g]) begin
        hold_expect      = AGE_W'(HOLD_BEATS - 1);
        hold_bank_expect = req.bank;
        old_expect       = hold_left(last_age[g]);
        old_bank_expect  = last_bank[g];
      end else begin
        hold_expect      = hold_left(last_age[g]);
        hold_bank_expect = last_bank[g];
        old_expect       = hold_left(prior_age[g]);
        old_bank_expect  = prior_bank[g];
      end
    end

    l_pending :
    assert property (@(posedge clk) disable iff (!rst_n) !(pend_s3[g] && pend_req[g]));

    l_age_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      last_age[g] >= AGE_W'(2) && last_age[g] <= AGE_W'(HOLD_BEATS)
        && prior_age[g] <= AGE_W'(HOLD_BEATS));

    l_age_s3 :
    assert property (@(posedge clk) disable iff (!rst_n)
      !pend_s3[g] || last_age[g] >= AGE_W'(BUSY_BEATS));

    l_age_req :
    assert property (@(posedge clk) disable iff (!rst_n)
      !pend_req[g] || last_age[g] >= AGE_W'(BUSY_BEATS + 1));

    l_age_spacing :
    assert property (@(posedge clk) disable iff (!rst_n)
      32'(prior_age[g]) >= HOLD_BEATS || 32'(prior_age[g]) >= 32'(last_age[g]) + BUSY_BEATS);

    l_since :
    assert property (@(posedge clk) disable iff (!rst_n)
      AGE_W'(u_alloc.u_alloc_props.since_req[g]) == since_expect);

    l_busy :
    assert property (@(posedge clk) disable iff (!rst_n)
      AGE_W'(u_alloc.busy_count[g]) == busy_expect);

    l_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      AGE_W'(u_alloc.hold_count[g]) == hold_expect
        && (hold_expect == '0 || u_alloc.hold_bank[g] == hold_bank_expect));

    l_old_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      AGE_W'(u_alloc.old_hold_count[g]) == old_expect
        && (old_expect == '0 || u_alloc.old_hold_bank[g] == old_bank_expect));

    // A generator below the one at stage 3 was not free at the assignment
    l_s3_lowest :
    assert property (@(posedge clk) disable iff (!rst_n)
      !(u_alloc.s3_req.valid && below_s3[g]) || taken_s3[g]);

    l_s3_drop :
    assert property (@(posedge clk) disable iff (!rst_n) !u_alloc.s3_evt.dropped || taken_s3[g]);

    // The checker's bank view is at least as recent as every open slot
    for (genvar k = 0; k < 2; k++) begin : g_bank
      l_bank_last :
      assert property (@(posedge clk) disable iff (!rst_n)
        !(last_bank[g] == k[0] && last_age[g] < AGE_W'(HOLD_BEATS))
          || 32'(u_alloc.u_alloc_props.since_bank[k]) < 32'(last_age[g]));

      l_bank_prior :
      assert property (@(posedge clk) disable iff (!rst_n)
        !(prior_bank[g] == k[0] && prior_age[g] < AGE_W'(HOLD_BEATS))
          || 32'(u_alloc.u_alloc_props.since_bank[k]) < 32'(prior_age[g]));
    end
  end

  // ---------------------------------------------------------------------------
  // Bank lemmas
  // ---------------------------------------------------------------------------

  // The newest request on an open bank still has its slot
  for (genvar k = 0; k < 2; k++) begin : g_bank_lemma
    logic [AGE_W-1:0] owner_age;
    logic             owner_found;

    always_comb begin
      owner_age   = AGE_W'(u_alloc.u_alloc_props.since_bank[k]) + AGE_W'(1);
      owner_found = 1'b0;
      for (int g = 0; g < GENS; g++) begin
        owner_found = owner_found || (last_bank[g] == k[0] && last_age[g] == owner_age)
                                  || (prior_bank[g] == k[0] && prior_age[g] == owner_age);
      end
    end

    l_bank_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      32'(u_alloc.u_alloc_props.since_bank[k]) <= HOLD_BEATS - 1);

    l_bank_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
      !u_alloc.u_alloc_props.hold_open[k] || owner_found);

    // Cycles with the bank idle meet no peak that later needs it
    l_low_step :
    assert property (@(posedge clk) disable iff (!rst_n)
      !u_alloc.u_alloc_props.low_step[k]
        || !(bank_eligible[0][k] || bank_eligible[1][k]
          || (u_alloc.s3_req.valid && u_alloc.s3_req.bank == k[0])
          || (req.valid && req.bank == k[0])));

    l_low_line0 :
    assert property (@(posedge clk) disable iff (!rst_n)
      !u_alloc.u_alloc_props.low_line[0][k]
        || !(bank_eligible[1][k] || bank_eligible[2][k] || (req.valid && req.bank == k[0])));

    l_low_line1 :
    assert property (@(posedge clk) disable iff (!rst_n)
      !u_alloc.u_alloc_props.low_line[1][k] || !(bank_eligible[2][k] || bank_eligible[3][k]));

    l_low_line2 :
    assert property (@(posedge clk) disable iff (!rst_n)
      !u_alloc.u_alloc_props.low_line[2][k] || !bank_eligible[3][k]);
  end

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------

  logic reuse_first_free;
  logic reuse_bank_held;

  always_comb begin
    reuse_first_free = 1'b0;
    reuse_bank_held  = 1'b0;
    for (int g = 0; g < GENS; g++) begin
      reuse_first_free = reuse_first_free || (pend_req[g] && last_age[g] == AGE_W'(BUSY_BEATS + 1));
      reuse_bank_held  = reuse_bank_held
                      || (pend_req[g] && last_age[g] < AGE_W'(HOLD_BEATS) && req.bank != last_bank[g]);
    end
  end

  logic start_out;
  logic merge_out;

  assign start_out = req.valid && evt.accepted && !evt.dropped;
  assign merge_out = evt.merged != 2'd0;

  c_request :
  cover property (@(posedge clk) disable iff (!rst_n) en && req.valid);

  c_merge_beside_start :
  cover property (@(posedge clk) disable iff (!rst_n) en && start_out && merge_out);

  // The reuse covers need a trace longer than a busy period, the secondary
  // ones a later iteration, so each cover run takes one of the two sets
  if (SECONDARY_COVERS) begin : g_secondary_cover
    c_secondary_start :
    cover property (@(posedge clk) disable iff (!rst_n)
      en && req.valid && !u_alloc.u_alloc_props.req_primary);

    c_primary_merged :
    cover property (@(posedge clk) disable iff (!rst_n)
      en && (u_alloc.u_alloc_props.line[ALLOC_LAT-1].eligible
          & u_alloc.u_alloc_props.primary_line[ALLOC_LAT-1]) != '0 && !evt.accepted);
  end else begin : g_allocation_cover
    c_merge_two :
    cover property (@(posedge clk) disable iff (!rst_n) en && evt.merged == 2'd2);

    c_drop :
    cover property (@(posedge clk) disable iff (!rst_n) en && evt.dropped);

    c_reuse_first_free :
    cover property (@(posedge clk) disable iff (!rst_n) en && reuse_first_free);

    c_reuse_bank_held :
    cover property (@(posedge clk) disable iff (!rst_n) en && reuse_bank_held);

    c_both_banks_held :
    cover property (@(posedge clk) disable iff (!rst_n) u_alloc.u_alloc_props.hold_open == 2'b11);
  end

  /* verilator lint_on SYNCASYNCNET */

endmodule
