// =============================================================================
// kcf_cpg_sum.sv
// Pipelined adder tree over generator outputs
// =============================================================================

module kcf_cpg_sum #(
    parameter kcf_pkg::kcf_cfg_t CFG     = kcf_pkg::KCF_CFG,
    parameter int unsigned       TERMS   = CFG.generators,
    parameter int unsigned       LATENCY = 3
) (
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    input  logic                                                      en,
    input  logic        [          TERMS-1:0][kcf_pkg::GEN_SUM_W-1:0] term,
    output logic signed [kcf_pkg::PSUM_W-1:0]                         sum
);

  import kcf_pkg::*;

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------

  localparam int unsigned LEVELS = (TERMS > 1) ? $clog2(TERMS) : 0;
  localparam int unsigned PAD = LATENCY - LEVELS;

  if (LEVELS > LATENCY) begin : g_latency_check
    $error("adder tree is deeper than its latency");
  end

  if (GEN_SUM_W + LEVELS > PSUM_W) begin : g_width_check
    $error("pulse sum too narrow for an exact tree");
  end

  // ---------------------------------------------------------------------------
  // Tree levels
  // ---------------------------------------------------------------------------

  // Level k holds ceil(TERMS / 2^k) nodes of GEN_SUM_W + k bits, and a node
  // without a partner passes through sign-extended.
  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    localparam int unsigned COUNT = (TERMS + 2 ** level - 1) / 2 ** level;
    localparam int unsigned WIDTH = GEN_SUM_W + level;

    logic signed [WIDTH-1:0] node[COUNT];

    if (level == 0) begin : g_leaf
      for (genvar index = 0; index < COUNT; index++) begin : g_node
        assign node[index] = $signed(term[index]);
      end
    end else begin : g_add
      localparam int unsigned PRIOR = (TERMS + 2 ** (level - 1) - 1) / 2 ** (level - 1);

      for (genvar index = 0; index < COUNT; index++) begin : g_node
        logic signed [WIDTH-1:0] node_d;

        if (2 * index + 1 < PRIOR) begin : g_pair
          assign node_d = WIDTH'(g_level[level-1].node[2*index])
                        + WIDTH'(g_level[level-1].node[2*index+1]);
        end else begin : g_single
          assign node_d = WIDTH'(g_level[level-1].node[2*index]);
        end

        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            node[index] <= '0;
          end else if (en) begin
            node[index] <= node_d;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Latency padding
  // ---------------------------------------------------------------------------

  logic signed [PSUM_W-1:0] delay[PAD+1];

  assign delay[0] = PSUM_W'(g_level[LEVELS].node[0]);

  for (genvar stage = 1; stage <= PAD; stage++) begin : g_pad
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        delay[stage] <= '0;
      end else if (en) begin
        delay[stage] <= delay[stage-1];
      end
    end
  end

  assign sum = delay[PAD];

endmodule
