// =============================================================================
// kcf_iteration.sv
// One cancellation iteration
// =============================================================================

module kcf_iteration #(
    parameter kcf_pkg::kcf_cfg_t CFG        = kcf_pkg::KCF_CFG,
    parameter int unsigned       ITERATION  = 0,
    parameter bit                IS_LAST    = 1'b0,
    parameter type               peak_t     = kcf_pkg::kcf_peak_t,
    parameter type               req_t      = kcf_pkg::kcf_excess_req_t,
    parameter type               start_t    = kcf_pkg::kcf_start_t,
    parameter type               pulse_wr_t = kcf_pkg::kcf_pulse_wr_t
) (
    input  logic                                                        clk,
    input  logic                                                        rst_n,
    input  logic                                                        en,
    input  logic                   [CFG.lanes-1:0][kcf_pkg::LANE_W-1:0] in_iq,
    input  logic                                                        in_marker,
    input  logic                                                        in_win,
    output logic                   [CFG.lanes-1:0][kcf_pkg::LANE_W-1:0] out_iq,
    output logic                                                        out_marker,
    output logic                                                        out_win,
    input  kcf_pkg::kcf_winctx_t   [          1:0]                      ctx,
    input  kcf_pkg::kcf_levels_t   [          1:0]                      level_ctx,
    input  pulse_wr_t                                                   pulse_wr,
    output logic                   [          1:0]                      bank_busy,
    output kcf_pkg::kcf_peak_evt_t                                      peak_evt,
    output kcf_pkg::kcf_over_evt_t                                      over_evt
);

  import kcf_pkg::*;

  // ---------------------------------------------------------------------------
  // Peak path
  // ---------------------------------------------------------------------------

  peak_t       [     CFG.lanes-1:0]             peak;
  logic                                         peak_win;
  req_t                                         req;
  start_t                                       start;
  logic signed [     CFG.lanes-1:0][PSUM_W-1:0] psum_i;
  logic signed [     CFG.lanes-1:0][PSUM_W-1:0] psum_q;
  logic        [CFG.generators-1:0]             gen_busy;

  kcf_detect #(
      .CFG   (CFG),
      .peak_t(peak_t)
  ) u_detect (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (en),
      .in_iq   (in_iq),
      .in_win  (in_win),
      .ctx     (ctx),
      .peak    (peak),
      .peak_win(peak_win)
  );

  kcf_alloc #(
      .CFG      (CFG),
      .ITERATION(ITERATION),
      .peak_t   (peak_t),
      .req_t    (req_t)
  ) u_alloc (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (en),
      .peak     (peak),
      .peak_win (peak_win),
      .ctx      (ctx),
      .level_ctx(level_ctx),
      .req      (req),
      .evt      (peak_evt),
      .bank_busy(bank_busy)
  );

  kcf_excess #(
      .CFG    (CFG),
      .req_t  (req_t),
      .start_t(start_t)
  ) u_excess (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (en),
      .req  (req),
      .start(start)
  );

  kcf_cpg #(
      .CFG       (CFG),
      .start_t   (start_t),
      .pulse_wr_t(pulse_wr_t)
  ) u_cpg (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (en),
      .start   (start),
      .pulse_wr(pulse_wr),
      .psum_i  (psum_i),
      .psum_q  (psum_q),
      .gen_busy(gen_busy)
  );

  // ---------------------------------------------------------------------------
  // Main path
  // ---------------------------------------------------------------------------

  kcf_cancel #(
      .CFG    (CFG),
      .IS_LAST(IS_LAST)
  ) u_cancel (
      .clk       (clk),
      .rst_n     (rst_n),
      .en        (en),
      .in_iq     (in_iq),
      .in_marker (in_marker),
      .in_win    (in_win),
      .psum_i    (psum_i),
      .psum_q    (psum_q),
      .ctx       (ctx),
      .out_iq    (out_iq),
      .out_marker(out_marker),
      .out_win   (out_win),
      .over_evt  (over_evt)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  // The pulse beat of a peak reaches the subtraction together with the
  // delayed beat of that peak only if the main path is exactly as long as the
  // peak path plus the pulse lead.
  localparam int unsigned DETECT_LAT = detect_lat(CFG);
  localparam int unsigned START_LAT = DETECT_LAT + ALLOC_LAT + EXCESS_LAT;
  localparam int unsigned PEAK_PATH = START_LAT + CPG_LAT + pulse_pre_beats(CFG);

  if (cancel_delay(CFG) != PEAK_PATH) begin : g_delay_check
    $error("kcf_iteration: main path and peak path do not line up");
  end
  if (iteration_lat(CFG) != cancel_delay(CFG) + CANCEL_LAT) begin : g_latency_check
    $error("kcf_iteration: iteration latency does not match the cancel stages");
  end

`ifndef SYNTHESIS
  // Window parity of the beat whose peak starts now, kept for the check below
  logic [START_LAT-1:0] start_win_line_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_win_line_q <= '0;
    end else if (en) begin
      start_win_line_q <= {start_win_line_q[START_LAT-2:0], in_win};
    end
  end

  a_start_on_idle_generator :
  assert property (@(posedge clk) disable iff (!rst_n) en && start.valid |-> !gen_busy[start.gen]);

  a_start_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    en && start.valid |-> start.win == start_win_line_q[START_LAT-1]);

  a_request_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    en && req.valid |-> req.win == start_win_line_q[START_LAT-EXCESS_LAT-1]);

  a_peak_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    en |-> peak_win == start_win_line_q[DETECT_LAT-1]);

  a_start_bank_held :
  assert property (@(posedge clk) disable iff (!rst_n) en && start.valid |-> bank_busy[start.bank]);
`endif

endmodule
