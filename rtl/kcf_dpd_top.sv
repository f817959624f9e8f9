// =============================================================================
// kcf_dpd_top.sv
// Kohima DPD actuator with observation capture and alignment
// =============================================================================

module kcf_dpd_top #(
    parameter kcf_dpd_pkg::kcf_dpd_cfg_t CFG = kcf_dpd_pkg::KCF_DPD_CFG
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    s_axis_tvalid,
    output logic                    s_axis_tready,
    input  logic [32*CFG.lanes-1:0] s_axis_tdata,
    input  logic                    s_axis_tuser,
    output logic                    m_axis_tvalid,
    input  logic                    m_axis_tready,
    output logic [32*CFG.lanes-1:0] m_axis_tdata,
    output logic                    m_axis_tuser,
    input  logic                    s_orx_tvalid,
    output logic                    s_orx_tready,
    input  logic [32*CFG.lanes-1:0] s_orx_tdata,
    input  logic                    trigger,
    input  logic                    psel,
    input  logic                    penable,
    input  logic                    pwrite,
    input  logic [            15:0] paddr,
    input  logic [            31:0] pwdata,
    input  logic [             3:0] pstrb,
    input  logic [             2:0] pprot,
    output logic                    pready,
    output logic [            31:0] prdata,
    output logic                    pslverr,
    output logic                    irq
);

  import kcf_dpd_pkg::*;

  // ---------------------------------------------------------------------------
  // Constants and types
  // ---------------------------------------------------------------------------

  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned FILL_W = $clog2(DPD_LAT + 1);

  typedef struct packed {
    logic [USER_W-1:0] user;
    kcf_dpd_beat_t     beat;
  } stream_t;

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------

  logic rst_n_sync;
  logic released;

  kcf_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_n_sync(rst_n_sync),
      .released  (released)
  );

  // ---------------------------------------------------------------------------
  // Input slice and step
  // ---------------------------------------------------------------------------

  stream_t s_axis_stream;
  stream_t in_stream;
  logic    in_ready;
  logic    in_valid;
  logic    out_room;
  logic    step;

  assign s_axis_stream.user = s_axis_tuser;
  assign s_axis_stream.beat = s_axis_tdata;

  kcf_axis_slice #(
      .data_t(stream_t)
  ) u_in_slice (
      .clk      (clk),
      .rst_n    (rst_n_sync),
      .in_valid (s_axis_tvalid),
      .in_ready (in_ready),
      .in_data  (s_axis_stream),
      .out_valid(in_valid),
      .out_ready(step),
      .out_data (in_stream)
  );

  assign s_axis_tready = in_ready && released;

  // Both terms are flop outputs of the slices
  assign step = in_valid && out_room;

  // ---------------------------------------------------------------------------
  // Stage 0 and the window marker line
  // ---------------------------------------------------------------------------

  kcf_dpd_beat_t               stage0_beat_q;
  logic          [DPD_LAT-1:0] user_line_q;

  always_ff @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      stage0_beat_q <= '0;
      user_line_q   <= '0;
    end else if (step) begin
      stage0_beat_q <= in_stream.beat;
      user_line_q   <= {user_line_q[DPD_LAT-2:0], in_stream.user};
    end
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------

  logic                              bypass;
  kcf_dpd_lut_req_t                  lut_req;
  kcf_dpd_lut_rsp_t                  lut_rsp;
  kcf_dpd_lut_status_t               lut_status;
  logic                              swap_done;
  logic                  [LANES-1:0] saturated;
  logic                              sat_valid;
  kcf_dpd_cap_cfg_t                  cap_cfg;
  kcf_dpd_cap_cmd_t                  cap_cmd;
  kcf_dpd_cap_status_t               cap_status;
  kcf_dpd_align_cfg_t                align_cfg;
  logic                              align_start;
  kcf_dpd_align_status_t             align_status;
  kcf_dpd_write_back_t               write_back;
  kcf_dpd_cap_rd_req_t               regs_rd_req;
  kcf_dpd_cap_rd_rsp_t               regs_rd_rsp;
  logic                              apb_ready;
  logic                              regs_irq;

  kcf_dpd_regs #(
      .CFG     (CFG),
      .req_t   (kcf_dpd_lut_req_t),
      .rsp_t   (kcf_dpd_lut_rsp_t),
      .rd_req_t(kcf_dpd_cap_rd_req_t),
      .rd_rsp_t(kcf_dpd_cap_rd_rsp_t)
  ) u_regs (
      .clk         (clk),
      .rst_n       (rst_n_sync),
      .psel        (psel),
      .penable     (penable),
      .pwrite      (pwrite),
      .paddr       (paddr),
      .pwdata      (pwdata),
      .pstrb       (pstrb),
      .pprot       (pprot),
      .pready      (apb_ready),
      .prdata      (prdata),
      .pslverr     (pslverr),
      .bypass      (bypass),
      .lut_req     (lut_req),
      .lut_rsp     (lut_rsp),
      .lut_status  (lut_status),
      .swap_done   (swap_done),
      .saturated   (saturated),
      .sat_valid   (sat_valid),
      .cap_cfg     (cap_cfg),
      .cap_cmd     (cap_cmd),
      .cap_status  (cap_status),
      .align_cfg   (align_cfg),
      .align_start (align_start),
      .align_status(align_status),
      .write_back  (write_back),
      .cap_rd_req  (regs_rd_req),
      .cap_rd_rsp  (regs_rd_rsp),
      .irq         (regs_irq)
  );

  assign pready = apb_ready && released;
  assign irq    = regs_irq && released;

  // ---------------------------------------------------------------------------
  // Envelope, tables and actuator
  // ---------------------------------------------------------------------------

  logic                                     active_bank;
  kcf_dpd_settings_t                        active_settings;
  kcf_dpd_env_t                             env;
  logic              [LANES-1:0][AMP_W-1:0] env_amp;
  kcf_dpd_lut_out_t                         lut_out;
  kcf_dpd_beat_t                            act_beat;
  kcf_dpd_beat_t                            tap_beat;
  logic              [LANES-1:0][AMP_W-1:0] tap_amp;

  kcf_dpd_env #(
      .CFG(CFG)
  ) u_env (
      .clk            (clk),
      .rst_n          (rst_n_sync),
      .step           (step),
      .in_beat        (stage0_beat_q),
      .bypass         (bypass),
      .active_bank    (active_bank),
      .active_settings(active_settings),
      .env_out        (env),
      .amp_out        (env_amp)
  );

  kcf_dpd_lut #(
      .CFG  (CFG),
      .req_t(kcf_dpd_lut_req_t),
      .rsp_t(kcf_dpd_lut_rsp_t)
  ) u_lut (
      .clk            (clk),
      .rst_n          (rst_n_sync),
      .step           (step),
      .env_in         (env),
      .lut_out        (lut_out),
      .active_bank    (active_bank),
      .active_settings(active_settings),
      .lut_req        (lut_req),
      .lut_rsp        (lut_rsp),
      .lut_status     (lut_status),
      .swap_done      (swap_done)
  );

  kcf_dpd_act #(
      .CFG(CFG)
  ) u_act (
      .clk      (clk),
      .rst_n    (rst_n_sync),
      .step     (step),
      .in_beat  (stage0_beat_q),
      .lut_in   (lut_out),
      .amp_in   (env_amp),
      .out_beat (act_beat),
      .tap_beat (tap_beat),
      .tap_amp  (tap_amp),
      .saturated(saturated)
  );

  // ---------------------------------------------------------------------------
  // Fill counter and output slice
  // ---------------------------------------------------------------------------

  // Beat 0 reaches stage N-1 on step N. Until then the stages hold the zero
  // history that follows reset, which never reaches the output.
  logic    [FILL_W-1:0] fill_q;
  logic                 primed;
  logic                 out_push;
  stream_t              out_stream;
  stream_t              m_axis_stream;
  logic                 out_valid;

  assign primed   = fill_q == FILL_W'(DPD_LAT);
  assign out_push = step && primed;

  always_ff @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      fill_q <= '0;
    end else if (step && !primed) begin
      fill_q <= fill_q + 1'b1;
    end
  end

  assign out_stream.user = user_line_q[DPD_LAT-1];
  assign out_stream.beat = act_beat;

  kcf_axis_slice #(
      .data_t(stream_t)
  ) u_out_slice (
      .clk      (clk),
      .rst_n    (rst_n_sync),
      .in_valid (out_push),
      .in_ready (out_room),
      .in_data  (out_stream),
      .out_valid(out_valid),
      .out_ready(m_axis_tready),
      .out_data (m_axis_stream)
  );

  assign m_axis_tvalid = out_valid && released;
  assign m_axis_tdata  = m_axis_stream.beat;
  assign m_axis_tuser  = m_axis_stream.user;

  assign sat_valid     = out_push;

  // ---------------------------------------------------------------------------
  // Observation and capture
  // ---------------------------------------------------------------------------

  logic                orx_valid;
  logic                clear_valid;
  kcf_dpd_cap_cfg_t    cap_settings;
  kcf_dpd_cap_rd_req_t align_rd_req;
  kcf_dpd_cap_rd_rsp_t align_rd_rsp;
  kcf_dpd_cap_rd_req_t cap_rd_req;
  kcf_dpd_cap_rd_rsp_t cap_rd_rsp;

  assign s_orx_tready = released;
  assign orx_valid    = s_orx_tvalid && released;

  kcf_dpd_obs #(
      .CFG     (CFG),
      .rd_req_t(kcf_dpd_cap_rd_req_t),
      .rd_rsp_t(kcf_dpd_cap_rd_rsp_t)
  ) u_obs (
      .clk         (clk),
      .rst_n       (rst_n_sync),
      .step        (step),
      .tap_in_beat (tap_beat),
      .tap_out_beat(act_beat),
      .tap_amp     (tap_amp),
      .tap_user    (user_line_q[DPD_LAT-1]),
      .tap_valid   (primed),
      .orx_valid   (orx_valid),
      .orx_beat    (s_orx_tdata),
      .ext_trigger (trigger),
      .cfg         (cap_cfg),
      .cmd         (cap_cmd),
      .clear_valid (clear_valid),
      .settings    (cap_settings),
      .status      (cap_status),
      .rd_req      (cap_rd_req),
      .rd_rsp      (cap_rd_rsp)
  );

  // ---------------------------------------------------------------------------
  // Alignment
  // ---------------------------------------------------------------------------

  // The write-back composes with the settings held since the arm of the
  // capture, not the registers, which software may rewrite after the capture.
  kcf_dpd_align #(
      .CFG     (CFG),
      .rd_req_t(kcf_dpd_cap_rd_req_t),
      .rd_rsp_t(kcf_dpd_cap_rd_rsp_t)
  ) u_align (
      .clk        (clk),
      .rst_n      (rst_n_sync),
      .cfg        (align_cfg),
      .cap_cfg    (cap_settings),
      .start      (align_start),
      .status     (align_status),
      .write_back (write_back),
      .clear_valid(clear_valid),
      .rd_req     (align_rd_req),
      .rd_rsp     (align_rd_rsp)
  );

  // ---------------------------------------------------------------------------
  // Capture RAM read port
  // ---------------------------------------------------------------------------

  // The alignment owns the port while it runs. Each response goes back only to
  // the side that issued its request.
  logic [RD_LAT-1:0] align_read_q;

  assign cap_rd_req = align_status.busy ? align_rd_req : regs_rd_req;

  always_ff @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      align_read_q <= '0;
    end else begin
      align_read_q <= {align_read_q[RD_LAT-2:0], align_status.busy};
    end
  end

  always_comb begin
    align_rd_rsp       = cap_rd_rsp;
    regs_rd_rsp        = cap_rd_rsp;
    align_rd_rsp.valid = cap_rd_rsp.valid && align_read_q[RD_LAT-1];
    regs_rd_rsp.valid  = cap_rd_rsp.valid && !align_read_q[RD_LAT-1];
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic m_axis_wait;

  assign m_axis_wait = m_axis_tvalid && !m_axis_tready;

  a_m_axis_held :
  assert property (@(posedge clk) disable iff (!rst_n_sync) m_axis_wait |=> m_axis_tvalid);

  a_m_axis_stable :
  assert property (@(posedge clk) disable iff (!rst_n_sync) m_axis_wait |=> $stable(m_axis_stream));

  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n_sync) out_push |-> out_room);

  a_step_needs_input :
  assert property (@(posedge clk) disable iff (!rst_n_sync) step |-> in_valid);

  a_output_after_fill :
  assert property (@(posedge clk) disable iff (!rst_n_sync) out_valid |-> primed);

  a_quiet_in_reset :
  assert property (@(posedge clk)
    !rst_n_sync |-> !s_axis_tready && !s_orx_tready && !pready && !m_axis_tvalid && !irq);

  a_align_reads_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n_sync) align_rd_req.valid |-> align_status.busy);

  a_regs_reads_while_idle :
  assert property (@(posedge clk) disable iff (!rst_n_sync) regs_rd_req.valid |-> !align_status.busy);
`endif

endmodule
