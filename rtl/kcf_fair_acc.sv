// =============================================================================
// kcf_fair_acc.sv
// Saturating window accumulator in carry-deferred pieces
// =============================================================================

module kcf_fair_acc #(
    /* verilator lint_off UNUSEDPARAM */
    // Taken for uniformity with every other module, no build dependence here
    parameter kcf_pkg::kcf_cfg_t CFG    = kcf_pkg::KCF_CFG,
    /* verilator lint_on UNUSEDPARAM */
    parameter int unsigned       WIDTH  = 48,
    parameter int unsigned       TERMS  = 1,
    parameter int unsigned       TERM_W = 24
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         clear,
    input  logic [TERMS-1:0][TERM_W-1:0] terms,
    output logic [WIDTH-1:0]             sum,
    output logic                         settled
);

  // ---------------------------------------------------------------------------
  // Geometry
  // ---------------------------------------------------------------------------

  // Every piece adds its slice of the terms and the carry of the piece below
  // from the cycle before, so no carry chain is longer than ADD_W bits. A
  // piece result is always below 2^ADD_W, which sets the piece width.
  localparam int unsigned ADD_W = 24;
  localparam int unsigned CARRY_W = $clog2(TERMS + 2);
  localparam int unsigned PIECE_W = ADD_W - CARRY_W;
  localparam int unsigned PIECES = (WIDTH + PIECE_W - 1) / PIECE_W;
  localparam int unsigned TOP_W = WIDTH - (PIECES - 1) * PIECE_W;
  localparam int unsigned WIDE_W = PIECES * PIECE_W;
  localparam int unsigned SPAN_W = (TERM_W > WIDE_W) ? TERM_W : WIDE_W;

  if (TERM_W >= WIDTH) begin : g_term_check
    $error("kcf_fair_acc: a single term must not saturate the sum");
  end

  // ---------------------------------------------------------------------------
  // Pieces
  // ---------------------------------------------------------------------------

  logic [PIECES-1:0][PIECE_W-1:0] piece_q;
  logic [PIECES-1:0][CARRY_W-1:0] carry_q;
  logic                           saturated_q;

  for (genvar p = 0; p < PIECES; p++) begin : g_piece
    localparam int unsigned LOW = p * PIECE_W;
    localparam int unsigned SLICE_W = (p == PIECES - 1) ? TOP_W : PIECE_W;

    logic [ADD_W-1:0] carry_in;
    logic [ADD_W-1:0] total;

    if (p == 0) begin : g_first
      assign carry_in = '0;
    end else begin : g_next
      assign carry_in = ADD_W'(carry_q[p-1]);
    end

    always_comb begin
      total = clear ? '0 : ADD_W'(piece_q[p]) + carry_in;
      for (int t = 0; t < TERMS; t++) begin
        total = total + ADD_W'(SLICE_W'(SPAN_W'(terms[t]) >> LOW));
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        piece_q[p] <= '0;
        carry_q[p] <= '0;
      end else begin
        piece_q[p] <= PIECE_W'(SLICE_W'(total));
        carry_q[p] <= (p == PIECES - 1) ? '0 : CARRY_W'(total >> SLICE_W);
      end
    end

    // The top piece has no piece above it, so its carry is the saturation
    if (p == PIECES - 1) begin : g_top
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          saturated_q <= 1'b0;
        end else if (clear) begin
          saturated_q <= 1'b0;
        end else if ((total >> SLICE_W) != '0) begin
          saturated_q <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Result
  // ---------------------------------------------------------------------------

  // The terms are never negative, so once the sum passes 2^WIDTH - 1 it stays
  // there, and the concatenated pieces are exact when no carry is pending.
  assign sum     = saturated_q ? '1 : WIDTH'(piece_q);
  assign settled = (carry_q == '0);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_top_carry_zero :
  assert property (@(posedge clk) disable iff (!rst_n) carry_q[PIECES-1] == '0);

  a_settles :
  assert property (@(posedge clk) disable iff (!rst_n) (terms == '0) [* PIECES] |-> settled);
`endif

endmodule
