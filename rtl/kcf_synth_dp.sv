// =============================================================================
// kcf_synth_dp.sv
// Carrier term arithmetic and tap accumulation
// =============================================================================

module kcf_synth_dp #(
    parameter kcf_pkg::kcf_cfg_t CFG        = kcf_pkg::KCF_CFG,
    parameter type               pulse_wr_t = kcf_pkg::kcf_pulse_wr_t
) (
    input  logic                                                        clk,
    input  logic                                                        rst_n,
    input  logic                                                        flush,
    input  logic                                                        pass_init,
    input  logic                                                        pass_bank,
    input  logic                                                        seq_valid,
    input  logic      [$clog2(CFG.carriers)-1:0]                        seq_carrier,
    input  logic      [                     6:0]                        seq_word,
    input  logic      [                     1:0]                        seq_step,
    input  logic                                                        seq_first,
    input  logic                                                        seq_last,
    input  logic      [        CFG.carriers-1:0][kcf_pkg::OFFSET_W-1:0] offset,
    input  logic      [        CFG.carriers-1:0][kcf_pkg::WEIGHT_W-1:0] weight,
    input  logic      [                    31:0]                        proto_rdata,
    output pulse_wr_t                                                   pulse_wr,
    output logic      [     kcf_pkg::COEF_W-1:0]                        center_i,
    output logic      [     kcf_pkg::COEF_W-1:0]                        center_q,
    output logic                                                        busy
);

  import kcf_pkg::*;
  import kcf_nco_pkg::*;

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------

  localparam int unsigned CARRIERS = CFG.carriers;
  localparam int unsigned CAR_W = $clog2(CARRIERS);
  localparam int unsigned PHASE_W = OFFSET_W + 1;
  localparam int unsigned INDEX_W = 12;
  localparam int unsigned TRIG_W = 18;
  localparam int unsigned P_W = PROTO_W + 1;
  localparam int unsigned PRODUCT_W = WEIGHT_W + P_W;
  localparam int unsigned B_W = WEIGHT_W + 1;
  localparam int unsigned TERM_W = 35;
  localparam int unsigned ACC_W = TERM_W + $clog2(CARRIERS);
  localparam int unsigned ROUND_W = ACC_W - 18;
  localparam int unsigned PHASE_LOW_W = PHASE_W - INDEX_W;
  localparam int unsigned ACC_LOW_W = 19;  // split at the rounding point
  localparam int unsigned ACC_HIGH_W = ACC_W - ACC_LOW_W;
  localparam int unsigned SLOTS = 4;
  localparam int unsigned CLOSE_WORD = PROTO_WORDS - 1;

  // Every phase starts half an index step ahead, so truncation rounds the index
  localparam logic [PHASE_LOW_W-1:0] PHASE_START = PHASE_LOW_W'(1) << 20;
  localparam logic signed [P_W-1:0] P_CENTER = P_W'(32768);

  if (PHASE_LOW_W > 24 || ACC_LOW_W + 1 > 24 || ACC_HIGH_W > 24) begin : g_split_check
    $error("a split accumulator half is wider than 24 bits");
  end

  // The phase and tap accumulators are kept in two halves, each with its own
  // adder. The carry out of the low half waits in its own bit and enters the
  // high half at the next add, so no adder spans the full width. The value is
  // (high + carry) * 2^low_width + low.
  typedef struct packed {
    logic [INDEX_W-1:0]     high;
    logic                   carry;
    logic [PHASE_LOW_W-1:0] low;
  } phase_t;

  typedef struct packed {
    logic signed [ACC_HIGH_W-1:0] high;
    logic                         carry;
    logic [ACC_LOW_W-1:0]         low;
  } acc_t;

  typedef struct packed {
    logic                    valid;
    logic [CAR_W-1:0]        carrier;
    logic [1:0]              slot;
    logic                    fetch;
    logic                    high;
    logic                    center;
    logic                    neg;
    logic                    first;
    logic                    last;
    logic                    odd;
    logic [PULSE_ADDR_W-1:0] addr;
  } item_t;

  localparam int unsigned FOLD_W = 11;

  // Quarter-wave address of a table index, and whether the value is negative
  function automatic logic [FOLD_W:0] fold(logic [INDEX_W-1:0] index);
    logic [FOLD_W-1:0] address;
    if (index[10:0] <= 11'(NCO_QUARTER)) begin
      address = index[10:0];
    end else begin
      address = 11'(12'd2048 - {1'b0, index[10:0]});
    end
    return {index[11], address};
  endfunction

  function automatic logic signed [TRIG_W-1:0] lookup(logic [FOLD_W:0] folded, logic negate);
    logic signed [TRIG_W-1:0] magnitude;
    magnitude = TRIG_W'(NCO_SINE[folded[FOLD_W-1:0]]);
    return (folded[FOLD_W] ^ negate) ? -magnitude : magnitude;
  endfunction

  // ---------------------------------------------------------------------------
  // Item decode and tap address
  // ---------------------------------------------------------------------------

  logic              closing;
  logic        [8:0] magnitude_u;
  logic signed [9:0] offset_u;
  logic        [7:0] tap;
  item_t             item;

  always_comb begin
    closing     = (seq_word == 7'(CLOSE_WORD));
    magnitude_u = {1'b0, seq_word, 1'b0} + (seq_step[1] ? 9'd2 : 9'd1);

    if (closing) begin
      offset_u = seq_step[0] ? 10'sd0 : -10'sd255;
    end else if (seq_step[0]) begin
      offset_u = -signed'({1'b0, magnitude_u});
    end else begin
      offset_u = signed'({1'b0, magnitude_u});
    end

    tap          = 8'((offset_u >>> 1) + 10'sd127 + 10'(offset_u[0]));

    item.valid   = seq_valid;
    item.carrier = seq_carrier;
    item.slot    = seq_step;
    item.fetch   = (seq_step == 2'd0);
    item.high    = !closing && seq_step[1];
    item.center  = closing && seq_step[0];
    item.neg     = closing ? !seq_step[0] : seq_step[0];
    item.first   = seq_first;
    item.last    = seq_last;
    item.odd     = tap[0];
    item.addr    = {offset_u[0], tap[7:1]};
  end

  // ---------------------------------------------------------------------------
  // Oscillator phases
  // ---------------------------------------------------------------------------

  phase_t [CARRIERS-1:0]                phase_q;
  phase_t [CARRIERS-1:0]                phase_sum;
  logic   [CARRIERS-1:0][PHASE_LOW_W:0] phase_low_sum;
  logic   [CARRIERS-1:0][  INDEX_W-1:0] offset_high;
  logic                                 phase_step;

  assign phase_step = seq_valid && !seq_step[0];

  // The offset is sign-extended by one bit to the phase width
  always_comb begin
    for (int k = 0; k < CARRIERS; k++) begin
      offset_high[k]     = {offset[k][OFFSET_W-1], offset[k][OFFSET_W-1:PHASE_LOW_W]};
      phase_low_sum[k]   = {1'b0, phase_q[k].low} + {1'b0, offset[k][PHASE_LOW_W-1:0]};
      phase_sum[k].high  = phase_q[k].high + offset_high[k] + INDEX_W'(phase_q[k].carry);
      phase_sum[k].carry = phase_low_sum[k][PHASE_LOW_W];
      phase_sum[k].low   = phase_low_sum[k][PHASE_LOW_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < CARRIERS; k++) begin
      if (pass_init) begin
        phase_q[k] <= '{high: '0, carry: 1'b0, low: PHASE_START};
      end else if (phase_step && seq_carrier == CAR_W'(k)) begin
        phase_q[k] <= phase_sum[k];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pipeline control
  // ---------------------------------------------------------------------------

  item_t s1_q;
  item_t s2_q;
  item_t s3_q;
  item_t s4_q;
  item_t s5_q;
  item_t s6_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // The last stage needs only the slot and the write fields
  item_t s7_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_q <= '0;
      s2_q <= '0;
      s3_q <= '0;
      s4_q <= '0;
      s5_q <= '0;
      s6_q <= '0;
      s7_q <= '0;
    end else if (flush) begin
      s1_q <= '0;
      s2_q <= '0;
      s3_q <= '0;
      s4_q <= '0;
      s5_q <= '0;
      s6_q <= '0;
      s7_q <= '0;
    end else begin
      s1_q <= item;
      s2_q <= s1_q;
      s3_q <= s2_q;
      s4_q <= s3_q;
      s5_q <= s4_q;
      s6_q <= s5_q;
      s7_q <= s6_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: table addresses and prototype word
  // ---------------------------------------------------------------------------

  // The prototype port may serve a register access right after the fetch, so
  // the word is captured in the cycle it appears.
  logic [INDEX_W-1:0] s1_high;
  logic               s1_carry;
  logic [INDEX_W-1:0] index;
  logic [   FOLD_W:0] sin_fold_q;
  logic [   FOLD_W:0] cos_fold_q;
  logic [       31:0] word_q;

  assign s1_high  = phase_q[s1_q.carrier].high;
  assign s1_carry = phase_q[s1_q.carrier].carry;
  assign index    = s1_q.center ? '0 : s1_high + INDEX_W'(s1_carry);

  always_ff @(posedge clk) begin
    sin_fold_q <= fold(index);
    cos_fold_q <= fold(index + INDEX_W'(NCO_QUARTER));
    if (s1_q.valid && s1_q.fetch) begin
      word_q <= proto_rdata;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: operands and oscillator lookup
  // ---------------------------------------------------------------------------

  logic signed [     P_W-1:0] p_q;
  logic        [WEIGHT_W-1:0] w_q;
  logic signed [  TRIG_W-1:0] cos2_q;
  logic signed [  TRIG_W-1:0] sin2_q;

  always_ff @(posedge clk) begin
    if (s2_q.center) begin
      p_q <= P_CENTER;
    end else if (s2_q.high) begin
      p_q <= P_W'(signed'(word_q[31:16]));
    end else begin
      p_q <= P_W'(signed'(word_q[15:0]));
    end
    w_q    <= weight[s2_q.carrier];
    cos2_q <= lookup(cos_fold_q, 1'b0);
    sin2_q <= lookup(sin_fold_q, s2_q.neg);
  end

  // ---------------------------------------------------------------------------
  // Stages 3 to 5: weighted prototype and rotation
  // ---------------------------------------------------------------------------

  logic signed [PRODUCT_W-1:0] a_q;
  logic signed [      B_W-1:0] b_q;
  logic signed [   TRIG_W-1:0] cos3_q;
  logic signed [   TRIG_W-1:0] sin3_q;
  logic signed [   TRIG_W-1:0] cos4_q;
  logic signed [   TRIG_W-1:0] sin4_q;
  logic signed [   TERM_W-1:0] re_q;
  logic signed [   TERM_W-1:0] im_q;

  always_ff @(posedge clk) begin
    a_q    <= PRODUCT_W'(signed'({1'b0, w_q})) * PRODUCT_W'(p_q);
    cos3_q <= cos2_q;
    sin3_q <= sin2_q;

    b_q    <= B_W'(a_q >>> 15) + B_W'(a_q[14]);
    cos4_q <= cos3_q;
    sin4_q <= sin3_q;

    re_q   <= TERM_W'(b_q) * TERM_W'(cos4_q);
    im_q   <= TERM_W'(b_q) * TERM_W'(sin4_q);
  end

  // ---------------------------------------------------------------------------
  // Stage 6: exact sums over carriers
  // ---------------------------------------------------------------------------

  function automatic acc_t acc_add(acc_t base, logic signed [TERM_W-1:0] term);
    logic [ACC_LOW_W:0] low_sum;
    acc_t               sum;

    low_sum   = {1'b0, base.low} + {1'b0, term[ACC_LOW_W-1:0]};
    sum.high  = base.high + ACC_HIGH_W'(term >>> ACC_LOW_W) + ACC_HIGH_W'(base.carry);
    sum.carry = low_sum[ACC_LOW_W];
    sum.low   = low_sum[ACC_LOW_W-1:0];
    return sum;
  endfunction

  acc_t acc_i_q[SLOTS];
  acc_t acc_q_q[SLOTS];

  always_ff @(posedge clk) begin
    if (s6_q.valid) begin
      acc_i_q[s6_q.slot] <= acc_add(s6_q.first ? '0 : acc_i_q[s6_q.slot], re_q);
      acc_q_q[s6_q.slot] <= acc_add(s6_q.first ? '0 : acc_q_q[s6_q.slot], im_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Stages 7 and 8: rounding, saturation and write
  // ---------------------------------------------------------------------------

  // The high half with its carry is the sum shifted right by the low width
  function automatic logic signed [ROUND_W-1:0] round_tap(acc_t sum);
    logic signed [ACC_HIGH_W-1:0] high;
    high = sum.high + ACC_HIGH_W'(sum.carry);
    return ROUND_W'(high) + ROUND_W'(sum.low[ACC_LOW_W-1]);
  endfunction

  function automatic logic signed [COEF_W-1:0] sat16(logic signed [ROUND_W-1:0] value);
    if (value > ROUND_W'(32767)) begin
      return COEF_W'(32767);
    end else if (value < -ROUND_W'(32768)) begin
      return COEF_W'(-32768);
    end
    return COEF_W'(value);
  endfunction

  logic signed [     ROUND_W-1:0] round_i_q;
  logic signed [     ROUND_W-1:0] round_q_q;
  logic                           write_q;
  logic                           s8_odd;
  logic        [PULSE_ADDR_W-1:0] s8_addr;
  logic                           s8_center;

  always_ff @(posedge clk) begin
    round_i_q <= round_tap(acc_i_q[s7_q.slot]);
    round_q_q <= round_tap(acc_q_q[s7_q.slot]);
    s8_odd    <= s7_q.odd;
    s8_addr   <= s7_q.addr;
    s8_center <= s7_q.center;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q  <= 1'b0;
      pulse_wr <= '0;
      center_i <= '0;
      center_q <= '0;
    end else begin
      write_q <= s7_q.valid && s7_q.last && !flush;

      pulse_wr.valid <= write_q && !flush;
      if (write_q) begin
        pulse_wr.bank <= pass_bank;
        pulse_wr.odd  <= s8_odd;
        pulse_wr.addr <= s8_addr;
        pulse_wr.p_i  <= sat16(round_i_q);
        pulse_wr.p_q  <= sat16(round_q_q);
        if (s8_center) begin
          center_i <= sat16(round_i_q);
          center_q <= sat16(round_q_q);
        end
      end
    end
  end

  assign busy = s1_q.valid || s2_q.valid || s3_q.valid || s4_q.valid || s5_q.valid || s6_q.valid
             || s7_q.valid || write_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_closing_slots :
  assert property (@(posedge clk) disable iff (!rst_n) s1_q.valid && s1_q.center |-> s1_q.slot == 2'd1);

  a_write_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    pulse_wr.valid |-> !(pulse_wr.odd && pulse_wr.addr[6:0] == 7'd127));

  a_center_real :
  assert property (@(posedge clk) disable iff (!rst_n) pulse_wr.valid && $past(
      s8_center
  ) |-> pulse_wr.p_q == '0);
`endif

endmodule
