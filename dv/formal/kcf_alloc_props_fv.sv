// =============================================================================
// kcf_alloc_props_fv.sv
// Allocation properties at the kcf_alloc ports
// =============================================================================

module kcf_alloc_props_fv #(
    parameter kcf_pkg::kcf_cfg_t CFG       = kcf_pkg::KCF_CFG,
    parameter int unsigned       ITERATION = 0
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     en,
    input kcf_pkg::kcf_peak_t       [CFG.lanes-1:0] peak,
    input logic                                     peak_win,
    input kcf_pkg::kcf_winctx_t     [          1:0] ctx,
    input kcf_pkg::kcf_levels_t     [          1:0] level_ctx,
    input kcf_pkg::kcf_excess_req_t                 req,
    input kcf_pkg::kcf_peak_evt_t                   evt,
    input logic                     [          1:0] bank_busy
);

  import kcf_pkg::*;

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------

  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned GENS = CFG.generators;
  localparam int unsigned BUSY_BEATS = gen_busy_beats(CFG);
  localparam int unsigned HOLD_BEATS = bank_hold_beats(CFG);
  localparam int unsigned SINCE_W = $clog2(BUSY_BEATS + 1);
  localparam int unsigned HOLD_W = $clog2(HOLD_BEATS);
  localparam int unsigned SAMPLES_W = 3 * $bits(kcf_det_iq_t);
  localparam int unsigned STEP = 2 * LANES;
  localparam int unsigned DIST_W = GUARD_W + 1;
  localparam int unsigned DIST_MAX = 2 ** DIST_W - 1;
  localparam int unsigned GAP_W = DIST_W + 2;
  localparam int unsigned FREE_W = $clog2(GENS + 1);

  // A request is taken two enables after its assignment, so that much of
  // the hold has passed when the checker first counts it
  localparam int unsigned HOLD_LEFT = HOLD_BEATS - 2;

  typedef struct packed {
    logic                 win;
    logic [POS_W-1:0]     pos;
    logic                 bank;
    logic [THR_W-1:0]     threshold;
    logic [LEVEL_W-1:0]   level;
    logic [SAMPLES_W-1:0] samples;
  } peak_rec_t;

  typedef struct packed {
    logic [LANES-1:0] eligible;
    logic [LANES-1:0] guarded;
    logic [LANES-1:0][GUARD_W-1:0] guard;
    peak_rec_t [LANES-1:0] peak;
    logic win;
    logic bank_valid;
    logic bank;
  } beat_rec_t;

  // ---------------------------------------------------------------------------
  // Beat line
  // ---------------------------------------------------------------------------

  // Entry k holds the input beat k + 1 enables back, so the last entry is the
  // beat whose request and events are on the outputs now.
  beat_rec_t                 in_rec;
  beat_rec_t [ALLOC_LAT-1:0] line;

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      in_rec.eligible[k] = peak[k].valid && ctx[peak[k].win].enable && ctx[peak[k].win].bank_valid;
      in_rec.guarded[k] = peak[k].guarded;
      in_rec.guard[k] = ctx[peak[k].win].guard;
      in_rec.peak[k].win = peak[k].win;
      in_rec.peak[k].pos = peak[k].pos;
      in_rec.peak[k].bank = ctx[peak[k].win].bank;
      in_rec.peak[k].threshold = ctx[peak[k].win].threshold;
      in_rec.peak[k].level = level_ctx[peak[k].win][ITERATION];
      in_rec.peak[k].samples = {peak[k].prev, peak[k].center, peak[k].next};
    end

    in_rec.win        = peak_win;
    in_rec.bank_valid = ctx[peak_win].bank_valid;
    in_rec.bank       = ctx[peak_win].bank;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line <= '0;
    end else if (en) begin
      line <= {line[ALLOC_LAT-2:0], in_rec};
    end
  end

  // ---------------------------------------------------------------------------
  // Primary peaks
  // ---------------------------------------------------------------------------

  function automatic logic [DIST_W-1:0] advance(logic [DIST_W-1:0] distance);
    return (distance > DIST_W'(DIST_MAX - STEP)) ? DIST_W'(DIST_MAX) : distance + DIST_W'(STEP);
  endfunction

  // Positions from m_last to position 0 of the first line entry, saturated
  // where m_last is not valid. Peaks are classed one enable after the input,
  // in step with the unit.
  logic [   DIST_W-1:0]                 last_dist;
  logic [   DIST_W-1:0]                 last_next;
  logic [    GAP_W-1:0]                 last_gap;
  logic [    LANES-1:0]                 primary_now;
  logic [ALLOC_LAT-1:1][     LANES-1:0] primary_line;

  // After a primary peak the gap wraps below zero, and its sum with any later
  // position of the beat is positive again
  always_comb begin
    last_gap  = GAP_W'(last_dist);
    last_next = advance(last_dist);

    for (int k = 0; k < LANES; k++) begin
      primary_now[k] = line[0].eligible[k] && !line[0].guarded[k]
                    && last_gap + GAP_W'(line[0].peak[k].pos) > GAP_W'(line[0].guard[k]);
      if (primary_now[k]) begin
        last_gap  = -GAP_W'(line[0].peak[k].pos);
        last_next = DIST_W'(STEP) - DIST_W'(line[0].peak[k].pos);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_dist    <= DIST_W'(DIST_MAX);
      primary_line <= '0;
    end else if (en) begin
      last_dist    <= last_next;
      primary_line <= {primary_line[ALLOC_LAT-2:1], primary_now};
    end
  end

  // ---------------------------------------------------------------------------
  // Starts seen from the requests
  // ---------------------------------------------------------------------------

  // Positions from the last request to position 0 of the beat on the outputs
  logic [DIST_W-1:0] start_dist;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_dist <= DIST_W'(DIST_MAX);
    end else if (en) begin
      start_dist <= req.valid ? DIST_W'(STEP) - DIST_W'(req.pos) : advance(start_dist);
    end
  end

  // ---------------------------------------------------------------------------
  // Generator reservations seen from the requests
  // ---------------------------------------------------------------------------

  // Enables since the last request of each generator, saturated at the busy
  // length, which is where the generator counts as free again.
  logic [GENS-1:0][SINCE_W-1:0] since_req;
  logic [GENS-1:0]              free_mask;
  logic [GENS-1:0]              lower_mask;
  logic [FREE_W-1:0]            free_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int g = 0; g < GENS; g++) begin
        since_req[g] <= SINCE_W'(BUSY_BEATS);
      end
    end else if (en) begin
      for (int g = 0; g < GENS; g++) begin
        if (req.valid && req.gen == GEN_IDX_W'(g)) begin
          since_req[g] <= SINCE_W'(1);
        end else if (since_req[g] < SINCE_W'(BUSY_BEATS)) begin
          since_req[g] <= since_req[g] + SINCE_W'(1);
        end
      end
    end
  end

  always_comb begin
    free_count = '0;
    for (int g = 0; g < GENS; g++) begin
      free_mask[g]  = (since_req[g] == SINCE_W'(BUSY_BEATS));
      lower_mask[g] = (GEN_IDX_W'(g) < req.gen);
      free_count    = free_count + FREE_W'(free_mask[g]);
    end
  end

  // ---------------------------------------------------------------------------
  // Bank holds seen from the requests
  // ---------------------------------------------------------------------------

  // Enables since the last request on each bank, saturated one past the hold
  logic [1:0][HOLD_W-1:0] since_bank;
  logic [1:0]             hold_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_bank <= {2{HOLD_W'(HOLD_LEFT + 1)}};
    end else if (en) begin
      for (int k = 0; k < 2; k++) begin
        if (req.valid && req.bank == k[0]) begin
          since_bank[k] <= HOLD_W'(1);
        end else if (since_bank[k] <= HOLD_W'(HOLD_LEFT)) begin
          since_bank[k] <= since_bank[k] + HOLD_W'(1);
        end
      end
    end
  end

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      hold_open[k] = (since_bank[k] <= HOLD_W'(HOLD_LEFT));
    end
  end

  // Cycles with the bank not reported busy, gathered per step of the pipeline.
  // A step runs from one enable to the next, stall cycles included.
  logic [          1:0]      low_now;
  logic [          1:0]      low_step;
  logic [ALLOC_LAT-2:0][1:0] low_line;

  assign low_now = ~bank_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_step <= '0;
      low_line <= '0;
    end else if (en) begin
      low_step <= '0;
      low_line <= {low_line[ALLOC_LAT-3:0], low_step | low_now};
    end else begin
      low_step <= low_step | low_now;
    end
  end

  // ---------------------------------------------------------------------------
  // Expected sources of a busy bank
  // ---------------------------------------------------------------------------

  // Any bank that the RTL may report busy without an open hold: the windows of
  // the beats ahead of the assignment, a peak at the assignment stage, and a
  // request on the outputs.
  logic [1:0] bank_used;

  always_comb begin
    bank_used = hold_open;

    if (in_rec.bank_valid) begin
      bank_used[in_rec.bank] = 1'b1;
    end
    for (int s = 0; s < 2; s++) begin
      if (line[s].bank_valid) begin
        bank_used[line[s].bank] = 1'b1;
      end
    end
    for (int k = 0; k < LANES; k++) begin
      if (line[2].eligible[k]) begin
        bank_used[line[2].peak[k].bank] = 1'b1;
      end
    end
    if (req.valid) begin
      bank_used[req.bank] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Request source and peak counts
  // ---------------------------------------------------------------------------

  peak_rec_t             req_rec;
  logic      [LANES-1:0] req_match;
  logic                  req_primary;
  logic                  req_guarded;
  logic      [      2:0] eligible_count;
  logic      [      2:0] event_count;

  always_comb begin
    req_rec.win       = req.win;
    req_rec.pos       = req.pos;
    req_rec.bank      = req.bank;
    req_rec.threshold = req.threshold;
    req_rec.level     = req.level;
    req_rec.samples   = {req.prev, req.center, req.next};

    eligible_count    = '0;
    for (int k = 0; k < LANES; k++) begin
      req_match[k]   = line[ALLOC_LAT-1].eligible[k] && (line[ALLOC_LAT-1].peak[k] == req_rec);
      eligible_count = eligible_count + 3'(line[ALLOC_LAT-1].eligible[k]);
    end

    event_count = 3'(evt.merged) + 3'(evt.accepted);
    req_primary = (req_match & primary_line[ALLOC_LAT-1]) != '0;
    req_guarded = (req_match & line[ALLOC_LAT-1].guarded) != '0;
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  // Exclusive ownership
  if (GENS < 2 ** GEN_IDX_W) begin : g_index
    a_req_index :
    assert property (@(posedge clk) disable iff (!rst_n) !req.valid || 32'(req.gen) < GENS);
  end

  a_req_free :
  assert property (@(posedge clk) disable iff (!rst_n) !req.valid || free_mask[req.gen]);

  // Lowest-free choice and drops
  a_req_lowest :
  assert property (@(posedge clk) disable iff (!rst_n) !req.valid || (free_mask & lower_mask) == '0);

  a_drop_all_busy :
  assert property (@(posedge clk) disable iff (!rst_n) !evt.dropped || free_mask == '0);

  a_drop_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) !evt.dropped || evt.accepted);

  // Nothing lost or duplicated
  a_req_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) req.valid == (evt.accepted && !evt.dropped));

  a_req_source :
  assert property (@(posedge clk) disable iff (!rst_n) !req.valid || req_match != '0);

  a_peak_count :
  assert property (@(posedge clk) disable iff (!rst_n) event_count == eligible_count);

  a_evt_window :
  assert property (@(posedge clk) disable iff (!rst_n) evt.win == line[ALLOC_LAT-1].win);

  // Merging and secondary starts
  a_start_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
    !req.valid || GAP_W'(start_dist) + GAP_W'(req.pos) > GAP_W'(START_GUARD));

  a_secondary_spare :
  assert property (@(posedge clk) disable iff (!rst_n)
    !req.valid || req_primary || free_count > FREE_W'(GEN_RESERVE));

  a_drop_primary :
  assert property (@(posedge clk) disable iff (!rst_n)
    !evt.dropped || (line[ALLOC_LAT-1].eligible & primary_line[ALLOC_LAT-1]) != '0);

  if (ITERATION == 0) begin : g_first
    a_first_primary :
    assert property (@(posedge clk) disable iff (!rst_n) !req.valid || req_primary);

    a_first_unguarded :
    assert property (@(posedge clk) disable iff (!rst_n) !req.valid || !req_guarded);
  end

  // Bank holds
  a_window_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    !ctx[peak_win].bank_valid || bank_busy[ctx[peak_win].bank]);

  a_hold_before_req :
  assert property (@(posedge clk) disable iff (!rst_n)
    !req.valid || !(low_line[0][req.bank] || low_line[1][req.bank] || low_line[2][req.bank]
                 || low_step[req.bank] || low_now[req.bank]));

  for (genvar k = 0; k < 2; k++) begin : g_bank
    a_hold_kept :
    assert property (@(posedge clk) disable iff (!rst_n) !hold_open[k] || bank_busy[k]);

    a_hold_released :
    assert property (@(posedge clk) disable iff (!rst_n) !bank_busy[k] || bank_used[k]);
  end

endmodule
