// =============================================================================
// kcf_ram_1p.sv
// One-port RAM wrapper
// =============================================================================

module kcf_ram_1p #(
    parameter int unsigned DEPTH  = 256,
    parameter int unsigned WIDTH  = 32,
    parameter type         data_t = logic [WIDTH-1:0]
) (
    input  logic                      clk,
    input  logic                      en,
    input  logic                      we,
    input  logic  [$clog2(DEPTH)-1:0] addr,
    input  data_t                     wdata,
    output data_t                     rdata
);

  if ($bits(data_t) != WIDTH) begin : g_width_check
    $error("kcf_ram_1p: data_t is not WIDTH bits wide");
  end

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------

  // A write leaves rdata unchanged, and rdata holds while the port is idle.
  data_t mem[DEPTH];

  always_ff @(posedge clk) begin
    if (en) begin
      if (we) begin
        mem[addr] <= wdata;
      end else begin
        rdata <= mem[addr];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_addr_range :
  assert property (@(posedge clk) en |-> 32'(addr) < DEPTH);
`endif

endmodule
