// =============================================================================
// kcf_rst_sync.sv
// Reset synchronizer, asynchronous assert, synchronous release
// =============================================================================

module kcf_rst_sync (
    input  logic clk,
    input  logic rst_n,
    output logic rst_n_sync,
    output logic released
);

  logic first_q;
  /* verilator lint_off SYNCASYNCNET */
  // The disable clauses of the assertions sample the synchronized reset
  logic second_q;
  /* verilator lint_on SYNCASYNCNET */
  logic released_q;

  // Keep the port copy apart from the second stage. Synthesis would merge the
  // two equal flops and put the port gates back on the reset net.
  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q    <= 1'b0;
      second_q   <= 1'b0;
      released_q <= 1'b0;
    end else begin
      first_q    <= 1'b1;
      second_q   <= first_q;
      released_q <= first_q;
    end
  end

  assign rst_n_sync = second_q;
  assign released   = released_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_release_order :
  assert property (@(posedge clk) second_q |-> first_q);

  a_copy_matches :
  assert property (@(posedge clk) released_q == second_q);
`endif

endmodule
