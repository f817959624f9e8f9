// =============================================================================
// kcf_dpd_lut.sv
// Banked gain tables, swap control and interpolation
// =============================================================================

module kcf_dpd_lut #(
    parameter kcf_dpd_pkg::kcf_dpd_cfg_t CFG        = kcf_dpd_pkg::KCF_DPD_CFG,
    parameter type                       req_t      = kcf_dpd_pkg::kcf_dpd_lut_req_t,
    parameter type                       rsp_t      = kcf_dpd_pkg::kcf_dpd_lut_rsp_t,
    parameter type                       env_t      = kcf_dpd_pkg::kcf_dpd_env_t,
    parameter type                       out_t      = kcf_dpd_pkg::kcf_dpd_lut_out_t,
    parameter type                       settings_t = kcf_dpd_pkg::kcf_dpd_settings_t
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             step,
    input  env_t                             env_in,
    output out_t                             lut_out,
    output logic                             active_bank,
    output settings_t                        active_settings,
    input  req_t                             lut_req,
    output rsp_t                             lut_rsp,
    output kcf_dpd_pkg::kcf_dpd_lut_status_t lut_status,
    output logic                             swap_done
);

  import kcf_dpd_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------

  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned BRANCHES = CFG.branches;
  localparam int unsigned LAST = ENTRIES - 1;
  localparam int unsigned EVEN = (ENTRIES + 1) / 2;
  localparam int unsigned ODD = ENTRIES / 2;
  localparam int unsigned PRODUCT_W = DIFF_W + FRAC_W + 1;
  localparam int unsigned PEND_W = $clog2(PEND_STEPS + 1);
  localparam int unsigned MIRROR_DEPTH = 2 * BRANCHES * ENTRIES * 2;
  localparam int unsigned MIRROR_ADDR_W = $clog2(MIRROR_DEPTH);
  localparam int unsigned BRANCH_W = $bits(kcf_dpd_branch_t);
  localparam int unsigned COEF_BITS = $bits(kcf_dpd_coef_t);

  if ($bits(
          env_t
      ) != $bits(
          kcf_dpd_tag_t
      ) + BRANCHES * LANES * $bits(
          kcf_dpd_pos_t
      ) || $bits(
          settings_t
      ) != BRANCHES * BRANCH_W || $bits(
          out_t
      ) != $bits(
          kcf_dpd_tag_t
      ) + BRANCHES * BRANCH_W + BRANCHES * LANES * COEF_BITS) begin : g_type_check
    $error("kcf_dpd_lut: the port types do not match CFG");
  end

  if (BRANCHES > 2 ** BRANCH_IDX_W) begin : g_branch_width_check
    $error("kcf_dpd_lut: too many branches for the request");
  end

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
  // Requests
  // ---------------------------------------------------------------------------

  logic              active_bank_q;
  logic              pending_q;
  logic [PEND_W-1:0] pend_count_q;
  logic              shadow;

  assign shadow = !active_bank_q;

  kcf_dpd_branch_t [         1:0][BRANCHES-1:0]                   settings_q;
  logic            [         1:0][BRANCHES-1:0][ENTRIES-1:0][1:0] written_q;
  logic            [BRANCHES-1:0]                                 branch_blocked;

  // A swap is blocked by an enabled shadow branch with an entry not written
  always_comb begin
    for (int branch = 0; branch < BRANCHES; branch++) begin
      branch_blocked[branch] = settings_q[shadow][branch].enable && !(&written_q[shadow][branch]);
    end
  end

  logic table_write;
  logic table_read;
  logic setting_write;
  logic setting_read;
  logic swap_request;
  logic swap_accept;
  logic refused;

  assign table_write = lut_req.valid && lut_req.op == LUT_TABLE_WRITE && !pending_q;
  assign table_read = lut_req.valid && lut_req.op == LUT_TABLE_READ;
  assign setting_write = lut_req.valid && lut_req.op == LUT_SETTING_WRITE && !pending_q;
  assign setting_read = lut_req.valid && lut_req.op == LUT_SETTING_READ;
  assign swap_request = lut_req.valid && lut_req.op == LUT_SWAP;
  assign swap_accept = swap_request && !pending_q && !(|branch_blocked);

  assign refused = (lut_req.valid && pending_q
                    && (lut_req.op == LUT_TABLE_WRITE || lut_req.op == LUT_SETTING_WRITE
                     || lut_req.op == LUT_SWAP))
                   || (swap_request && |branch_blocked);

  // ---------------------------------------------------------------------------
  // Bank in force and pending swap
  // ---------------------------------------------------------------------------

  // The old bank stays in use until the PEND_STEPS-th step after the swap,
  // which moves the last beat tagged with it out of the pipeline.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_bank_q <= 1'b0;
      pending_q     <= 1'b0;
      pend_count_q  <= '0;
      swap_done     <= 1'b0;
    end else begin
      swap_done <= swap_accept;
      if (swap_accept) begin
        active_bank_q <= shadow;
        pending_q     <= 1'b1;
        pend_count_q  <= PEND_W'(PEND_STEPS);
      end else if (pending_q && step) begin
        pending_q    <= pend_count_q != PEND_W'(1);
        pend_count_q <= pend_count_q - PEND_W'(1);
      end
    end
  end

  assign active_bank            = active_bank_q;
  assign active_settings        = settings_t'(settings_q[active_bank_q]);
  assign lut_status.active_bank = active_bank_q;
  assign lut_status.pending     = pending_q;

  // ---------------------------------------------------------------------------
  // Shadow writes
  // ---------------------------------------------------------------------------

  // Writes decode their address, so that no shifter spans the arrays. The
  // tables are data and have no reset. Entries are split by parity, so that
  // the two neighbours of any position sit in different arrays.
  kcf_dpd_coef_t [        1:0][BRANCHES-1:0][EVEN-1:0] even_q;
  kcf_dpd_coef_t [        1:0][BRANCHES-1:0][ ODD-1:0] odd_q;
  logic          [        1:0][BRANCHES-1:0]           setting_select;
  logic          [ENTRIES-1:0]                         entry_hit;
  logic          [ COEF_W-1:0]                         write_value;

  assign write_value = lut_req.wdata[COEF_W-1:0];

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      entry_hit[entry] = lut_req.entry == ENTRY_IDX_W'(entry);
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    for (genvar branch = 0; branch < BRANCHES; branch++) begin : g_branch
      logic table_select;

      assign setting_select[bank][branch] = shadow == bank[0]
                                            && lut_req.branch == BRANCH_IDX_W'(branch);
      assign table_select = table_write && setting_select[bank][branch];

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          settings_q[bank][branch] <= '0;
          written_q[bank][branch]  <= '0;
        end else begin
          if (setting_write && setting_select[bank][branch]) begin
            settings_q[bank][branch] <= '{
                env_delay: lut_req.wdata[10:8],
                data_delay: lut_req.wdata[6:4],
                enable: lut_req.wdata[0]
            };
          end
          for (int entry = 0; entry < ENTRIES; entry++) begin
            if (table_select && entry_hit[entry]) begin
              written_q[bank][branch][entry][lut_req.comp] <= 1'b1;
            end
          end
        end
      end

      always_ff @(posedge clk) begin
        if (table_select) begin
          for (int half = 0; half < EVEN; half++) begin
            if (entry_hit[2*half]) begin
              if (lut_req.comp) begin
                even_q[bank][branch][half].q <= write_value;
              end else begin
                even_q[bank][branch][half].i <= write_value;
              end
            end
          end
          for (int half = 0; half < ODD; half++) begin
            if (entry_hit[2*half+1]) begin
              if (lut_req.comp) begin
                odd_q[bank][branch][half].q <= write_value;
              end else begin
                odd_q[bank][branch][half].i <= write_value;
              end
            end
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Register read mirror
  // ---------------------------------------------------------------------------

  // Register reads come from a RAM copy of both banks, written with the
  // flops, because a read port over every flop of the tables would cost more
  // than the RAM.
  logic [MIRROR_ADDR_W-1:0] mirror_addr;
  logic [       COEF_W-1:0] mirror_rdata;

  assign mirror_addr = MIRROR_ADDR_W'(
      ((int'(shadow) * BRANCHES + int'(lut_req.branch)) * ENTRIES + int'(lut_req.entry)) * 2
      + int'(lut_req.comp));

  kcf_ram_1p #(
      .DEPTH(MIRROR_DEPTH),
      .WIDTH(COEF_W)
  ) u_mirror (
      .clk  (clk),
      .en   (table_write || table_read),
      .we   (table_write),
      .addr (mirror_addr),
      .wdata(write_value),
      .rdata(mirror_rdata)
  );

  // ---------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------

  logic                          rsp_valid_q;
  logic                          rsp_refused_q;
  logic                          rsp_table_q;
  logic            [PDATA_W-1:0] rsp_word_q;
  kcf_dpd_branch_t               setting_word;

  assign setting_word = settings_q[shadow][lut_req.branch];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q   <= 1'b0;
      rsp_refused_q <= 1'b0;
      rsp_table_q   <= 1'b0;
      rsp_word_q    <= '0;
    end else begin
      rsp_valid_q   <= lut_req.valid;
      rsp_refused_q <= refused;
      rsp_table_q   <= table_read;
      rsp_word_q    <= '0;
      if (setting_read) begin
        rsp_word_q[10:8] <= setting_word.env_delay;
        rsp_word_q[6:4]  <= setting_word.data_delay;
        rsp_word_q[0]    <= setting_word.enable;
      end
    end
  end

  always_comb begin
    lut_rsp = '0;
    lut_rsp.valid = rsp_valid_q;
    lut_rsp.refused = rsp_refused_q;
    lut_rsp.rdata   = rsp_table_q ? {{(PDATA_W - COEF_W) {mirror_rdata[COEF_W-1]}}, mirror_rdata}
                                  : rsp_word_q;
  end

  // ---------------------------------------------------------------------------
  // Entry read, stage ENV_LAT + 1
  // ---------------------------------------------------------------------------

  // Position i reads even entry (i + 1) / 2 and odd entry i / 2, both from the
  // beat's bank. The selects are one-hot over both banks, so the reads are
  // AND-OR trees and no bank multiplexer stands in front of them.
  kcf_dpd_tag_t                                        tag_1_q;
  kcf_dpd_coef_t [BRANCHES-1:0][LANES-1:0]             low_1_q;
  kcf_dpd_coef_t [BRANCHES-1:0][LANES-1:0]             high_1_q;
  logic          [BRANCHES-1:0][LANES-1:0][FRAC_W-1:0] frac_1_q;
  kcf_dpd_coef_t [BRANCHES-1:0][LANES-1:0]             low_read;
  kcf_dpd_coef_t [BRANCHES-1:0][LANES-1:0]             high_read;

  for (genvar branch = 0; branch < BRANCHES; branch++) begin : g_read_branch
    for (genvar lane = 0; lane < LANES; lane++) begin : g_read_lane
      logic          [INDEX_W-1:0]           index;
      logic          [  ENTRIES:0]           index_hit;
      logic          [        1:0][EVEN-1:0] even_hit;
      logic          [        1:0][ ODD-1:0] odd_hit;
      kcf_dpd_coef_t                         even_word;
      kcf_dpd_coef_t                         odd_word;

      assign index = env_in.pos[branch][lane].index;

      // index_hit[e + 1] is set for index e
      always_comb begin
        index_hit[0] = 1'b0;
        for (int entry = 0; entry < ENTRIES; entry++) begin
          index_hit[entry+1] = index == INDEX_W'(entry);
        end
        for (int bank = 0; bank < 2; bank++) begin
          for (int half = 0; half < EVEN; half++) begin
            even_hit[bank][half] = env_in.tag.bank == bank[0]
                                   && (index_hit[2*half] || index_hit[2*half+1]);
          end
          for (int half = 0; half < ODD; half++) begin
            odd_hit[bank][half] = env_in.tag.bank == bank[0]
                                  && (index_hit[2*half+1] || index_hit[2*half+2]);
          end
        end
      end

      always_comb begin
        even_word = '0;
        odd_word  = '0;
        for (int bank = 0; bank < 2; bank++) begin
          for (int half = 0; half < EVEN; half++) begin
            even_word |= {COEF_BITS{even_hit[bank][half]}} & even_q[bank][branch][half];
          end
          for (int half = 0; half < ODD; half++) begin
            odd_word |= {COEF_BITS{odd_hit[bank][half]}} & odd_q[bank][branch][half];
          end
        end
      end

      // At the last entry both neighbours are the even entry
      assign low_read[branch][lane] = index[0] ? odd_word : even_word;
      assign high_read[branch][lane] = (index[0] || index == INDEX_W'(LAST)) ? even_word : odd_word;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_1_q  <= '0;
      low_1_q  <= '0;
      high_1_q <= '0;
      frac_1_q <= '0;
    end else if (step) begin
      tag_1_q  <= env_in.tag;
      low_1_q  <= low_read;
      high_1_q <= high_read;
      for (int branch = 0; branch < BRANCHES; branch++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          frac_1_q[branch][lane] <= env_in.pos[branch][lane].frac;
        end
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
  kcf_dpd_tag_t                                        tag_2_q;
  kcf_dpd_coef_t [BRANCHES-1:0][LANES-1:0]             low_2_q;
  coef_diff_t    [BRANCHES-1:0][LANES-1:0]             diff_2_q;
  logic          [BRANCHES-1:0][LANES-1:0][FRAC_W-1:0] frac_2_q;
  kcf_dpd_tag_t                                        tag_3_q;
  kcf_dpd_coef_t [BRANCHES-1:0][LANES-1:0]             low_3_q;
  coef_product_t [BRANCHES-1:0][LANES-1:0]             product_3_q;

  function automatic logic [COEF_W-1:0] round_add(input logic [COEF_W-1:0] low,
                                                  input product_t product);
    return low + product[FRAC_W+COEF_W-1:FRAC_W] + {{(COEF_W - 1) {1'b0}}, product[FRAC_W-1]};
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_2_q     <= '0;
      low_2_q     <= '0;
      diff_2_q    <= '0;
      frac_2_q    <= '0;
      tag_3_q     <= '0;
      low_3_q     <= '0;
      product_3_q <= '0;
      lut_out     <= '0;
    end else if (step) begin
      tag_2_q  <= tag_1_q;
      low_2_q  <= low_1_q;
      frac_2_q <= frac_1_q;
      tag_3_q  <= tag_2_q;
      low_3_q  <= low_2_q;
      for (int branch = 0; branch < BRANCHES; branch++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          diff_2_q[branch][lane].i <= DIFF_W'(high_1_q[branch][lane].i)
                                      - DIFF_W'(low_1_q[branch][lane].i);
          diff_2_q[branch][lane].q <= DIFF_W'(high_1_q[branch][lane].q)
                                      - DIFF_W'(low_1_q[branch][lane].q);
          product_3_q[branch][lane].i <= $signed(
              {1'b0, frac_2_q[branch][lane]}
          ) * diff_2_q[branch][lane].i;
          product_3_q[branch][lane].q <= $signed(
              {1'b0, frac_2_q[branch][lane]}
          ) * diff_2_q[branch][lane].q;
          lut_out.gain[branch][lane].i <= round_add(
              low_3_q[branch][lane].i, product_3_q[branch][lane].i
          );
          lut_out.gain[branch][lane].q <= round_add(
              low_3_q[branch][lane].q, product_3_q[branch][lane].q
          );
        end
      end
      lut_out.tag      <= tag_3_q;
      lut_out.settings <= settings_q[tag_3_q.bank];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // reset also disables the assertions

  logic table_op;

  assign table_op = lut_req.op == LUT_TABLE_WRITE || lut_req.op == LUT_TABLE_READ;

  // Requests as the register block issues them
  a_request_gap :
  assert property (@(posedge clk) disable iff (!rst_n) !(lut_req.valid && lut_rsp.valid));

  a_request_op :
  assert property (@(posedge clk) disable iff (!rst_n)
    !lut_req.valid || lut_req.op inside {LUT_TABLE_WRITE, LUT_TABLE_READ, LUT_SETTING_WRITE,
                                         LUT_SETTING_READ, LUT_SWAP});

  a_request_branch :
  assert property (@(posedge clk) disable iff (!rst_n)
    !lut_req.valid || lut_req.op == LUT_SWAP || 32'(lut_req.branch) < BRANCHES);

  a_request_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    !lut_req.valid || !table_op || 32'(lut_req.entry) < ENTRIES);

  // Pending lasts exactly while steps remain to be counted
  a_pending_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    pending_q == (pend_count_q != '0) && 32'(pend_count_q) <= PEND_STEPS);

  a_swap_done :
  assert property (@(posedge clk) disable iff (!rst_n)
    swap_done == (lut_rsp.valid && !lut_rsp.refused && $past(
      swap_request
  )));

  // Positions as the envelope unit forms them
  for (genvar branch = 0; branch < BRANCHES; branch++) begin : g_branch_check
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_check
      a_pos_range :
      assert property (@(posedge clk) disable iff (!rst_n)
        env_in.pos[branch][lane].index < INDEX_W'(LAST)
          || env_in.pos[branch][lane].index == INDEX_W'(LAST)
           && env_in.pos[branch][lane].frac == '0);
    end
  end

  // A read of a written entry returns the flops' value from the mirror
  logic                             read_bank_q;
  logic          [BRANCH_IDX_W-1:0] read_branch_q;
  logic          [ ENTRY_IDX_W-1:0] read_entry_q;
  logic                             read_comp_q;
  logic                             read_written_q;
  kcf_dpd_coef_t                    read_word;

  always_ff @(posedge clk) begin
    if (table_read) begin
      read_bank_q    <= shadow;
      read_branch_q  <= lut_req.branch;
      read_entry_q   <= lut_req.entry;
      read_comp_q    <= lut_req.comp;
      read_written_q <= written_q[shadow][lut_req.branch][lut_req.entry][lut_req.comp];
    end
  end

  assign read_word = read_entry_q[0] ? odd_q[read_bank_q][read_branch_q][read_entry_q>>1]
                                     : even_q[read_bank_q][read_branch_q][read_entry_q>>1];

  a_mirror :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(rsp_table_q && read_written_q)
      || mirror_rdata == (read_comp_q ? read_word.q : read_word.i));

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
