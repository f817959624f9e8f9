// =============================================================================
// kcf_dpd_obs.sv
// Transmit and observation capture
// =============================================================================

module kcf_dpd_obs #(
    parameter kcf_dpd_pkg::kcf_dpd_cfg_t CFG      = kcf_dpd_pkg::KCF_DPD_CFG,
    parameter type                       rd_req_t = kcf_dpd_pkg::kcf_dpd_cap_rd_req_t,
    parameter type                       rd_rsp_t = kcf_dpd_pkg::kcf_dpd_cap_rd_rsp_t
) (
    input  logic                                                                     clk,
    input  logic                                                                     rst_n,
    input  logic                                                                     step,
    input  kcf_dpd_pkg::kcf_dpd_beat_t                                               tap_in_beat,
    input  kcf_dpd_pkg::kcf_dpd_beat_t                                               tap_out_beat,
    input  logic                             [CFG.lanes-1:0][kcf_dpd_pkg::AMP_W-1:0] tap_amp,
    input  logic                                                                     tap_user,
    input  logic                                                                     tap_valid,
    input  logic                                                                     orx_valid,
    input  kcf_dpd_pkg::kcf_dpd_beat_t                                               orx_beat,
    input  logic                                                                     ext_trigger,
    input  kcf_dpd_pkg::kcf_dpd_cap_cfg_t                                            cfg,
    input  kcf_dpd_pkg::kcf_dpd_cap_cmd_t                                            cmd,
    input  logic                                                                     clear_valid,
    output kcf_dpd_pkg::kcf_dpd_cap_cfg_t                                            settings,
    output kcf_dpd_pkg::kcf_dpd_cap_status_t                                         status,
    input  rd_req_t                                                                  rd_req,
    output rd_rsp_t                                                                  rd_rsp
);

  import kcf_dpd_pkg::*;

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------

  localparam int LANES = CFG.lanes;
  localparam int unsigned BEAT_W = LANES * LANE_W;
  localparam int unsigned LANE_SHIFT = $clog2(LANES);

  // Delay line in beats, deep enough that a read never meets the write
  localparam int unsigned LINE_DEPTH = (1 << IDELAY_W) / LANES;
  localparam int unsigned LINE_ADDR_W = $clog2(LINE_DEPTH);

  localparam int unsigned BEATS = CAP_SAMPLES / LANES;
  localparam int unsigned BEAT_ADDR_W = $clog2(BEATS);

  // Tap to writer in cycles: tap register, delay line, window, the beats the
  // filter looks ahead, and six filter stages
  localparam int unsigned AHEAD_BEATS = (LANES - 1 + kcf_dpd_frac_coef_pkg::FRAC_LOOKAHEAD) / LANES;
  localparam int unsigned PIPE_DELAY = AHEAD_BEATS + 9;
  localparam int unsigned GAIN_DELAY = 5;
  localparam int unsigned OBS_PAD = PIPE_DELAY - GAIN_DELAY;

  typedef kcf_dpd_iq_t [LANES-1:0] beat_t;

  // ---------------------------------------------------------------------------
  // Capture control
  // ---------------------------------------------------------------------------

  logic tap_move;
  logic obs_move;
  logic capturing;
  logic write_en;
  logic [BEAT_ADDR_W-1:0] write_addr;
  logic write_shift;

  assign tap_move = step && tap_valid;
  assign obs_move = orx_valid;

  kcf_dpd_capture #(
      .CFG       (CFG),
      .PIPE_DELAY(PIPE_DELAY)
  ) u_capture (
      .clk        (clk),
      .rst_n      (rst_n),
      .tap_move   (tap_move),
      .obs_move   (obs_move),
      .tap_amp    (tap_amp),
      .tap_user   (tap_user),
      .ext_trigger(ext_trigger),
      .cfg        (cfg),
      .cmd        (cmd),
      .clear_valid(clear_valid),
      .settings   (settings),
      .status     (status),
      .capturing  (capturing),
      .write_en   (write_en),
      .write_addr (write_addr),
      .write_shift(write_shift)
  );

  // ---------------------------------------------------------------------------
  // Transmit tap
  // ---------------------------------------------------------------------------

  beat_t tap_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_q <= '0;
    end else if (tap_move) begin
      tap_q <= settings.tap ? beat_t'(tap_out_beat) : beat_t'(tap_in_beat);
    end
  end

  // ---------------------------------------------------------------------------
  // Integer delay line
  // ---------------------------------------------------------------------------

  // The line holds beats, so D splits into a beat shift and, in the large
  // build, a lane shift. A beat shift of zero bypasses the register file,
  // whose read would otherwise meet the write of the same beat.
  logic  [LINE_ADDR_W-1:0] line_waddr_q;
  logic  [LINE_ADDR_W-1:0] line_raddr;
  logic  [   IDELAY_W-1:0] beat_shift;
  beat_t                   line_rdata;
  beat_t                   bypass_q;
  beat_t                   shifted;
  beat_t                   delayed;

  assign beat_shift = settings.idelay >> LANE_SHIFT;
  assign line_raddr = line_waddr_q - LINE_ADDR_W'(beat_shift);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_waddr_q <= '0;
      bypass_q     <= '0;
    end else if (tap_move) begin
      line_waddr_q <= line_waddr_q + 1'b1;
      bypass_q     <= tap_q;
    end
  end

  kcf_ram_1r1w #(
      .DEPTH (LINE_DEPTH),
      .WIDTH (BEAT_W),
      .data_t(beat_t)
  ) u_line (
      .clk  (clk),
      .we   (tap_move),
      .waddr(line_waddr_q),
      .wdata(tap_q),
      .re   (tap_move),
      .raddr(line_raddr),
      .rdata(line_rdata)
  );

  assign shifted = (beat_shift == '0) ? bypass_q : line_rdata;

  if (LANES > 1) begin : g_lane_shift
    kcf_dpd_iq_t shifted_upper_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        shifted_upper_q <= '0;
      end else if (tap_move) begin
        shifted_upper_q <= shifted[1];
      end
    end

    always_comb begin
      delayed = shifted;
      if (settings.idelay[0]) begin
        delayed[0] = shifted_upper_q;
        delayed[1] = shifted[0];
      end
    end
  end else begin : g_no_lane_shift
    assign delayed = shifted;
  end

  // ---------------------------------------------------------------------------
  // Fractional delay
  // ---------------------------------------------------------------------------

  beat_t tx_beat;

  kcf_dpd_frac #(
      .CFG(CFG)
  ) u_frac (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (tap_move),
      .fdelay  (settings.fdelay),
      .in_beat (delayed),
      .out_beat(tx_beat)
  );

  // ---------------------------------------------------------------------------
  // Observation gain and fixed delay
  // ---------------------------------------------------------------------------

  beat_t gain_beat;
  beat_t obs_pad_q [OBS_PAD];
  beat_t obs_beat;

  kcf_dpd_obs_gain #(
      .CFG(CFG)
  ) u_gain (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (obs_move),
      .gain    (settings.gain),
      .in_beat (beat_t'(orx_beat)),
      .out_beat(gain_beat)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int j = 0; j < OBS_PAD; j++) begin
        obs_pad_q[j] <= '0;
      end
    end else if (obs_move) begin
      obs_pad_q[0] <= gain_beat;
      for (int j = 1; j < OBS_PAD; j++) begin
        obs_pad_q[j] <= obs_pad_q[j-1];
      end
    end
  end

  assign obs_beat = obs_pad_q[OBS_PAD-1];

  // ---------------------------------------------------------------------------
  // Write beats
  // ---------------------------------------------------------------------------

  // A capture that starts at lane 1 writes each beat from the upper lane of
  // one beat and the lower lane of the next
  beat_t tx_write;
  beat_t obs_write;

  if (LANES > 1) begin : g_write_shift
    kcf_dpd_iq_t tx_upper_q;
    kcf_dpd_iq_t obs_upper_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tx_upper_q  <= '0;
        obs_upper_q <= '0;
      end else begin
        if (tap_move) begin
          tx_upper_q <= tx_beat[1];
        end
        if (obs_move) begin
          obs_upper_q <= obs_beat[1];
        end
      end
    end

    always_comb begin
      tx_write  = tx_beat;
      obs_write = obs_beat;
      if (write_shift) begin
        tx_write[0]  = tx_upper_q;
        tx_write[1]  = tx_beat[0];
        obs_write[0] = obs_upper_q;
        obs_write[1] = obs_beat[0];
      end
    end
  end else begin : g_no_write_shift
    logic unused_shift;

    assign unused_shift = write_shift;
    assign tx_write     = tx_beat;
    assign obs_write    = obs_beat;
  end

  // ---------------------------------------------------------------------------
  // Capture RAMs and read port
  // ---------------------------------------------------------------------------

  // Reads are refused while a capture runs, so the port serves one side only.
  // The port is driven from registers because each address bit loads every
  // macro of both RAMs, and the read data leave unregistered to keep RD_LAT.
  logic read_en;
  logic port_en_q;
  logic port_we_q;
  logic [BEAT_ADDR_W-1:0] port_addr_q;
  beat_t tx_wdata_q;
  beat_t obs_wdata_q;
  beat_t tx_rdata;
  beat_t obs_rdata;
  logic req_valid_q;
  logic rsp_valid_q;
  logic rsp_read_q;

  assign read_en = rd_req.valid && !capturing;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_en_q <= 1'b0;
    end else begin
      port_en_q <= write_en || read_en;
    end
  end

  // Only the enable is reset. The last beat of a capture is stored while done
  // is high, and a reset near a clock edge that cleared the write enable,
  // address and data could then write a mix of bits into another word.
  always_ff @(posedge clk) begin
    port_we_q   <= write_en;
    port_addr_q <= write_en ? write_addr : BEAT_ADDR_W'(rd_req.addr);
    if (write_en) begin
      tx_wdata_q  <= tx_write;
      obs_wdata_q <= obs_write;
    end
  end

  kcf_ram_1p #(
      .DEPTH (BEATS),
      .WIDTH (BEAT_W),
      .data_t(beat_t)
  ) u_tx_ram (
      .clk  (clk),
      .en   (port_en_q),
      .we   (port_we_q),
      .addr (port_addr_q),
      .wdata(tx_wdata_q),
      .rdata(tx_rdata)
  );

  kcf_ram_1p #(
      .DEPTH (BEATS),
      .WIDTH (BEAT_W),
      .data_t(beat_t)
  ) u_obs_ram (
      .clk  (clk),
      .en   (port_en_q),
      .we   (port_we_q),
      .addr (port_addr_q),
      .wdata(obs_wdata_q),
      .rdata(obs_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
      rsp_valid_q <= 1'b0;
      rsp_read_q  <= 1'b0;
    end else begin
      req_valid_q <= rd_req.valid;
      rsp_valid_q <= req_valid_q;
      rsp_read_q  <= port_en_q && !port_we_q;
    end
  end

  always_comb begin
    rd_rsp       = '0;
    rd_rsp.valid = rsp_valid_q;
    if (rsp_read_q) begin
      rd_rsp.tx  = kcf_dpd_beat_t'(tx_rdata);
      rd_rsp.obs = kcf_dpd_beat_t'(obs_rdata);
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  if (LANES != 1 && LANES != 2) begin : g_lanes_check
    $error("kcf_dpd_obs: one or two lanes only");
  end

  if (BEATS * LANES != CAP_SAMPLES || 32'(BEAT_ADDR_W) != CAP_BEAT_ADDR_W) begin : g_depth_check
    $error("kcf_dpd_obs: capture depth does not match the read address");
  end

  /* verilator lint_off SYNCASYNCNET */  // reset also disables the assertions
  a_port_one_side :
  assert property (@(posedge clk) disable iff (!rst_n) !(write_en && read_en));

  a_write_only_capturing :
  assert property (@(posedge clk) disable iff (!rst_n) write_en |-> capturing);

  a_response_latency :
  assert property (@(posedge clk) disable iff (!rst_n) rd_req.valid |-> ##RD_LAT rd_rsp.valid);

  a_response_requested :
  assert property (@(posedge clk) disable iff (!rst_n) rd_rsp.valid |-> $past(
      rd_req.valid, RD_LAT
  ));

  a_line_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n) tap_move && beat_shift != '0 |-> line_raddr != line_waddr_q);

  a_capture_moves :
  assert property (@(posedge clk) disable iff (!rst_n)
      status.capturing && !cmd.arm && !cmd.disarm && !(tap_move && obs_move) |=> status.aborting);

  a_disarm_stops_writes :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd.disarm && !cmd.arm |=> !write_en && !status.armed && !status.capturing);

  a_rd_addr_known :
  assert property (@(posedge clk) disable iff (!rst_n) rd_req.valid |-> !$isunknown(rd_req.addr));

  // Capture RAM port
  a_port_write_requested :
  assert property (@(posedge clk) disable iff (!rst_n) port_en_q && port_we_q |-> $past(
      write_en
  ) && port_addr_q == $past(
      write_addr
  ));

  a_port_read_requested :
  assert property (@(posedge clk) disable iff (!rst_n) port_en_q && !port_we_q |-> $past(
      read_en
  ) && port_addr_q == $past(
      BEAT_ADDR_W'(rd_req.addr)
  ));

  a_port_known :
  assert property (@(posedge clk) disable iff (!rst_n) port_en_q |-> !$isunknown(
      {port_we_q, port_addr_q}
  ));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
