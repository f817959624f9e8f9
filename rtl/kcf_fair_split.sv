// =============================================================================
// kcf_fair_split.sv
// Carrier split sum of each pulse bank
// =============================================================================

module kcf_fair_split #(
    parameter kcf_pkg::kcf_cfg_t CFG     = kcf_pkg::KCF_CFG,
    parameter int unsigned       SPLIT_W = 44
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic                                                pass_start,
    input  logic                                                pass_bank,
    input  logic [1:0][CFG.carriers-1:0]                        bank_enable,
    input  logic [1:0][CFG.carriers-1:0][kcf_pkg::WEIGHT_W-1:0] bank_weight,
    input  logic [1:0][CFG.carriers-1:0][kcf_pkg::ENERGY_W-1:0] bank_energy,
    output logic [1:0][     SPLIT_W-1:0]                        bank_split
);

  import kcf_pkg::*;

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------

  localparam int unsigned CARRIERS = CFG.carriers;
  localparam int unsigned CAR_W = $clog2(CARRIERS);
  localparam int unsigned SQUARE_W = 2 * WEIGHT_W;
  localparam int unsigned SCALED_W = WEIGHT_W;
  localparam int unsigned PART_W = ENERGY_W / 2;
  localparam int unsigned PARTIAL_W = SCALED_W + PART_W;
  localparam int unsigned TERM_W = PARTIAL_W + PART_W - 1;

  if (ENERGY_W != 2 * PART_W || SCALED_W > 18 || PART_W > 18) begin : g_width_check
    $error("kcf_fair_split: every product must fit one 18x18 multiplier");
  end

  // ---------------------------------------------------------------------------
  // Carrier walk
  // ---------------------------------------------------------------------------

  // A pass writes its bank record in the cycle of its start, so the walk
  // reads the record from the next cycle on. A new start abandons a walk.
  logic             walking_q;
  logic             bank_q;
  logic [CAR_W-1:0] carrier_q;
  logic             last_carrier;

  assign last_carrier = (carrier_q == CAR_W'(CARRIERS - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walking_q <= 1'b0;
      bank_q    <= 1'b0;
      carrier_q <= '0;
    end else if (pass_start) begin
      walking_q <= 1'b1;
      bank_q    <= pass_bank;
      carrier_q <= '0;
    end else if (walking_q) begin
      walking_q <= !last_carrier;
      carrier_q <= carrier_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Products
  // ---------------------------------------------------------------------------

  // Stage 1 takes the record, stage 2 squares the weight, stage 3 multiplies
  // the scaled square by both halves of the energy.
  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    logic bank;
  } tag_t;

  tag_t [3:1] tag_q;

  logic [WEIGHT_W-1:0] weight_q;
  logic [ENERGY_W-1:0] energy_q;
  logic [SQUARE_W-1:0] square_q;
  logic [ENERGY_W-1:0] energy_line_q;
  logic [PARTIAL_W-1:0] low_q;
  logic [PARTIAL_W-1:0] high_q;
  logic [SCALED_W-1:0] scaled;

  // The weights of a bank add up to 2^17, so no square exceeds 2^34
  assign scaled = SCALED_W'(square_q >> 17);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_q         <= '0;
      weight_q      <= '0;
      energy_q      <= '0;
      square_q      <= '0;
      energy_line_q <= '0;
      low_q         <= '0;
      high_q        <= '0;
    end else begin
      tag_q[1].valid <= walking_q && !pass_start;
      tag_q[1].first <= carrier_q == '0;
      tag_q[1].last  <= last_carrier;
      tag_q[1].bank  <= bank_q;
      tag_q[2]       <= pass_start ? '0 : tag_q[1];
      tag_q[3]       <= pass_start ? '0 : tag_q[2];

      weight_q       <= bank_enable[bank_q][carrier_q] ? bank_weight[bank_q][carrier_q] : '0;
      energy_q       <= bank_energy[bank_q][carrier_q];

      square_q       <= weight_q * weight_q;
      energy_line_q  <= energy_q;

      low_q          <= scaled * energy_line_q[PART_W-1:0];
      high_q         <= scaled * energy_line_q[ENERGY_W-1:PART_W];
    end
  end

  // ---------------------------------------------------------------------------
  // Sum and bank results
  // ---------------------------------------------------------------------------

  logic [        1:0][TERM_W-1:0] terms;
  logic [SPLIT_W-1:0]             sum;
  logic                           take_q;
  logic                           take_bank_q;
  logic                           write_q;
  logic                           write_bank_q;

  assign terms[0] = tag_q[3].valid ? TERM_W'(low_q) : '0;
  assign terms[1] = tag_q[3].valid ? TERM_W'(high_q) << PART_W : '0;

  kcf_fair_acc #(
      .CFG   (CFG),
      .WIDTH (SPLIT_W),
      .TERMS (2),
      .TERM_W(TERM_W)
  ) u_acc (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(tag_q[3].valid && tag_q[3].first),
      .take (take_q),
      .terms(terms),
      .sum  (sum)
  );

  // The sum is taken in the cycle after the last product and written to its
  // bank in the cycle after that.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_q       <= 1'b0;
      take_bank_q  <= 1'b0;
      write_q      <= 1'b0;
      write_bank_q <= 1'b0;
      bank_split   <= '0;
    end else begin
      take_q       <= tag_q[3].valid && tag_q[3].last && !pass_start;
      take_bank_q  <= tag_q[3].bank;
      write_q      <= take_q && !pass_start;
      write_bank_q <= take_bank_q;
      if (write_q) begin
        bank_split[write_bank_q] <= sum;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_square_range :
  assert property (@(posedge clk) disable iff (!rst_n) square_q <= SQUARE_W'(1) << 34);

  a_split_range :
  assert property (@(posedge clk) disable iff (!rst_n) write_q |-> sum < SPLIT_W'(1) << 41);
`endif

endmodule
