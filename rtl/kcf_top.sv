// =============================================================================
// kcf_top.sv
// Kohima-CFR crest-factor reduction engine
// =============================================================================

module kcf_top #(
    parameter kcf_pkg::kcf_cfg_t CFG = kcf_pkg::KCF_CFG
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
    input  logic                    s_pwr_tvalid,
    output logic                    s_pwr_tready,
    input  logic [            31:0] s_pwr_tdata,
    input  logic [             2:0] s_pwr_tid,
    input  logic                    s_pwr_tlast,
    input  logic                    psel,
    input  logic                    penable,
    input  logic                    pwrite,
    input  logic [            11:0] paddr,
    input  logic [            31:0] pwdata,
    input  logic [             3:0] pstrb,
    /* verilator lint_off UNUSEDSIGNAL */
    // The block ignores the protection attributes
    input  logic [             2:0] pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                    pready,
    output logic [            31:0] prdata,
    output logic                    pslverr
);

  import kcf_pkg::*;

  // ---------------------------------------------------------------------------
  // Constants and types
  // ---------------------------------------------------------------------------

  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned ITERS = CFG.iterations;
  localparam int unsigned LATENCY = block_lat(CFG);
  localparam int unsigned COUNT_W = $clog2(LATENCY + 1);

  typedef logic [LANES-1:0][LANE_W-1:0] beat_t;

  typedef struct packed {
    logic  marker;
    beat_t iq;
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
  // Input slice and pipeline enable
  // ---------------------------------------------------------------------------

  stream_t s_axis_beat;
  stream_t in_beat;
  logic    in_ready;
  logic    in_valid;
  logic    out_room;
  logic    en;

  assign s_axis_beat.marker = s_axis_tuser;
  assign s_axis_beat.iq     = s_axis_tdata;

  kcf_axis_slice #(
      .data_t(stream_t)
  ) u_in_slice (
      .clk      (clk),
      .rst_n    (rst_n_sync),
      .in_valid (s_axis_tvalid),
      .in_ready (in_ready),
      .in_data  (s_axis_beat),
      .out_valid(in_valid),
      .out_ready(en),
      .out_data (in_beat)
  );

  assign s_axis_tready = in_ready && released;

  // Both terms are flop outputs of the slices.
  assign en = in_valid && out_room;

  // ---------------------------------------------------------------------------
  // Window control, pulse synthesis and weights
  // ---------------------------------------------------------------------------

  logic                                            first_win;
  kcf_winctx_t    [             1:0]               ctx;
  kcf_pulse_wr_t                                   pulse_wr;
  logic           [       ITERS-1:0][         1:0] bank_busy;
  kcf_inject_t                                     inject;
  kcf_band_diff_t                                  band_diff;
  kcf_bands_t                                      act_band;
  kcf_band_sums_t                                  band_sums;
  kcf_peak_evt_t  [       ITERS-1:0]               peak_evt;
  kcf_over_evt_t  [       ITERS-1:0]               over_evt;
  kcf_pwr_t                                        pwr;
  logic                                            pwr_ready;
  kcf_dpctl_t                                      ctl_active;
  kcf_dpctl_t                                      ctl_shadow;
  kcf_levels_t    [             1:0]               level_ctx;
  kcf_levels_t                                     level_active;
  kcf_levels_t                                     level_shadow;
  kcf_carrier_t   [CFG.carriers-1:0]               table_active;
  kcf_carrier_t   [CFG.carriers-1:0]               table_shadow;
  kcf_fairctl_t                                    fairctl;
  logic           [   CFG.slots-1:0][ENERGY_W-1:0] slot_energy;
  logic                                            commit_pending;
  logic                                            commit_request;
  logic                                            commit_apply;
  kcf_proto_req_t                                  proto_req;
  kcf_proto_rsp_t                                  proto_rsp;
  logic           [   CFG.slots-1:0]               slots_in_use;
  logic                                            bank_valid;
  logic                                            active_bank;
  logic                                            building;
  logic                                            pulse_ready;
  logic           [      COEF_W-1:0]               center_i;
  logic           [      COEF_W-1:0]               center_q;
  logic           [CFG.carriers-1:0][   PWR_W-1:0] car_power;
  logic           [CFG.carriers-1:0][   EVM_W-1:0] car_evm;
  logic           [CFG.carriers-1:0][WEIGHT_W-1:0] car_weight;
  logic           [CFG.carriers-1:0][  LOGW_W-1:0] car_logw;
  logic                                            evt_overrun;
  logic                                            evt_missing_report;
  logic                                            evt_zero_power;
  logic                                            evt_sideband_index;
  logic                                            evt_short_window;
  logic                                            evt_quiet_window;
  logic                                            evt_empty_band;

  assign pwr.last    = s_pwr_tlast;
  assign pwr.carrier = s_pwr_tid;
  assign pwr.power   = s_pwr_tdata;

  kcf_ctrl #(
      .CFG        (CFG),
      .proto_req_t(kcf_proto_req_t),
      .proto_rsp_t(kcf_proto_rsp_t),
      .pulse_wr_t (kcf_pulse_wr_t),
      .band_sums_t(kcf_band_sums_t)
  ) u_ctrl (
      .clk               (clk),
      .rst_n             (rst_n_sync),
      .en                (en),
      .in_marker         (in_beat.marker),
      .in_win            (first_win),
      .ctx               (ctx),
      .level_ctx         (level_ctx),
      .bank_busy         (bank_busy),
      .pulse_wr          (pulse_wr),
      .inject            (inject),
      .band_sums         (band_sums),
      .pwr_valid         (s_pwr_tvalid),
      .pwr_ready         (pwr_ready),
      .pwr               (pwr),
      .ctl_active        (ctl_active),
      .ctl_shadow        (ctl_shadow),
      .level_active      (level_active),
      .level_shadow      (level_shadow),
      .table_active      (table_active),
      .table_shadow      (table_shadow),
      .fairctl           (fairctl),
      .slot_energy       (slot_energy),
      .commit_pending    (commit_pending),
      .commit_request    (commit_request),
      .commit_apply      (commit_apply),
      .proto_req         (proto_req),
      .proto_rsp         (proto_rsp),
      .slots_in_use      (slots_in_use),
      .bank_valid        (bank_valid),
      .active_bank       (active_bank),
      .building          (building),
      .pulse_ready       (pulse_ready),
      .center_i          (center_i),
      .center_q          (center_q),
      .car_power         (car_power),
      .car_evm           (car_evm),
      .car_weight        (car_weight),
      .car_logw          (car_logw),
      .evt_overrun       (evt_overrun),
      .evt_missing_report(evt_missing_report),
      .evt_zero_power    (evt_zero_power),
      .evt_sideband_index(evt_sideband_index),
      .evt_short_window  (evt_short_window),
      .evt_quiet_window  (evt_quiet_window),
      .evt_empty_band    (evt_empty_band)
  );

  assign s_pwr_tready = pwr_ready && released;

  // ---------------------------------------------------------------------------
  // Iterations
  // ---------------------------------------------------------------------------

  beat_t [ITERS:0] stage_iq;
  logic  [ITERS:0] stage_marker;
  logic  [ITERS:0] stage_win;

  assign stage_iq[0]     = in_beat.iq;
  assign stage_marker[0] = in_beat.marker;
  assign stage_win[0]    = first_win;

  for (genvar iter = 0; iter < ITERS; iter++) begin : g_iter
    kcf_iteration #(
        .CFG       (CFG),
        .ITERATION (iter),
        .IS_LAST   (iter == ITERS - 1),
        .pulse_wr_t(kcf_pulse_wr_t)
    ) u_iteration (
        .clk       (clk),
        .rst_n     (rst_n_sync),
        .en        (en),
        .in_iq     (stage_iq[iter]),
        .in_marker (stage_marker[iter]),
        .in_win    (stage_win[iter]),
        .out_iq    (stage_iq[iter+1]),
        .out_marker(stage_marker[iter+1]),
        .out_win   (stage_win[iter+1]),
        .ctx       (ctx),
        .level_ctx (level_ctx),
        .pulse_wr  (pulse_wr),
        .bank_busy (bank_busy[iter]),
        .peak_evt  (peak_evt[iter]),
        .over_evt  (over_evt[iter])
    );
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------

  logic apb_ready;

  // The residual test trails the last iteration output by a few beats, so the
  // statistics follow the parity that comes with the residual events.
  kcf_regs #(
      .CFG        (CFG),
      .proto_req_t(kcf_proto_req_t),
      .proto_rsp_t(kcf_proto_rsp_t)
  ) u_regs (
      .clk               (clk),
      .rst_n             (rst_n_sync),
      .en                (en),
      .psel              (psel),
      .penable           (penable),
      .pwrite            (pwrite),
      .paddr             (paddr),
      .pwdata            (pwdata),
      .pstrb             (pstrb),
      .pready            (apb_ready),
      .prdata            (prdata),
      .pslverr           (pslverr),
      .ctl_active        (ctl_active),
      .ctl_shadow        (ctl_shadow),
      .level_active      (level_active),
      .level_shadow      (level_shadow),
      .table_active      (table_active),
      .table_shadow      (table_shadow),
      .fairctl           (fairctl),
      .slot_energy       (slot_energy),
      .commit_pending    (commit_pending),
      .commit_request    (commit_request),
      .commit_apply      (commit_apply),
      .proto_req         (proto_req),
      .proto_rsp         (proto_rsp),
      .slots_in_use      (slots_in_use),
      .bank_valid        (bank_valid),
      .active_bank       (active_bank),
      .building          (building),
      .pulse_ready       (pulse_ready),
      .center_i          (center_i),
      .center_q          (center_q),
      .car_power         (car_power),
      .car_evm           (car_evm),
      .car_weight        (car_weight),
      .car_logw          (car_logw),
      .evt_overrun       (evt_overrun),
      .evt_missing_report(evt_missing_report),
      .evt_zero_power    (evt_zero_power),
      .evt_sideband_index(evt_sideband_index),
      .evt_short_window  (evt_short_window),
      .evt_quiet_window  (evt_quiet_window),
      .evt_empty_band    (evt_empty_band),
      .act_band          (act_band),
      .peak_evt          (peak_evt),
      .over_evt          (over_evt[ITERS-1]),
      .out_win           (over_evt[ITERS-1].win)
  );

  assign pready = apb_ready && released;

  // ---------------------------------------------------------------------------
  // Output slice
  // ---------------------------------------------------------------------------

  // Beat 0 leaves the last iteration on enable number LATENCY. Until then the
  // iterations carry the zero history that follows reset, which never reaches
  // the output.
  logic    [COUNT_W-1:0] fill_q;
  logic                  primed;
  logic                  out_push;
  stream_t               out_beat;
  stream_t               m_axis_beat;
  logic                  out_valid;

  assign primed   = fill_q == COUNT_W'(LATENCY);
  assign out_push = en && primed;

  always_ff @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      fill_q <= '0;
    end else if (en && !primed) begin
      fill_q <= fill_q + 1'b1;
    end
  end

  assign out_beat.marker = stage_marker[ITERS];
  assign out_beat.iq     = stage_iq[ITERS];

  kcf_axis_slice #(
      .data_t(stream_t)
  ) u_out_slice (
      .clk      (clk),
      .rst_n    (rst_n_sync),
      .in_valid (out_push),
      .in_ready (out_room),
      .in_data  (out_beat),
      .out_valid(out_valid),
      .out_ready(m_axis_tready),
      .out_data (m_axis_beat)
  );

  assign m_axis_tvalid = out_valid && released;
  assign m_axis_tdata  = m_axis_beat.iq;
  assign m_axis_tuser  = m_axis_beat.marker;

  // ---------------------------------------------------------------------------
  // Injected energy and its band sums
  // ---------------------------------------------------------------------------

  kcf_fair_tap #(
      .CFG        (CFG),
      .band_diff_t(kcf_band_diff_t)
  ) u_fair_tap (
      .clk      (clk),
      .rst_n    (rst_n_sync),
      .en       (en),
      .out_push (out_push),
      .in_iq    (in_beat.iq),
      .out_iq   (stage_iq[ITERS]),
      .out_win  (stage_win[ITERS]),
      .inject   (inject),
      .band_diff(band_diff)
  );

  kcf_fair_band #(
      .CFG        (CFG),
      .band_diff_t(kcf_band_diff_t),
      .bands_t    (kcf_bands_t),
      .band_sums_t(kcf_band_sums_t)
  ) u_fair_band (
      .clk      (clk),
      .rst_n    (rst_n_sync),
      .band_diff(band_diff),
      .bands    (act_band),
      .sums     (band_sums)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Stages of the residual test behind the last iteration output
  localparam int unsigned RESIDUAL_LAT = 4;

  logic [RESIDUAL_LAT-1:0] out_win_line_q;

  always_ff @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      out_win_line_q <= '0;
    end else if (en) begin
      out_win_line_q <= {out_win_line_q[RESIDUAL_LAT-2:0], stage_win[ITERS]};
    end
  end

  a_statistics_parity :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
    over_evt[ITERS-1].win == out_win_line_q[RESIDUAL_LAT-1]);

  logic m_axis_wait;

  assign m_axis_wait = m_axis_tvalid && !m_axis_tready;

  a_m_axis_held :
  assert property (@(posedge clk) disable iff (!rst_n_sync) m_axis_wait |=> m_axis_tvalid);

  a_m_axis_stable :
  assert property (@(posedge clk) disable iff (!rst_n_sync) m_axis_wait |=> $stable(m_axis_beat));

  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n_sync) out_push |-> out_room);

  a_enable_needs_input :
  assert property (@(posedge clk) disable iff (!rst_n_sync) en |-> in_valid);

  // Sideband ready whenever out of reset
  a_power_ready :
  assert property (@(posedge clk) disable iff (!rst_n_sync) s_pwr_tready);

  a_quiet_in_reset :
  assert property (@(posedge clk)
    !rst_n_sync |-> !s_axis_tready && !s_pwr_tready && !pready && !m_axis_tvalid);

  a_output_after_fill :
  assert property (@(posedge clk) disable iff (!rst_n_sync) out_valid |-> primed);
`endif

endmodule
