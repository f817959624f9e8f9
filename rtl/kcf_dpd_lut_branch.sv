// =============================================================================
// kcf_dpd_lut_branch.sv
// Table banks and interpolation of one branch
// =============================================================================

module kcf_dpd_lut_branch #(
    parameter kcf_dpd_pkg::kcf_dpd_cfg_t CFG = kcf_dpd_pkg::KCF_DPD_CFG
) (
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    input  logic                                                      step,
    input  logic                                                      table_write,
    input  logic                                                      write_bank,
    input  logic                       [kcf_dpd_pkg::ENTRY_IDX_W-1:0] write_entry,
    input  logic                                                      write_comp,
    input  logic                       [     kcf_dpd_pkg::COEF_W-1:0] write_value,
    output logic                       [                         1:0] filled,
    input  logic                                                      read_bank,
    input  kcf_dpd_pkg::kcf_dpd_pos_t  [               CFG.lanes-1:0] pos,
    output kcf_dpd_pkg::kcf_dpd_coef_t [               CFG.lanes-1:0] gain
);

  import kcf_dpd_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------

  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned LAST = ENTRIES - 1;
  localparam int unsigned EVEN = (ENTRIES + 1) / 2;
  localparam int unsigned ODD = ENTRIES / 2;
  localparam int unsigned PRODUCT_W = DIFF_W + FRAC_W + 1;
  localparam int unsigned COEF_BITS = $bits(kcf_dpd_coef_t);

  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;

  typedef struct packed {
    diff_t q;
    diff_t i;
  } coef_diff_t;

  typedef struct packed {
    product_t q;
    product_t i;
  } coef_product_t;

  // ---------------------------------------------------------------------------
  // Shadow writes
  // ---------------------------------------------------------------------------

  // Writes decode their entry, so that no shifter spans the arrays. The
  // tables are data and have no reset. Entries are split by parity, so that
  // the two neighbours of any position sit in different arrays.
  logic          [        1:0][ENTRIES-1:0][1:0] written_q;
  kcf_dpd_coef_t [        1:0][   EVEN-1:0]      even_q;
  kcf_dpd_coef_t [        1:0][    ODD-1:0]      odd_q;
  logic          [ENTRIES-1:0]                   entry_hit;

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      entry_hit[entry] = write_entry == ENTRY_IDX_W'(entry);
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    logic table_select;

    assign table_select = table_write && write_bank == bank[0];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        written_q[bank] <= '0;
      end else begin
        for (int entry = 0; entry < ENTRIES; entry++) begin
          if (table_select && entry_hit[entry]) begin
            written_q[bank][entry][write_comp] <= 1'b1;
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (table_select) begin
        for (int half = 0; half < EVEN; half++) begin
          if (entry_hit[2*half]) begin
            if (write_comp) begin
              even_q[bank][half].q <= write_value;
            end else begin
              even_q[bank][half].i <= write_value;
            end
          end
        end
        for (int half = 0; half < ODD; half++) begin
          if (entry_hit[2*half+1]) begin
            if (write_comp) begin
              odd_q[bank][half].q <= write_value;
            end else begin
              odd_q[bank][half].i <= write_value;
            end
          end
        end
      end
    end

    // A bank can be swapped in only with both components of every entry
    assign filled[bank] = &written_q[bank];
  end

  // ---------------------------------------------------------------------------
  // Entry read, stage ENV_LAT + 1
  // ---------------------------------------------------------------------------

  // Position i reads even entry (i + 1) / 2 and odd entry i / 2, both from the
  // beat's bank. The selects are one-hot over both banks, so the reads are
  // AND-OR trees and no bank multiplexer stands in front of them.
  kcf_dpd_coef_t [LANES-1:0]             low_1_q;
  kcf_dpd_coef_t [LANES-1:0]             high_1_q;
  logic          [LANES-1:0][FRAC_W-1:0] frac_1_q;
  kcf_dpd_coef_t [LANES-1:0]             low_read;
  kcf_dpd_coef_t [LANES-1:0]             high_read;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_read_lane
    logic          [INDEX_W-1:0]           index;
    logic          [  ENTRIES:0]           index_hit;
    logic          [        1:0][EVEN-1:0] even_hit;
    logic          [        1:0][ ODD-1:0] odd_hit;
    kcf_dpd_coef_t                         even_word;
    kcf_dpd_coef_t                         odd_word;

    assign index = pos[lane].index;

    // index_hit[e + 1] is set for index e
    always_comb begin
      index_hit[0] = 1'b0;
      for (int entry = 0; entry < ENTRIES; entry++) begin
        index_hit[entry+1] = index == INDEX_W'(entry);
      end
      for (int bank = 0; bank < 2; bank++) begin
        for (int half = 0; half < EVEN; half++) begin
          even_hit[bank][half] = read_bank == bank[0] && (index_hit[2*half] || index_hit[2*half+1]);
        end
        for (int half = 0; half < ODD; half++) begin
          odd_hit[bank][half] = read_bank == bank[0]
                                && (index_hit[2*half+1] || index_hit[2*half+2]);
        end
      end
    end

    always_comb begin
      even_word = '0;
      odd_word  = '0;
      for (int bank = 0; bank < 2; bank++) begin
        for (int half = 0; half < EVEN; half++) begin
          even_word |= {COEF_BITS{even_hit[bank][half]}} & even_q[bank][half];
        end
        for (int half = 0; half < ODD; half++) begin
          odd_word |= {COEF_BITS{odd_hit[bank][half]}} & odd_q[bank][half];
        end
      end
    end

    // At the last entry both neighbours are the even entry
    assign low_read[lane]  = index[0] ? odd_word : even_word;
    assign high_read[lane] = (index[0] || index == INDEX_W'(LAST)) ? even_word : odd_word;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_1_q  <= '0;
      high_1_q <= '0;
      frac_1_q <= '0;
    end else if (step) begin
      low_1_q  <= low_read;
      high_1_q <= high_read;
      for (int lane = 0; lane < LANES; lane++) begin
        frac_1_q[lane] <= pos[lane].frac;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Difference, product and sum, stages ENV_LAT + 2 to ENV_LAT + 4
  // ---------------------------------------------------------------------------

  // floor((f d + 512) / 1024) is the product shifted down by ten, plus its
  // bit 9. The result lies between the two entries, so the sum is formed
  // modulo 2^COEF_W. Bit 9 is zero-extended by concatenation because Yosys
  // read_slang sign-extends a size cast of a bit of a signed typedef.
  kcf_dpd_coef_t [LANES-1:0]             low_2_q;
  coef_diff_t    [LANES-1:0]             diff_2_q;
  logic          [LANES-1:0][FRAC_W-1:0] frac_2_q;
  kcf_dpd_coef_t [LANES-1:0]             low_3_q;
  coef_product_t [LANES-1:0]             product_3_q;

  function automatic logic [COEF_W-1:0] round_add(input logic [COEF_W-1:0] low,
                                                  input product_t product);
    return low + product[FRAC_W+COEF_W-1:FRAC_W] + {{(COEF_W - 1) {1'b0}}, product[FRAC_W-1]};
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_2_q     <= '0;
      diff_2_q    <= '0;
      frac_2_q    <= '0;
      low_3_q     <= '0;
      product_3_q <= '0;
      gain        <= '0;
    end else if (step) begin
      low_2_q  <= low_1_q;
      frac_2_q <= frac_1_q;
      low_3_q  <= low_2_q;
      for (int lane = 0; lane < LANES; lane++) begin
        diff_2_q[lane].i <= DIFF_W'(high_1_q[lane].i) - DIFF_W'(low_1_q[lane].i);
        diff_2_q[lane].q <= DIFF_W'(high_1_q[lane].q) - DIFF_W'(low_1_q[lane].q);
        product_3_q[lane].i <= $signed({1'b0, frac_2_q[lane]}) * diff_2_q[lane].i;
        product_3_q[lane].q <= $signed({1'b0, frac_2_q[lane]}) * diff_2_q[lane].q;
        gain[lane].i <= round_add(low_3_q[lane].i, product_3_q[lane].i);
        gain[lane].q <= round_add(low_3_q[lane].q, product_3_q[lane].q);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // reset also disables the assertions

  // Writes name an entry of the table
  a_write_entry :
  assert property (@(posedge clk) disable iff (!rst_n) !table_write || 32'(write_entry) < ENTRIES);

  // Positions as the envelope unit forms them
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_check
    a_pos_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      pos[lane].index < INDEX_W'(LAST)
        || pos[lane].index == INDEX_W'(LAST) && pos[lane].frac == '0);
  end

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
