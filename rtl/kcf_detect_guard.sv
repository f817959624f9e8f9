// =============================================================================
// kcf_detect_guard.sv
// Look-ahead maximum tree of the guard test
// =============================================================================

module kcf_detect_guard #(
    parameter kcf_pkg::kcf_cfg_t CFG        = kcf_pkg::KCF_CFG,
    parameter int unsigned       EVAL_DELAY = 0
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic                                             en,
    input  logic [     2*CFG.lanes-1:0][kcf_pkg::EDET_W-1:0] e_in,
    input  logic [kcf_pkg::GUARD_W-1:0]                      guard,
    output logic [     2*CFG.lanes+1:0][kcf_pkg::EDET_W-1:0] near_e,
    output logic [     2*CFG.lanes-1:0]                      near_dominant,
    output logic [     2*CFG.lanes-1:0]                      dominant
);

  import kcf_pkg::*;

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------

  localparam int POSITIONS = 2 * CFG.lanes;
  localparam int LOOKAHEAD = GUARD_MAX / POSITIONS;

  // The guard window is split into up to three blocks of 16, then up to
  // three quads, then one to four single samples, in that order.
  localparam int QUAD = 4;
  localparam int BLOCK = 16;
  localparam int QUAD_LEVEL = 2;
  localparam int BLOCK_LEVEL = 4;
  localparam int LEVELS = BLOCK_LEVEL + 1;
  localparam int PARTS = 3;
  localparam int SINGLES = 4;
  localparam int REACH_W = $clog2(GUARD_MAX);
  localparam int BASES = GUARD_MAX / QUAD;

  if (GUARD_MAX != BLOCK * (PARTS + 1)) begin : g_window_check
    $error("kcf_detect_guard: the split assumes a 64-sample guard window");
  end

  if (NEAR_GUARD != QUAD || GUARD_MIN != QUAD) begin : g_near_check
    $error("kcf_detect_guard: the near test takes the first quad");
  end

  typedef logic [POSITIONS-1:0][EDET_W-1:0] beat_t;

  // Position r after position 0 of the evaluated beat, relative to position 0
  // of the newest beat in the line of the given level
  function automatic int relative(int level, int r);
    return r - POSITIONS * (LOOKAHEAD + int'(EVAL_DELAY) - level);
  endfunction

  // Beats back from the newest line entry, for r up to POSITIONS - 1
  function automatic int depth_of(int r);
    return (POSITIONS - 1 - r) / POSITIONS;
  endfunction

  function automatic int slot_of(int r);
    return r + POSITIONS * depth_of(r);
  endfunction

  function automatic int line_depth(int level);
    int depth;
    depth = 0;
    if (level == 0) begin
      depth = 2;
      if (depth_of(relative(0, 0)) > depth) depth = depth_of(relative(0, 0));
    end
    if (level < BLOCK_LEVEL && depth_of(-(1 << level)) > depth) begin
      depth = depth_of(-(1 << level));
    end
    if (level == QUAD_LEVEL && depth_of(relative(level, QUAD)) > depth) begin
      depth = depth_of(relative(level, QUAD));
    end
    if (level == BLOCK_LEVEL && depth_of(relative(level, BLOCK)) > depth) begin
      depth = depth_of(relative(level, BLOCK));
    end
    return depth + 1;
  endfunction

  // The last element of every part must have reached its line
  localparam int NEWEST_SINGLE = relative(0, POSITIONS - 1 + GUARD_MAX);
  localparam int NEWEST_QUAD = relative(QUAD_LEVEL, POSITIONS - 1 + GUARD_MAX - QUAD);
  localparam int NEWEST_BLOCK = relative(BLOCK_LEVEL, POSITIONS - 1 + PARTS * BLOCK);

  if (NEWEST_SINGLE >= POSITIONS || NEWEST_QUAD >= POSITIONS || NEWEST_BLOCK >= POSITIONS)
  begin : g_delay_check
    $error("kcf_detect_guard: EVAL_DELAY is too short for the maximum tree");
  end

  // ---------------------------------------------------------------------------
  // Maximum tree
  // ---------------------------------------------------------------------------

  // Level k holds the maximum of the 2^k samples ending at each position, one
  // beat later than level k - 1. Level 0 is the power itself.
  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int DEPTH = line_depth(level);
    localparam int HALF = (level > 0) ? (1 << (level - 1)) : 0;

    beat_t fresh;
    beat_t line_q[DEPTH];

    if (level == 0) begin : g_power
      assign fresh = e_in;
    end else begin : g_pair
      for (genvar q = 0; q < POSITIONS; q++) begin : g_slot
        localparam int R = q - HALF;

        logic [EDET_W-1:0] earlier;
        logic [EDET_W-1:0] later;

        assign earlier  = g_level[level-1].line_q[depth_of(R)][slot_of(R)];
        assign later    = g_level[level-1].line_q[0][q];
        assign fresh[q] = (earlier > later) ? earlier : later;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int j = 0; j < DEPTH; j++) begin
          line_q[j] <= '0;
        end
      end else if (en) begin
        line_q[0] <= fresh;
        for (int j = 1; j < DEPTH; j++) begin
          line_q[j] <= line_q[j-1];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Neighbours for the threshold test
  // ---------------------------------------------------------------------------

  always_comb begin
    near_e[0] = g_level[0].line_q[2][POSITIONS-1];
    for (int q = 0; q < POSITIONS; q++) begin
      near_e[q+1] = g_level[0].line_q[1][q];
    end
    near_e[POSITIONS+1] = g_level[0].line_q[0][0];
  end

  // ---------------------------------------------------------------------------
  // Guard window split
  // ---------------------------------------------------------------------------

  logic [REACH_W-1:0] reach;
  logic [        1:0] blocks;
  logic [        3:0] base;
  logic [  PARTS-1:0] block_used;
  logic [  PARTS-1:0] quad_used;
  logic [SINGLES-1:0] single_used;

  // G - 1 selects the parts, and G = 64 gives three of each and four singles
  assign reach       = REACH_W'(guard - GUARD_W'(1));
  assign blocks      = reach[5:4];
  assign base        = reach[5:2];
  assign block_used  = PARTS'((3'b001 << blocks) - 3'b001);
  assign quad_used   = PARTS'((3'b001 << reach[3:2]) - 3'b001);
  assign single_used = SINGLES'((5'b00010 << reach[1:0]) - 5'b00001);

  // ---------------------------------------------------------------------------
  // Dominance test
  // ---------------------------------------------------------------------------

  logic [POSITIONS-1:0] near_dominant_d;
  logic [POSITIONS-1:0] dominant_d;

  for (genvar p = 0; p < POSITIONS; p++) begin : g_position
    localparam int CENTER = relative(0, p);

    logic [ EDET_W-1:0]                         center;
    logic [  PARTS-1:0][EDET_W-1:0]             block_max;
    logic [  PARTS-1:0][   PARTS:0][EDET_W-1:0] quad_max;
    logic [SINGLES-1:0][ BASES-1:0][EDET_W-1:0] single;
    logic [  PARTS-1:0]                         block_ok;
    logic [  PARTS-1:0]                         quad_ok;
    logic [SINGLES-1:0]                         single_ok;

    assign center = g_level[0].line_q[depth_of(CENTER)][slot_of(CENTER)];

    // Block i covers positions 16 i + 1 to 16 i + 16 after p
    for (genvar i = 0; i < PARTS; i++) begin : g_block
      localparam int R = relative(BLOCK_LEVEL, p + BLOCK * (i + 1));
      assign block_max[i] = g_level[BLOCK_LEVEL].line_q[depth_of(R)][slot_of(R)];
      assign block_ok[i]  = !block_used[i] || (center >= block_max[i]);
    end

    // Quad j follows the blocks, so its place depends on the block count
    for (genvar j = 0; j < PARTS; j++) begin : g_quad
      for (genvar a = 0; a <= PARTS; a++) begin : g_after
        localparam int R = relative(QUAD_LEVEL, p + BLOCK * a + QUAD * (j + 1));
        assign quad_max[j][a] = g_level[QUAD_LEVEL].line_q[depth_of(R)][slot_of(R)];
      end
      assign quad_ok[j] = !quad_used[j] || (center >= quad_max[j][blocks]);
    end

    // Single s follows every block and quad
    for (genvar s = 0; s < SINGLES; s++) begin : g_single
      for (genvar b = 0; b < BASES; b++) begin : g_base
        localparam int R = relative(0, p + QUAD * b + 1 + s);
        assign single[s][b] = g_level[0].line_q[depth_of(R)][slot_of(R)];
      end
      assign single_ok[s] = !single_used[s] || (center >= single[s][base]);
    end

    // The first quad after p is the near test, whatever the guard
    assign near_dominant_d[p] = center >= quad_max[0][0];
    assign dominant_d[p] = (&block_ok) && (&quad_ok) && (&single_ok);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      near_dominant <= '0;
      dominant      <= '0;
    end else if (en) begin
      near_dominant <= near_dominant_d;
      dominant      <= dominant_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // reset also disables the assertions

  a_guard_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    en |-> guard >= GUARD_W'(GUARD_MIN) && guard <= GUARD_W'(GUARD_MAX));

  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !en |=> $stable(dominant));

  a_near_covers :
  assert property (@(posedge clk) disable iff (!rst_n) (dominant & ~near_dominant) == '0);

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
