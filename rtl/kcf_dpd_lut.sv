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

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------

  logic              active_bank_q;
  logic              pending_q;
  logic [PEND_W-1:0] pend_count_q;
  logic              shadow;
  logic              write_bank_q;

  assign shadow = !active_bank_q;

  // Table accesses take the shadow bank from a copy without reset, one cycle
  // late, so that a reset near a clock edge cannot move a write into the
  // bank in force. The bank changes only at an accepted swap, and no request
  // comes in the response cycle after it.
  always_ff @(posedge clk) begin
    write_bank_q <= shadow;
  end

  kcf_dpd_branch_t [         1:0][BRANCHES-1:0] settings_q;
  logic            [BRANCHES-1:0][         1:0] filled;
  logic            [BRANCHES-1:0]               branch_blocked;

  // A swap is blocked by an enabled shadow branch with an entry not written
  always_comb begin
    for (int branch = 0; branch < BRANCHES; branch++) begin
      branch_blocked[branch] = settings_q[shadow][branch].enable && !filled[branch][shadow];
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
  // Shadow settings
  // ---------------------------------------------------------------------------

  logic [1:0][BRANCHES-1:0] setting_select;

  for (genvar bank = 0; bank < 2; bank++) begin : g_setting_bank
    for (genvar branch = 0; branch < BRANCHES; branch++) begin : g_setting
      assign setting_select[bank][branch] = shadow == bank[0]
                                            && lut_req.branch == BRANCH_IDX_W'(branch);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          settings_q[bank][branch] <= '0;
        end else if (setting_write && setting_select[bank][branch]) begin
          settings_q[bank][branch] <= '{
              env_delay: lut_req.wdata[10:8],
              data_delay: lut_req.wdata[6:4],
              enable: lut_req.wdata[0]
          };
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Branch tables
  // ---------------------------------------------------------------------------

  // Each branch holds both banks of its table, the written bits and the
  // interpolation of every lane, stages ENV_LAT + 1 to ENV_LAT + 4
  logic          [  COEF_W-1:0]            write_value;
  kcf_dpd_coef_t [BRANCHES-1:0][LANES-1:0] gain;

  assign write_value = lut_req.wdata[COEF_W-1:0];

  for (genvar branch = 0; branch < BRANCHES; branch++) begin : g_branch
    logic branch_write;

    assign branch_write = table_write && lut_req.branch == BRANCH_IDX_W'(branch);

    kcf_dpd_lut_branch #(
        .CFG(CFG)
    ) u_branch (
        .clk        (clk),
        .rst_n      (rst_n),
        .step       (step),
        .table_write(branch_write),
        .write_bank (write_bank_q),
        .write_entry(lut_req.entry),
        .write_comp (lut_req.comp),
        .write_value(write_value),
        .filled     (filled[branch]),
        .read_bank  (env_in.tag.bank),
        .pos        (env_in.pos[branch]),
        .gain       (gain[branch])
    );
  end

  // ---------------------------------------------------------------------------
  // Register read mirror
  // ---------------------------------------------------------------------------

  // Register reads come from a RAM copy of both banks, written with the
  // flops, because a read port over every flop of the tables would cost more
  // than the RAM.
  logic [MIRROR_ADDR_W-1:0] mirror_addr;
  logic                     mirror_write;
  logic [       COEF_W-1:0] mirror_rdata;

  assign mirror_addr = MIRROR_ADDR_W'(
      ((int'(write_bank_q) * BRANCHES + int'(lut_req.branch)) * ENTRIES + int'(lut_req.entry)) * 2
      + int'(lut_req.comp));
  assign mirror_write = lut_req.op == LUT_TABLE_WRITE;

  kcf_ram_1p #(
      .DEPTH(MIRROR_DEPTH),
      .WIDTH(COEF_W)
  ) u_mirror (
      .clk  (clk),
      .en   (table_write || table_read),
      .we   (mirror_write),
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
  // Tags and settings, stages ENV_LAT + 1 to ENV_LAT + 4
  // ---------------------------------------------------------------------------

  kcf_dpd_tag_t                   tag_1_q;
  kcf_dpd_tag_t                   tag_2_q;
  kcf_dpd_tag_t                   tag_3_q;
  kcf_dpd_tag_t                   out_tag_q;
  kcf_dpd_branch_t [BRANCHES-1:0] out_settings_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_1_q        <= '0;
      tag_2_q        <= '0;
      tag_3_q        <= '0;
      out_tag_q      <= '0;
      out_settings_q <= '0;
    end else if (step) begin
      tag_1_q        <= env_in.tag;
      tag_2_q        <= tag_1_q;
      tag_3_q        <= tag_2_q;
      out_tag_q      <= tag_3_q;
      out_settings_q <= settings_q[tag_3_q.bank];
    end
  end

  always_comb begin
    lut_out.tag      = out_tag_q;
    lut_out.settings = out_settings_q;
    lut_out.gain     = gain;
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

  // A read of a written entry returns the flops' value from the mirror. The
  // flops and written bits are reached by name inside the branches, because
  // no port of a branch reads them.
  localparam int unsigned SELECT_W = $clog2(BRANCHES);

  logic                            read_bank_q;
  logic          [   SELECT_W-1:0] read_branch_q;
  logic          [ENTRY_IDX_W-1:0] read_entry_q;
  logic                            read_comp_q;
  logic                            read_written_q;
  logic          [   BRANCHES-1:0] branch_written;
  kcf_dpd_coef_t [   BRANCHES-1:0] branch_word;
  kcf_dpd_coef_t                   read_word;

  for (genvar branch = 0; branch < BRANCHES; branch++) begin : g_mirror_check
    assign branch_written[branch] =
        g_branch[branch].u_branch.written_q[shadow][lut_req.entry][lut_req.comp];
    assign branch_word[branch] = read_entry_q[0]
        ? g_branch[branch].u_branch.odd_q[read_bank_q][read_entry_q>>1]
        : g_branch[branch].u_branch.even_q[read_bank_q][read_entry_q>>1];
  end

  always_ff @(posedge clk) begin
    if (table_read) begin
      read_bank_q    <= shadow;
      read_branch_q  <= lut_req.branch[SELECT_W-1:0];
      read_entry_q   <= lut_req.entry;
      read_comp_q    <= lut_req.comp;
      read_written_q <= branch_written[lut_req.branch[SELECT_W-1:0]];
    end
  end

  assign read_word = branch_word[read_branch_q];

  a_mirror :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(rsp_table_q && read_written_q)
      || mirror_rdata == (read_comp_q ? read_word.q : read_word.i));

  // Table writes
  a_write_bank_current :
  assert property (@(posedge clk) disable iff (!rst_n) lut_req.valid |-> write_bank_q == shadow);

  a_table_write_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
    table_write |-> lut_req.valid && lut_req.op == LUT_TABLE_WRITE && !pending_q);

  a_mirror_write_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
    (table_write || table_read) && mirror_write |-> table_write);

  a_write_fields_known :
  assert property (@(posedge clk) disable iff (!rst_n) table_write |-> !$isunknown(
      {write_bank_q, lut_req.branch, lut_req.entry, lut_req.comp}
  ));

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
