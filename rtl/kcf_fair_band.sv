// =============================================================================
// kcf_fair_band.sv
// Band sums of the injected difference per window
// =============================================================================

module kcf_fair_band #(
    parameter kcf_pkg::kcf_cfg_t CFG         = kcf_pkg::KCF_CFG,
    parameter type               band_diff_t = kcf_pkg::kcf_band_diff_t,
    parameter type               bands_t     = kcf_pkg::kcf_bands_t,
    parameter type               band_sums_t = kcf_pkg::kcf_band_sums_t
) (
    input  logic       clk,
    input  logic       rst_n,
    input  band_diff_t band_diff,
    input  bands_t     bands,
    output band_sums_t sums
);

  import kcf_pkg::*;
  import kcf_band_fft_pkg::*;

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------

  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned CARRIERS = CFG.carriers;
  localparam int unsigned BLOCK = 256;
  localparam int unsigned POINTS = BLOCK * LANES;

  // Window sums are known C_B cycles after the push of beat 256h + 255 + K_B.
  // band_diff shows a beat TAP_LAG cycles after its push.
  localparam int unsigned K_B = 304;
  localparam int unsigned C_B = 32;
  localparam int unsigned TAP_LAG = 2;
  localparam int unsigned FIRE_POSITION = (BLOCK - 1 + K_B) % BLOCK;
  localparam int unsigned FIRE_RANGE = (BLOCK - 1 + K_B) / BLOCK;
  localparam int unsigned WAIT = C_B - TAP_LAG - 2;
  localparam int unsigned WAIT_W = $clog2(WAIT + 1);

  // Bin centres are multiples of 2^SPACING_SHIFT in units of Fs / 2^16
  localparam int unsigned SPACING_SHIFT = (LANES == 2) ? 7 : 8;
  localparam int unsigned LIMIT_W = 12;
  localparam int unsigned INDEX_W = 10;
  localparam int unsigned JOIN_W = POINT_W + 1;
  localparam int unsigned COUNT_W = $clog2(BLOCK + 1);
  localparam int unsigned SLOTS = 3;
  localparam int unsigned SLOT_W = 2;
  localparam logic signed [LIMIT_W-1:0] INDEX_LOWEST = -LIMIT_W'(POINTS / 2);
  localparam logic signed [LIMIT_W-1:0] INDEX_BEYOND = LIMIT_W'(POINTS / 2);

  if (FIRE_RANGE != 2) begin : g_fire_check
    $error("kcf_fair_band: the block records expect K_B between 257 and 512");
  end
  if (FFT_LATENCY >= K_B) begin : g_latency_check
    $error("kcf_fair_band: the FFT leaves no time for the sums before K_B");
  end
  if (FFT_LATENCY + BLOCK >= SLOTS * BLOCK) begin : g_slot_check
    $error("kcf_fair_band: a block's bands are overwritten before its last bin");
  end

  // Band of a carrier as the range of signed bin indices inside it
  typedef struct packed {
    logic                      enable;
    logic signed [LIMIT_W-1:0] low;
    logic signed [LIMIT_W-1:0] high;
  } limit_t;

  typedef limit_t [CARRIERS-1:0] limits_t;

  // Block tag carried through the FFT
  typedef struct packed {
    logic              capture;
    logic              keep;
    logic [SLOT_W-1:0] slot;
  } tag_t;

  // Windows that end in one block range
  typedef struct packed {
    logic [COUNT_W-1:0]  dones;
    logic                sums;
    logic                parity;
    logic [CARRIERS-1:0] empty;
  } record_t;

  // ---------------------------------------------------------------------------
  // Band limits
  // ---------------------------------------------------------------------------

  // ceil(x / 2^s) is (x + 2^s - 1) >> s. A centre j 2^s lies in [low, high)
  // exactly when ceil(low / 2^s) <= j < ceil(high / 2^s).
  function automatic logic signed [LIMIT_W-1:0] bin_ceiling(logic signed [BAND_W-1:0] edge_value);
    logic signed [BAND_W:0] biased;
    biased = (BAND_W + 1)'(edge_value) + (BAND_W + 1)'((1 << SPACING_SHIFT) - 1);
    return LIMIT_W'(biased >>> SPACING_SHIFT);
  endfunction

  function automatic limit_t limit_of(kcf_band_t band);
    return '{enable: band.enable, low: bin_ceiling(band.low), high: bin_ceiling(band.high)};
  endfunction

  // No index from -P/2 to P/2 - 1 lies in the range
  function automatic logic is_empty(limit_t limit);
    logic signed [LIMIT_W-1:0] lowest;
    logic signed [LIMIT_W-1:0] beyond;
    lowest = (limit.low < INDEX_LOWEST) ? INDEX_LOWEST : limit.low;
    beyond = (limit.high > INDEX_BEYOND) ? INDEX_BEYOND : limit.high;
    return limit.enable && lowest >= beyond;
  endfunction

  // ---------------------------------------------------------------------------
  // Beat position
  // ---------------------------------------------------------------------------

  logic       push;
  logic       block_start;
  logic [7:0] position_q;
  logic       fresh_q;

  assign push        = band_diff.push;
  assign block_start = push && position_q == '0;

  // fresh_q marks block 0, whose held values read as zero
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      position_q <= '0;
      fresh_q    <= 1'b1;
    end else if (push) begin
      position_q <= position_q + 1'b1;
      if (position_q == '1) begin
        fresh_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Windows
  // ---------------------------------------------------------------------------

  logic    window_start;
  logic    in_window_q;
  logic    parity_q;
  limits_t window_limit_q;

  assign window_start = push && band_diff.start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_window_q    <= 1'b0;
      parity_q       <= 1'b0;
      window_limit_q <= '0;
    end else if (window_start) begin
      in_window_q <= 1'b1;
      parity_q    <= band_diff.win;
      for (int k = 0; k < CARRIERS; k++) begin
        window_limit_q[k] <= limit_of(bands[k]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Block records
  // ---------------------------------------------------------------------------

  // A block range counts the starts from the beat after its block start up to
  // the next block start, which are the windows that end in it. When block h
  // belongs to a window, that window is the first to end and has the sums. The
  // first start after reset ends nothing.
  logic    [ COUNT_W-1:0] count_q;
  logic                   keep_q;
  logic                   range_parity_q;
  logic    [CARRIERS-1:0] range_empty_q;
  record_t                record_q       [FIRE_RANGE];
  tag_t                   tag_q;
  logic    [  SLOT_W-1:0] slot_q;

  logic    [ COUNT_W-1:0] count_next;
  logic                   first_start;
  record_t                finished;

  assign count_next  = count_q + COUNT_W'(band_diff.start);
  assign first_start = !keep_q && count_q == '0 && band_diff.start;

  always_comb begin
    finished.dones  = keep_q ? count_next : ((count_next == '0) ? '0 : count_next - 1'b1);
    finished.sums   = keep_q && count_next != '0;
    finished.parity = first_start ? band_diff.win : range_parity_q;
    finished.empty  = range_empty_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q        <= '0;
      keep_q         <= 1'b0;
      range_parity_q <= 1'b0;
      for (int r = 0; r < FIRE_RANGE; r++) begin
        record_q[r] <= '0;
      end
      tag_q  <= '0;
      slot_q <= '0;
    end else if (block_start) begin
      record_q[0] <= finished;
      for (int r = 1; r < FIRE_RANGE; r++) begin
        record_q[r] <= record_q[r-1];
      end
      tag_q <= '{capture: finished.sums, keep: in_window_q || band_diff.start, slot: slot_q};
      slot_q <= (slot_q == SLOT_W'(SLOTS - 1)) ? '0 : slot_q + 1'b1;
      count_q <= '0;
      keep_q <= in_window_q || band_diff.start;
      range_parity_q <= band_diff.start ? band_diff.win : parity_q;
    end else if (push) begin
      count_q <= count_next;
      if (first_start) begin
        range_parity_q <= band_diff.win;
      end
    end
  end

  // Bands of each block in flight, written in the cycle after its start from
  // the window's latched bands
  logic                 block_start_1_q;
  logic    [SLOT_W-1:0] slot_1_q;
  limits_t [ SLOTS-1:0] slot_limit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_start_1_q <= 1'b0;
      slot_1_q        <= '0;
      slot_limit_q    <= '0;
      range_empty_q   <= '0;
    end else begin
      block_start_1_q <= block_start;
      slot_1_q        <= slot_q;
      if (block_start_1_q) begin
        slot_limit_q[slot_1_q] <= window_limit_q;
        for (int k = 0; k < CARRIERS; k++) begin
          range_empty_q[k] <= is_empty(window_limit_q[k]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Fold
  // ---------------------------------------------------------------------------

  localparam int unsigned FOLD_LAT = 3;

  logic            [FOLD_LAT-1:0] first_line_q;
  logic            [   LANES-1:0] fold_valid;
  kcf_band_point_t [   LANES-1:0] fold_point;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_line_q <= '0;
    end else begin
      first_line_q <= {first_line_q[FOLD_LAT-2:0], block_start};
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_fold
    kcf_band_fold #(
        .CFG (CFG),
        .LANE(lane)
    ) u_fold (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (push),
        .position (position_q),
        .fresh    (fresh_q),
        .diff     (band_diff.d[lane]),
        .out_valid(fold_valid[lane]),
        .out_re   (fold_point[lane].re),
        .out_im   (fold_point[lane].im)
    );
  end

  // ---------------------------------------------------------------------------
  // Spectra
  // ---------------------------------------------------------------------------

  logic            [LANES-1:0]            fft_valid;
  kcf_band_point_t [LANES-1:0]            fft_point;
  logic            [LANES-1:0][BIN_W-1:0] fft_bin;
  logic            [LANES-1:0]            fft_first;
  tag_t            [LANES-1:0]            fft_tag;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_fft
    kcf_band_fft #(
        .TAG_W($bits(tag_t))
    ) u_fft (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (fold_valid[lane]),
        .in_re    (fold_point[lane].re),
        .in_im    (fold_point[lane].im),
        .in_first (first_line_q[FOLD_LAT-1]),
        .in_tag   (tag_q),
        .out_valid(fft_valid[lane]),
        .out_re   (fft_point[lane].re),
        .out_im   (fft_point[lane].im),
        .out_bin  (fft_bin[lane]),
        .out_first(fft_first[lane]),
        .out_tag  (fft_tag[lane])
    );
  end

  // A bin leaves on the push that moves the FFT
  logic bin_take;

  assign bin_take = fold_valid[0] && fft_valid[0];

  // ---------------------------------------------------------------------------
  // Join and bin indices
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic first;
    tag_t tag;
  } meta_t;

  logic                                 bins_valid;
  meta_t                                bins_meta;
  logic signed [LANES-1:0][ JOIN_W-1:0] bins_re;
  logic signed [LANES-1:0][ JOIN_W-1:0] bins_im;
  logic signed [LANES-1:0][INDEX_W-1:0] bins_index;

  if (LANES == 2) begin : g_join
    logic [BIN_W-1:0] join_bin;

    kcf_band_join #(
        .META_W($bits(meta_t))
    ) u_join (
        .clk           (clk),
        .rst_n         (rst_n),
        .in_valid      (bin_take),
        .in_bin        (fft_bin[0]),
        .in_meta       ({fft_first[0], fft_tag[0]}),
        .in_first_lane (fft_point[0]),
        .in_second_lane(fft_point[1]),
        .out_valid     (bins_valid),
        .out_bin       (join_bin),
        .out_meta      (bins_meta),
        .out_low_re    (bins_re[0]),
        .out_low_im    (bins_im[0]),
        .out_high_re   (bins_re[1]),
        .out_high_im   (bins_im[1])
    );

    // Bin k + 256 of 512 has the signed index k - 256
    assign bins_index[0] = INDEX_W'({1'b0, join_bin});
    assign bins_index[1] = INDEX_W'($signed({1'b1, join_bin}));
  end else begin : g_single
    logic [BIN_W-1:0] single_bin_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bins_valid <= 1'b0;
      end else begin
        bins_valid <= bin_take;
      end
    end

    always_ff @(posedge clk) begin
      single_bin_q <= fft_bin[0];
      bins_meta    <= '{first: fft_first[0], tag: fft_tag[0]};
      bins_re[0]   <= JOIN_W'($signed(fft_point[0].re));
      bins_im[0]   <= JOIN_W'($signed(fft_point[0].im));
    end

    assign bins_index[0] = INDEX_W'($signed(single_bin_q));
  end

  // ---------------------------------------------------------------------------
  // Powers and window sums
  // ---------------------------------------------------------------------------

  limits_t                                      bins_limit;
  logic        [  CARRIERS-1:0]                 limit_enable;
  logic signed [  CARRIERS-1:0][   LIMIT_W-1:0] limit_low;
  logic signed [  CARRIERS-1:0][   LIMIT_W-1:0] limit_high;
  logic        [BAND_SUM_W-1:0]                 drain_total;
  logic        [  CARRIERS-1:0][BAND_SUM_W-1:0] drain_band;

  assign bins_limit = slot_limit_q[bins_meta.tag.slot];

  always_comb begin
    for (int k = 0; k < CARRIERS; k++) begin
      limit_enable[k] = bins_limit[k].enable;
      limit_low[k]    = bins_limit[k].low;
      limit_high[k]   = bins_limit[k].high;
    end
  end

  kcf_band_sum #(
      .CFG    (CFG),
      .POINT_W(JOIN_W),
      .INDEX_W(INDEX_W),
      .LIMIT_W(LIMIT_W)
  ) u_sum (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (bins_valid),
      .in_first    (bins_meta.first),
      .in_capture  (bins_meta.tag.capture),
      .in_keep     (bins_meta.tag.keep),
      .in_re       (bins_re),
      .in_im       (bins_im),
      .in_index    (bins_index),
      .limit_enable(limit_enable),
      .limit_low   (limit_low),
      .limit_high  (limit_high),
      .total       (drain_total),
      .band        (drain_band)
  );

  // ---------------------------------------------------------------------------
  // Done pulses
  // ---------------------------------------------------------------------------

  // The record of range h fires on the push of beat 256h + 255 + K_B. Its
  // first done follows a fixed WAIT, and a range with several windows gives
  // one more done per cycle after it.
  logic                  fire;
  logic                  pend_q;
  logic    [ WAIT_W-1:0] pend_wait_q;
  record_t               pend_q_record;
  logic                  emit_first;
  logic    [COUNT_W-1:0] emit_left_q;
  logic                  emit_parity_q;

  assign fire = push && position_q == 8'(FIRE_POSITION) && record_q[FIRE_RANGE-1].dones != '0;
  assign emit_first = pend_q && pend_wait_q == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q        <= 1'b0;
      pend_wait_q   <= '0;
      pend_q_record <= '0;
      emit_left_q   <= '0;
      emit_parity_q <= 1'b0;
    end else begin
      if (fire) begin
        pend_q        <= 1'b1;
        pend_wait_q   <= WAIT_W'(WAIT);
        pend_q_record <= record_q[FIRE_RANGE-1];
      end else if (emit_first) begin
        pend_q <= 1'b0;
      end else if (pend_q) begin
        pend_wait_q <= pend_wait_q - 1'b1;
      end

      if (emit_first) begin
        emit_left_q   <= pend_q_record.dones - 1'b1;
        emit_parity_q <= !pend_q_record.parity;
      end else if (emit_left_q != '0) begin
        emit_left_q   <= emit_left_q - 1'b1;
        emit_parity_q <= !emit_parity_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Published sums
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sums <= '0;
    end else begin
      sums.done <= emit_first || emit_left_q != '0;
      if (emit_first) begin
        sums.win   <= pend_q_record.parity;
        sums.total <= pend_q_record.sums ? drain_total : '0;
        sums.band  <= pend_q_record.sums ? drain_band : '0;
        sums.empty <= pend_q_record.sums ? pend_q_record.empty : '0;
      end else if (emit_left_q != '0) begin
        sums.win   <= emit_parity_q;
        sums.total <= '0;
        sums.band  <= '0;
        sums.empty <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_start_on_push :
  assert property (@(posedge clk) disable iff (!rst_n) band_diff.start |-> band_diff.push);

  // The parities of the done pulses of one range assume that every start
  // toggles the window parity.
  a_parity_toggles :
  assert property (@(posedge clk) disable iff (!rst_n)
    window_start && in_window_q |-> band_diff.win != parity_q);

  a_fire_idle :
  assert property (@(posedge clk) disable iff (!rst_n) fire |-> !pend_q);

  a_emit_apart :
  assert property (@(posedge clk) disable iff (!rst_n) emit_first |-> emit_left_q == '0);

  if (LANES == 2) begin : g_lockstep
    a_lanes_lockstep :
    assert property (@(posedge clk) disable iff (!rst_n)
      fold_valid[1] == fold_valid[0] && fft_valid[1] == fft_valid[0]);

    a_bins_lockstep :
    assert property (@(posedge clk) disable iff (!rst_n)
      fft_valid[0] |-> fft_bin[1] == fft_bin[0] && fft_first[1] == fft_first[0] &&
        fft_tag[1] == fft_tag[0]);
  end
`endif

endmodule
