// =============================================================================
// kcf_cover.sv
// Cover points of the test plan, bound into the RTL
// =============================================================================

// -----------------------------------------------------------------------------
// Coverage dump
// -----------------------------------------------------------------------------

// The testbenches do not write the coverage database themselves, so every
// possible top carries this hook and its final block writes it.
module kcf_cover_dump;
  import "DPI-C" function void kcf_cover_dump(
    input string scope,
    input string build
  );

`ifdef KCF_BUILD_SMALL
  localparam string BUILD = "small";
`else
  localparam string BUILD = "large";
`endif

  final kcf_cover_dump($sformatf("%m"), BUILD);
endmodule

// -----------------------------------------------------------------------------
// Peak detection
// -----------------------------------------------------------------------------

module kcf_cover_detect #(
    parameter kcf_pkg::kcf_cfg_t CFG         = kcf_pkg::KCF_CFG,
    parameter int unsigned       LOCAL_DEPTH = 1
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        en,
    input logic                        live,
    input logic [     2*CFG.lanes-1:0] qualified,
    input logic [     2*CFG.lanes-1:0] above_2_q,
    input logic [kcf_pkg::GUARD_W-1:0] guard
);

  localparam int unsigned POSITIONS = 2 * CFG.lanes;
  localparam int unsigned BEATS_W = 8;
  localparam int unsigned BEATS_MAX = 2 ** BEATS_W - 1;

  // Threshold verdict, carried alongside the local maximum line
  logic [LOCAL_DEPTH:0][POSITIONS-1:0] below_line_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      below_line_q <= '0;
    end else if (en) begin
      below_line_q[0] <= ~above_2_q;
      for (int j = 1; j <= int'(LOCAL_DEPTH); j++) begin
        below_line_q[j] <= below_line_q[j-1];
      end
    end
  end

  // Distance to the last reported peak
  logic               last_valid_q;
  logic [        1:0] last_pos_q;
  logic [BEATS_W-1:0] beats_q;
  logic               lane_pair;
  logic               beat_pair;
  logic               last_valid;
  logic [        1:0] last_pos;
  logic [BEATS_W-1:0] beats;
  int                 distance;

  always_comb begin
    lane_pair  = 1'b0;
    beat_pair  = 1'b0;
    last_valid = last_valid_q;
    last_pos   = last_pos_q;
    beats      = beats_q;
    distance   = 0;

    for (int q = 0; q < int'(POSITIONS); q++) begin
      if (live && qualified[q]) begin
        distance = int'(beats) * int'(POSITIONS) + q - int'(last_pos);
        if (last_valid && distance <= int'(guard)) begin
          if (beats != '0) beat_pair = 1'b1;
          if (last_pos[1] != 1'(q / 2)) lane_pair = 1'b1;
        end
        last_valid = 1'b1;
        last_pos   = 2'(q);
        beats      = '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid_q <= 1'b0;
      last_pos_q   <= '0;
      beats_q      <= '0;
    end else if (en) begin
      last_valid_q <= last_valid;
      last_pos_q   <= last_pos;
      beats_q      <= (beats == BEATS_W'(BEATS_MAX)) ? beats : beats + 1'b1;
    end
  end

  // Cover points
  c_peak_position_0 :
  cover property (@(posedge clk) disable iff (!rst_n) en && live && qualified[0]);

  c_peak_position_1 :
  cover property (@(posedge clk) disable iff (!rst_n) en && live && qualified[1]);

  if (POSITIONS > 2) begin : g_second_lane
    c_peak_position_2 :
    cover property (@(posedge clk) disable iff (!rst_n) en && live && qualified[2]);

    c_peak_position_3 :
    cover property (@(posedge clk) disable iff (!rst_n) en && live && qualified[3]);

    c_guard_pair_lane_edge :
    cover property (@(posedge clk) disable iff (!rst_n) en && lane_pair);
  end

  c_peak_parabola_only :
  cover property (@(posedge clk) disable iff (!rst_n)
    en && live && (qualified & below_line_q[LOCAL_DEPTH]) != '0);

  c_guard_pair_beat_edge :
  cover property (@(posedge clk) disable iff (!rst_n) en && beat_pair);
endmodule

// -----------------------------------------------------------------------------
// Allocation
// -----------------------------------------------------------------------------

module kcf_cover_alloc #(
    parameter kcf_pkg::kcf_cfg_t CFG    = kcf_pkg::KCF_CFG,
    parameter int unsigned       BUSY_W = 1
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  en,
    input logic [               1:0]             merged_count,
    input logic                                  dropped,
    input logic [CFG.generators-1:0]             grant,
    input logic [CFG.generators-1:0][BUSY_W-1:0] busy_count,
    input logic                                  secondary_start,
    input logic                                  secondary_merged
);

  localparam int unsigned GENS = CFG.generators;

  // A count of one now means the generator is free from the next enable on
  logic [GENS-1:0] first_free_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_free_q <= '0;
    end else if (en) begin
      for (int g = 0; g < int'(GENS); g++) begin
        first_free_q[g] <= busy_count[g] == BUSY_W'(1);
      end
    end
  end

  c_merged_peak :
  cover property (@(posedge clk) disable iff (!rst_n) en && merged_count != '0);

  c_dropped_peak :
  cover property (@(posedge clk) disable iff (!rst_n) en && dropped);

  c_reuse_first_free :
  cover property (@(posedge clk) disable iff (!rst_n) en && (grant & first_free_q) != '0);

  c_secondary_start :
  cover property (@(posedge clk) disable iff (!rst_n) en && secondary_start);

  // A beat whose merged peaks moved no m_last merged secondary peaks only
  c_secondary_merged :
  cover property (@(posedge clk) disable iff (!rst_n) en && secondary_merged);
endmodule

// -----------------------------------------------------------------------------
// Generator starts
// -----------------------------------------------------------------------------

module kcf_cover_cpg #(
    parameter kcf_pkg::kcf_cfg_t CFG = kcf_pkg::KCF_CFG
) (
    input logic                clk,
    input logic                rst_n,
    input logic                en,
    input kcf_pkg::kcf_start_t start
);

  c_start_lane_0_phase_0 :
  cover property (@(posedge clk) disable iff (!rst_n) en && start.valid && start.pos == 2'd0);

  c_start_lane_0_phase_1 :
  cover property (@(posedge clk) disable iff (!rst_n) en && start.valid && start.pos == 2'd1);

  if (CFG.lanes > 1) begin : g_second_lane
    c_start_lane_1_phase_0 :
    cover property (@(posedge clk) disable iff (!rst_n) en && start.valid && start.pos == 2'd2);

    c_start_lane_1_phase_1 :
    cover property (@(posedge clk) disable iff (!rst_n) en && start.valid && start.pos == 2'd3);
  end
endmodule

// -----------------------------------------------------------------------------
// Cancellation
// -----------------------------------------------------------------------------

module kcf_cover_cancel #(
    parameter kcf_pkg::kcf_cfg_t CFG    = kcf_pkg::KCF_CFG,
    parameter int unsigned       DIFF_W = 26
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                                         en,
    input logic signed [CFG.lanes-1:0][1:0][DIFF_W-1:0] s2_diff_q
);

  localparam logic signed [DIFF_W-1:0] SAMPLE_MAX = DIFF_W'(2 ** (kcf_pkg::SAMPLE_W - 1) - 1);
  localparam logic signed [DIFF_W-1:0] SAMPLE_MIN = -DIFF_W'(2 ** (kcf_pkg::SAMPLE_W - 1));

  logic signed [DIFF_W-1:0] diff;
  logic                     saturated;

  always_comb begin
    diff      = '0;
    saturated = 1'b0;
    for (int lane = 0; lane < int'(CFG.lanes); lane++) begin
      for (int part = 0; part < 2; part++) begin
        diff = s2_diff_q[lane][part];
        if (diff > SAMPLE_MAX || diff < SAMPLE_MIN) begin
          saturated = 1'b1;
        end
      end
    end
  end

  c_saturation :
  cover property (@(posedge clk) disable iff (!rst_n) en && saturated);
endmodule

// -----------------------------------------------------------------------------
// Window starts
// -----------------------------------------------------------------------------

module kcf_cover_window (
    input logic clk,
    input logic rst_n,
    input logic window_start,
    input logic window_take,
    input logic building,
    input logic commit_apply,
    input logic evt_short_window,
    input logic bank_valid,
    input logic pulse_ready
);

  // Set by a commit that takes the new bank, until the end of that window
  logic swapped_q;
  logic ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= pulse_ready;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      swapped_q <= 1'b0;
    end else if (window_start) begin
      swapped_q <= commit_apply && window_take;
    end
  end

  c_start_with_pulse :
  cover property (@(posedge clk) disable iff (!rst_n) window_take);

  c_start_while_building :
  cover property (@(posedge clk) disable iff (!rst_n) window_start && building);

  c_start_at_ready :
  cover property (@(posedge clk) disable iff (!rst_n) window_take && pulse_ready && !ready_q);

  c_commit_empty_table :
  cover property (@(posedge clk) disable iff (!rst_n) commit_apply && !window_take);

  c_short_window_marker :
  cover property (@(posedge clk) disable iff (!rst_n) evt_short_window);

  c_marker_measured_window :
  cover property (@(posedge clk) disable iff (!rst_n) evt_short_window && bank_valid);

  // The window that a swap started ends, and its record is the new bank's
  c_swap_window_end :
  cover property (@(posedge clk) disable iff (!rst_n) window_start && swapped_q);
endmodule

// -----------------------------------------------------------------------------
// Injected energy
// -----------------------------------------------------------------------------

module kcf_cover_tap #(
    parameter kcf_pkg::kcf_cfg_t CFG = kcf_pkg::KCF_CFG
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      pushed_q,
    input logic [CFG.lanes-1:0][kcf_pkg::LANE_W-1:0] out_q,
    input logic [CFG.lanes-1:0][kcf_pkg::LANE_W-1:0] delayed_iq
);

  localparam logic [kcf_pkg::SAMPLE_W-1:0] RAIL_HIGH = 16'h7FFF;
  localparam logic [kcf_pkg::SAMPLE_W-1:0] RAIL_LOW = 16'h8000;

  // An output component on a rail that differs from its input was saturated
  logic railed;

  always_comb begin
    railed = 1'b0;
    for (int lane = 0; lane < int'(CFG.lanes); lane++) begin
      for (int part = 0; part < 2; part++) begin
        if ((out_q[lane][part*kcf_pkg::SAMPLE_W+:kcf_pkg::SAMPLE_W] == RAIL_HIGH ||
             out_q[lane][part*kcf_pkg::SAMPLE_W+:kcf_pkg::SAMPLE_W] == RAIL_LOW) &&
            out_q[lane] != delayed_iq[lane]) begin
          railed = 1'b1;
        end
      end
    end
  end

  c_saturation_injected :
  cover property (@(posedge clk) disable iff (!rst_n) pushed_q && railed);
endmodule

// -----------------------------------------------------------------------------
// Pulse synthesis
// -----------------------------------------------------------------------------

module kcf_cover_synth (
    input logic clk,
    input logic rst_n,
    input logic waiting,
    input logic pass_start
);

  // A pass that found its bank held and started once the bank was free
  logic waited_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waited_q <= 1'b0;
    end else begin
      waited_q <= waiting;
    end
  end

  c_pass_waited_bank :
  cover property (@(posedge clk) disable iff (!rst_n) pass_start && waited_q);
endmodule

// -----------------------------------------------------------------------------
// Registers
// -----------------------------------------------------------------------------

module kcf_cover_regs (
    input logic clk,
    input logic rst_n,
    input logic access_cycle,
    input logic error_q,
    input logic commit_blocked,
    input logic proto_q,
    input logic write_q,
    input logic beyond_q,
    input logic proto_slot_busy
);

  c_shadow_write_pending :
  cover property (@(posedge clk) disable iff (!rst_n) access_cycle && !error_q && commit_blocked);

  c_proto_write_in_use :
  cover property (@(posedge clk) disable iff (!rst_n)
    access_cycle && !error_q && proto_q && write_q && !beyond_q && proto_slot_busy);
endmodule

// -----------------------------------------------------------------------------
// Top level
// -----------------------------------------------------------------------------

module kcf_cover_top #(
    parameter kcf_pkg::kcf_cfg_t CFG = kcf_pkg::KCF_CFG
) (
    input logic clk,
    input logic rst_n,
    input logic rst_n_sync,
    input logic m_axis_tvalid,
    input logic m_axis_tready,
    input logic [CFG.generators-1:0] busy_0,
    input logic [CFG.generators-1:0] busy_1,
    input logic [CFG.generators-1:0] busy_2,
    input logic building
);

  localparam int unsigned STALL_W = 10;

  logic running;

  assign running = (busy_0 | busy_1 | busy_2) != '0;

  // Output stall with pulses in flight, saturating
  logic [STALL_W-1:0] stall_q;

  always_ff @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      stall_q <= '0;
    end else if (m_axis_tvalid && !m_axis_tready && running) begin
      stall_q <= (&stall_q) ? stall_q : stall_q + 1'b1;
    end else begin
      stall_q <= '0;
    end
  end

  c_long_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n_sync) stall_q > STALL_W'(CFG.pulse_beats));

  // The falling reset edge sees the state just before the reset. The edge at
  // time zero is skipped, because the state is still the random initial one.
  c_reset_in_operation :
  cover property (@(negedge rst_n) $time > 0 && rst_n_sync && running && building);
endmodule

// -----------------------------------------------------------------------------
// Band sums
// -----------------------------------------------------------------------------

module kcf_cover_band (
    input logic                    clk,
    input logic                    rst_n,
    input kcf_pkg::kcf_band_diff_t band_diff,
    input kcf_pkg::kcf_band_sums_t sums
);

  localparam int unsigned STALL_W = 8;

  // A window's sums are pending from the start that ends it until its done
  logic started_q;
  logic pending_q;
  logic [STALL_W-1:0] stall_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
      pending_q <= 1'b0;
      stall_q   <= '0;
    end else begin
      if (band_diff.push && band_diff.start) begin
        started_q <= 1'b1;
        pending_q <= started_q;
      end else if (sums.done) begin
        pending_q <= 1'b0;
      end
      if (pending_q && !band_diff.push) begin
        stall_q <= (&stall_q) ? stall_q : stall_q + 1'b1;
      end else begin
        stall_q <= '0;
      end
    end
  end

  c_band_total_zero :
  cover property (@(posedge clk) disable iff (!rst_n) sums.done && sums.total == '0);

  c_band_empty :
  cover property (@(posedge clk) disable iff (!rst_n) sums.done && sums.empty != '0);

  c_band_drain_stall :
  cover property (@(posedge clk) disable iff (!rst_n) &stall_q);

  // As for c_reset_in_operation, the falling edge sees the state before it
  c_band_reset_pending :
  cover property (@(negedge rst_n) $time > 0 && pending_q);
endmodule

// -----------------------------------------------------------------------------
// Binds
// -----------------------------------------------------------------------------

bind kcf_top kcf_cover_dump u_cover_dump ();
bind kcf_detect kcf_cover_dump u_cover_dump ();
bind kcf_excess kcf_cover_dump u_cover_dump ();
bind kcf_ctrl kcf_cover_dump u_cover_dump ();
bind kcf_fair_math kcf_cover_dump u_cover_dump ();
bind kcf_fair kcf_cover_dump u_cover_dump ();
bind kcf_fair_band kcf_cover_dump u_cover_dump ();
bind kcf_band_fft kcf_cover_dump u_cover_dump ();

bind kcf_detect kcf_cover_detect #(
    .CFG        (CFG),
    .LOCAL_DEPTH(LOCAL_DEPTH)
) u_cover_detect (
    .clk      (clk),
    .rst_n    (rst_n),
    .en       (en),
    .live     (live),
    .qualified(qualified),
    .above_2_q(above_2_q),
    .guard    (guard_q[out_win])
);

bind kcf_alloc kcf_cover_alloc #(
    .CFG   (CFG),
    .BUSY_W(BUSY_W)
) u_cover_alloc (
    .clk             (clk),
    .rst_n           (rst_n),
    .en              (en),
    .merged_count    (merged_count),
    .dropped         (dropped),
    .grant           (grant),
    .busy_count      (busy_count),
    .secondary_start (s2_accept && !s2_primary),
    .secondary_merged(!FIRST && merged_count != '0 && !last_moved)
);

bind kcf_cpg kcf_cover_cpg #(
    .CFG(CFG)
) u_cover_cpg (
    .clk  (clk),
    .rst_n(rst_n),
    .en   (en),
    .start(start)
);

bind kcf_cancel kcf_cover_cancel #(
    .CFG   (CFG),
    .DIFF_W(DIFF_W)
) u_cover_cancel (
    .clk      (clk),
    .rst_n    (rst_n),
    .en       (en),
    .s2_diff_q(s2_diff_q)
);

bind kcf_window kcf_cover_window u_cover_window (
    .clk             (clk),
    .rst_n           (rst_n),
    .window_start    (window_start),
    .window_take     (window_take),
    .building        (building),
    .commit_apply    (commit_apply),
    .evt_short_window(evt_short_window),
    .bank_valid      (bank_valid),
    .pulse_ready     (pulse_ready)
);

bind kcf_synth kcf_cover_synth u_cover_synth (
    .clk       (clk),
    .rst_n     (rst_n),
    .waiting   (state_q == BUILD_BANK && !bank_free),
    .pass_start(pass_start)
);

bind kcf_fair_tap kcf_cover_tap #(
    .CFG(CFG)
) u_cover_tap (
    .clk       (clk),
    .rst_n     (rst_n),
    .pushed_q  (pushed_q),
    .out_q     (out_q),
    .delayed_iq(delayed_iq)
);

bind kcf_fair_band kcf_cover_band u_cover_band (
    .clk      (clk),
    .rst_n    (rst_n),
    .band_diff(band_diff),
    .sums     (sums)
);

bind kcf_regs kcf_cover_regs u_cover_regs (
    .clk            (clk),
    .rst_n          (rst_n),
    .access_cycle   (access_cycle),
    .error_q        (error_q),
    .commit_blocked (commit_blocked),
    .proto_q        (proto_q),
    .write_q        (write_q),
    .beyond_q       (beyond_q),
    .proto_slot_busy(proto_slot_busy)
);

// The small build has two iterations, so the third generator bank is idle
bind kcf_top kcf_cover_top #(
    .CFG(CFG)
) u_cover_top (
    .clk          (clk),
    .rst_n        (rst_n),
    .rst_n_sync   (rst_n_sync),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .busy_0       (g_iter[0].u_iteration.gen_busy),
    .busy_1       (g_iter[1].u_iteration.gen_busy),
`ifdef KCF_BUILD_SMALL
    .busy_2       ('0),
`else
    .busy_2       (g_iter[2].u_iteration.gen_busy),
`endif
    .building     (building)
);
