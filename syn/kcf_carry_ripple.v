// =============================================================================
// kcf_carry_ripple.v
// Ripple-carry map of the Yosys carry cell
// =============================================================================

// Replaces the prefix tree of every adder with a carry chain, so that a run
// shows whether the design meets timing with the slowest adders.
(* techmap_celltype = "$lcu" *)
module _80_lcu_ripple (
    P,
    G,
    CI,
    CO
);
  parameter WIDTH = 2;

  (* force_downto *)
  input [WIDTH-1:0] P;
  (* force_downto *)
  input [WIDTH-1:0] G;
  input CI;
  (* force_downto *)
  output [WIDTH-1:0] CO;

  wire [1023:0] _TECHMAP_DO_ = "proc; opt -fast";

  integer i;
  (* force_downto *)
  reg [WIDTH-1:0] carry;

  always @* begin
    carry[0] = G[0] | (P[0] & CI);
    for (i = 1; i < WIDTH; i = i + 1) begin
      carry[i] = G[i] | (P[i] & carry[i-1]);
    end
  end

  assign CO = carry;
endmodule
