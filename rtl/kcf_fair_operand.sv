// =============================================================================
// kcf_fair_operand.sv
// Weight loop carrier sets, record and logarithm operands
// =============================================================================

module kcf_fair_operand #(
    parameter kcf_pkg::kcf_cfg_t CFG   = kcf_pkg::KCF_CFG,
    parameter int unsigned       D_W   = 58,
    parameter int unsigned       LEN_W = 24
) (
    input logic clk,
    input logic rst_n,
    input logic start_update,
    input logic start_commit,
    input logic [D_W-1:0] injected,
    input logic [LEN_W-1:0] beats,
    input logic [CFG.carriers-1:0] rec_enable,
    input logic [CFG.carriers-1:0][kcf_pkg::BUDGET_W-1:0] rec_budget,
    input logic [kcf_pkg::BAND_SUM_W-1:0] band_total,
    input logic [CFG.carriers-1:0][kcf_pkg::BAND_SUM_W-1:0] band_energy,
    input logic [CFG.carriers-1:0][kcf_pkg::PWR_W-1:0] power,
    input kcf_pkg::kcf_carrier_t [CFG.carriers-1:0] table_active,
    input kcf_pkg::kcf_carrier_t [CFG.carriers-1:0] table_shadow,
    input logic [CFG.slots-1:0][kcf_pkg::ENERGY_W-1:0] slot_energy,
    input logic commit_open,
    output logic [CFG.carriers-1:0] measured,
    output logic [CFG.carriers-1:0] used,
    output logic [CFG.carriers-1:0] active,
    output logic [CFG.carriers-1:0] committed,
    output logic [CFG.carriers-1:0] retained,
    output logic [CFG.carriers-1:0] known,
    output logic [CFG.carriers-1:0] placed,
    output logic [$clog2(CFG.carriers):0] used_count,
    output logic [$clog2(CFG.carriers):0] active_count,
    output logic [$clog2(CFG.carriers):0] placed_count,
    output logic update_full,
    input logic log_start,
    input kcf_fair_loop_pkg::kcf_log_operand_e operand,
    input logic [$clog2(CFG.carriers)-1:0] carrier,
    output logic [$clog2(D_W)+15:0] result,
    output logic busy
);

  import kcf_pkg::*;
  import kcf_fair_loop_pkg::*;

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------

  localparam int unsigned CARRIERS = CFG.carriers;
  localparam int unsigned COUNT_W = $clog2(CARRIERS) + 1;
  localparam int unsigned SLOT_BITS = $clog2(CFG.slots);

  function automatic logic [COUNT_W-1:0] count_of(logic [CARRIERS-1:0] mask);
    logic [COUNT_W-1:0] count;
    count = '0;
    for (int k = 0; k < CARRIERS; k++) begin
      count = count + COUNT_W'(mask[k]);
    end
    return count;
  endfunction

  // ---------------------------------------------------------------------------
  // Carrier sets, fixed at the start
  // ---------------------------------------------------------------------------

  logic [CARRIERS-1:0][ENERGY_W-1:0] energy_old;
  logic [CARRIERS-1:0][ENERGY_W-1:0] energy_new;
  logic [CARRIERS-1:0]               seedable;
  logic [CARRIERS-1:0]               seeded;

  always_comb begin
    for (int k = 0; k < CARRIERS; k++) begin
      active[k] = table_active[k].enable;
      committed[k] = table_shadow[k].enable;
      energy_old[k] = slot_energy[table_active[k].slot[SLOT_BITS-1:0]];
      energy_new[k] = slot_energy[table_shadow[k].slot[SLOT_BITS-1:0]];

      measured[k] = rec_enable[k] && power[k] != '0 && band_energy[k] != '0;
      used[k] = start_commit
              ? table_active[k].enable && table_active[k].budget != '0 && energy_old[k] != '0
                && power[k] != '0
              : measured[k] && table_active[k].enable && rec_budget[k] != '0;

      retained[k] = table_active[k].enable && table_shadow[k].enable;
      known[k] = table_active[k].budget != '0 && energy_old[k] != '0
              && table_shadow[k].budget != '0 && energy_new[k] != '0;
      seedable[k] = table_shadow[k].enable && !table_active[k].enable
                 && table_shadow[k].budget != '0 && energy_new[k] != '0 && power[k] != '0;
    end
    seeded = (used != '0) ? seedable : '0;
  end

  assign placed       = retained | seeded;
  assign used_count   = count_of(used);
  assign active_count = count_of(active);
  assign placed_count = count_of(placed);
  assign update_full  = !commit_open && (used_count >= COUNT_W'(2));

  // ---------------------------------------------------------------------------
  // Window record
  // ---------------------------------------------------------------------------

  // The record and the band sums are held for the whole update, because the
  // next window can end and replace their sources while the update still runs.
  logic [       D_W-1:0]                 injected_q;
  logic [     LEN_W-1:0]                 beats_q;
  logic [BAND_SUM_W-1:0]                 total_q;
  logic [  CARRIERS-1:0][BAND_SUM_W-1:0] band_q;
  logic [  CARRIERS-1:0][  BUDGET_W-1:0] budget_q;
  logic [  CARRIERS-1:0][     PWR_W-1:0] power_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      injected_q <= '0;
      beats_q    <= '0;
      total_q    <= '0;
      band_q     <= '0;
      budget_q   <= '0;
      power_q    <= '0;
    end else begin
      if (start_update) begin
        injected_q <= injected;
        beats_q    <= beats;
        total_q    <= band_total;
        band_q     <= band_energy;
        budget_q   <= rec_budget;
      end
      if (start_update || start_commit) begin
        power_q <= power;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Logarithm
  // ---------------------------------------------------------------------------

  logic [D_W-1:0] value;

  always_comb begin
    unique case (operand)
      LOG_INJECTED:   value = injected_q;
      LOG_BEATS:      value = D_W'(beats_q);
      LOG_TOTAL:      value = D_W'(total_q);
      LOG_BAND:       value = D_W'(band_q[carrier]);
      LOG_POWER:      value = D_W'(power_q[carrier]);
      LOG_BUDGET:     value = D_W'(budget_q[carrier]);
      LOG_BUDGET_OLD: value = D_W'(table_active[carrier].budget);
      LOG_ENERGY_OLD: value = D_W'(energy_old[carrier]);
      LOG_BUDGET_NEW: value = D_W'(table_shadow[carrier].budget);
      default:        value = D_W'(energy_new[carrier]);
    endcase
  end

  kcf_fair_log #(
      .CFG (CFG),
      .IN_W(D_W)
  ) u_log (
      .clk    (clk),
      .rst_n  (rst_n),
      .start  (log_start),
      .operand(value),
      .result (result),
      .busy   (busy)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_one_start :
  assert property (@(posedge clk) disable iff (!rst_n) start_update |-> !start_commit);

  a_full_has_two :
  assert property (@(posedge clk) disable iff (!rst_n) update_full |-> !commit_open);
`endif

endmodule
