// =============================================================================
// kcf_dpd_capture.sv
// Capture arming, triggers, write sequencing and abort
// =============================================================================

module kcf_dpd_capture
  import kcf_dpd_pkg::*;
#(
    parameter kcf_dpd_cfg_t CFG        = KCF_DPD_CFG,
    parameter int unsigned  PIPE_DELAY = 11
) (
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    input  logic                                                 tap_move,
    input  logic                                                 obs_move,
    input  logic                [      CFG.lanes-1:0][AMP_W-1:0] tap_amp,
    input  logic                                                 tap_user,
    input  logic                                                 ext_trigger,
    input  kcf_dpd_cap_cfg_t                                     cfg,
    input  kcf_dpd_cap_cmd_t                                     cmd,
    input  logic                                                 clear_valid,
    output kcf_dpd_cap_cfg_t                                     settings,
    output kcf_dpd_cap_status_t                                  status,
    output logic                                                 capturing,
    output logic                                                 write_en,
    output logic                [CAP_BEAT_ADDR_W-1:0]            write_addr,
    output logic                                                 write_shift
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------

  localparam int LANES = CFG.lanes;
  localparam int unsigned BEATS = CAP_SAMPLES / LANES;
  localparam int unsigned ADDR_W = $clog2(BEATS);
  localparam int unsigned FILL_W = IDELAY_W + 1;
  localparam int unsigned FILL_MARGIN = 8;
  localparam int unsigned WAIT_W = $clog2(PIPE_DELAY + 1);
  localparam int unsigned START_LANE_W = (LANES > 1) ? $clog2(LANES) : 1;

  localparam kcf_dpd_cap_cfg_t SETTINGS_RESET = '{
      tap: 1'b0,
      trigger: TRIG_SOFTWARE,
      level: '1,
      idelay: '0,
      fdelay: '0,
      gain: '{q: '0, i: GAIN_W'(1 << 16)}
  };

  typedef enum logic [1:0] {
    IDLE,
    ARMED,
    CAPTURE
  } state_e;

  // ---------------------------------------------------------------------------
  // Settings of the armed capture
  // ---------------------------------------------------------------------------

  kcf_dpd_cap_cfg_t settings_q;
  logic [FILL_W-1:0] need_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settings_q <= SETTINGS_RESET;
      need_q     <= FILL_W'(FILL_MARGIN);
    end else if (cmd.arm) begin
      settings_q <= cfg;
      need_q     <= FILL_W'(cfg.idelay) + FILL_W'(FILL_MARGIN);
    end
  end

  assign settings = settings_q;

  // The align command is taken by kcf_dpd_align
  logic unused_align;

  assign unused_align = cmd.align;

  // ---------------------------------------------------------------------------
  // Trigger events
  // ---------------------------------------------------------------------------

  state_e state_q;
  logic pending_q;
  logic [FILL_W-1:0] fill_q;
  logic filled;
  logic [LANES-1:0] level_hit;
  logic [START_LANE_W-1:0] level_lane;
  logic pulse;
  logic stream_event;
  logic start;
  logic [START_LANE_W-1:0] start_lane;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      level_hit[lane] = tap_amp[lane] > settings_q.level;
    end

    level_lane = '0;
    for (int lane = LANES - 1; lane >= 0; lane--) begin
      if (level_hit[lane]) begin
        level_lane = START_LANE_W'(lane);
      end
    end
  end

  always_comb begin
    pulse = 1'b0;
    stream_event = 1'b0;
    start_lane = '0;
    unique case (settings_q.trigger)
      TRIG_SOFTWARE: pulse = cmd.trigger;
      TRIG_EXTERNAL: pulse = ext_trigger;
      TRIG_MARKER: stream_event = tap_user;
      TRIG_LEVEL: begin
        stream_event = |level_hit;
        start_lane   = level_lane;
      end
      default: ;
    endcase
  end

  assign filled = fill_q >= need_q;
  assign start = state_q == ARMED && !cmd.arm && !cmd.disarm && tap_move && filled
      && (pulse || pending_q || stream_event);

  // ---------------------------------------------------------------------------
  // Capture state
  // ---------------------------------------------------------------------------

  logic valid_q;
  logic aborted_q;
  logic done_q;
  logic aborting_q;
  logic [START_LANE_W-1:0] lane_q;
  logic [WAIT_W-1:0] wait_q;
  logic [ADDR_W-1:0] addr_q;
  logic both_move;
  logic last_write;

  assign both_move  = tap_move && obs_move;
  assign write_en   = state_q == CAPTURE && wait_q == '0;
  assign last_write = write_en && addr_q == ADDR_W'(BEATS - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q    <= IDLE;
      valid_q    <= 1'b0;
      aborted_q  <= 1'b0;
      pending_q  <= 1'b0;
      done_q     <= 1'b0;
      aborting_q <= 1'b0;
      fill_q     <= '0;
      lane_q     <= '0;
      wait_q     <= '0;
      addr_q     <= '0;
    end else begin
      done_q     <= 1'b0;
      aborting_q <= 1'b0;

      if (cmd.arm) begin
        state_q   <= ARMED;
        valid_q   <= 1'b0;
        aborted_q <= 1'b0;
        pending_q <= 1'b0;
        fill_q    <= '0;
      end else if (cmd.disarm && state_q != IDLE) begin
        state_q   <= IDLE;
        pending_q <= 1'b0;
      end else begin
        if (clear_valid) begin
          valid_q <= 1'b0;
        end

        unique case (state_q)
          ARMED: begin
            if (tap_move && !filled) begin
              fill_q <= fill_q + FILL_W'(LANES);
            end

            if (start) begin
              pending_q <= 1'b0;
              lane_q    <= start_lane;
              wait_q    <= WAIT_W'(PIPE_DELAY - 1) + WAIT_W'(start_lane);
              addr_q    <= '0;
              if (obs_move) begin
                state_q <= CAPTURE;
              end else begin
                state_q    <= IDLE;
                aborted_q  <= 1'b1;
                aborting_q <= 1'b1;
              end
            end else if (pulse) begin
              pending_q <= 1'b1;
            end
          end

          CAPTURE: begin
            if (wait_q != '0) begin
              wait_q <= wait_q - 1'b1;
            end else begin
              addr_q <= addr_q + 1'b1;
            end

            if (!both_move) begin
              state_q    <= IDLE;
              aborted_q  <= 1'b1;
              aborting_q <= 1'b1;
            end else if (last_write) begin
              state_q <= IDLE;
              valid_q <= 1'b1;
              done_q  <= 1'b1;
            end
          end

          default: ;
        endcase
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  assign capturing   = state_q == CAPTURE;
  assign write_addr  = addr_q;
  assign write_shift = lane_q != '0;

  always_comb begin
    status           = '0;
    status.armed     = state_q == ARMED;
    status.capturing = state_q == CAPTURE;
    status.valid     = valid_q;
    status.aborted   = aborted_q;
    status.done      = done_q;
    status.aborting  = aborting_q;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // reset also disables the assertions
  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n) state_q inside {IDLE, ARMED, CAPTURE});

  a_valid_only_idle :
  assert property (@(posedge clk) disable iff (!rst_n) valid_q |-> state_q == IDLE);

  a_pending_only_armed :
  assert property (@(posedge clk) disable iff (!rst_n) pending_q |-> state_q == ARMED);

  a_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) !(done_q && aborting_q));

  a_done_sets_valid :
  assert property (@(posedge clk) disable iff (!rst_n) done_q |-> valid_q && state_q == IDLE);

  a_aborting_sets_flag :
  assert property (@(posedge clk) disable iff (!rst_n) aborting_q |-> aborted_q && !valid_q);

  a_start_needs_fill :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> fill_q >= FILL_W'(settings_q.idelay) + FILL_W'(FILL_MARGIN));

  a_fill_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) fill_q < need_q + FILL_W'(LANES));

  a_write_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) write_en && $past(
      write_en
  ) && $past(
      state_q
  ) == CAPTURE |-> addr_q == $past(
      addr_q
  ) + 1'b1);

  a_start_lane_in_build :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(lane_q) < LANES);

  a_aborted_only_idle :
  assert property (@(posedge clk) disable iff (!rst_n) aborted_q |-> state_q == IDLE);

  // Disarm
  a_disarm_to_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd.disarm && !cmd.arm |=> state_q == IDLE && !pending_q);

  a_disarm_no_start :
  assert property (@(posedge clk) disable iff (!rst_n) cmd.disarm |-> !start);

  a_disarm_silent :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd.disarm && !cmd.arm && state_q != IDLE
      |=> !done_q && !aborting_q && !valid_q && !aborted_q);

  a_disarm_idle_no_effect :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd.disarm && !cmd.arm && state_q == IDLE && !clear_valid |=> $stable(
      {valid_q, aborted_q}
  ));

  a_settings_only_at_arm :
  assert property (@(posedge clk) disable iff (!rst_n) !cmd.arm |=> $stable(settings_q));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
