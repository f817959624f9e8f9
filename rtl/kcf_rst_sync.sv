// =============================================================================
// kcf_rst_sync.sv
// Reset synchronizer, asynchronous assert, synchronous release
// =============================================================================

module kcf_rst_sync (
    input  logic clk,
    input  logic rst_n,
    output logic rst_n_sync
);

  logic first_q;
  /* verilator lint_off SYNCASYNCNET */
  // The disable clauses of the assertions sample the released reset
  logic second_q;
  /* verilator lint_on SYNCASYNCNET */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q  <= 1'b0;
      second_q <= 1'b0;
    end else begin
      first_q  <= 1'b1;
      second_q <= first_q;
    end
  end

  assign rst_n_sync = second_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_release_order :
  assert property (@(posedge clk) second_q |-> first_q);
`endif

endmodule
