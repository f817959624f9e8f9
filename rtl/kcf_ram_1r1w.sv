// =============================================================================
// kcf_ram_1r1w.sv
// One-read one-write RAM wrapper
// =============================================================================

module kcf_ram_1r1w #(
    parameter int unsigned DEPTH  = 128,
    parameter int unsigned WIDTH  = 64,
    parameter type         data_t = logic [WIDTH-1:0]
) (
    input  logic                      clk,
    input  logic                      we,
    input  logic  [$clog2(DEPTH)-1:0] waddr,
    input  data_t                     wdata,
    input  logic                      re,
    input  logic  [$clog2(DEPTH)-1:0] raddr,
    output data_t                     rdata
);

  if ($bits(data_t) != WIDTH) begin : g_width_check
    $error("kcf_ram_1r1w: data_t is not WIDTH bits wide");
  end

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------

  // A read of the address being written in the same cycle returns the old
  // word. rdata holds while re is low.
  data_t mem[DEPTH];

  always_ff @(posedge clk) begin
    if (we) begin
      mem[waddr] <= wdata;
    end
  end

  always_ff @(posedge clk) begin
    if (re) begin
      rdata <= mem[raddr];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_waddr_range :
  assert property (@(posedge clk) we |-> 32'(waddr) < DEPTH);

  a_raddr_range :
  assert property (@(posedge clk) re |-> 32'(raddr) < DEPTH);
`endif

endmodule
