// =============================================================================
// kcf_cpg_gen.sv
// One pulse generator with its pulse memories
// =============================================================================

module kcf_cpg_gen #(
    parameter kcf_pkg::kcf_cfg_t CFG        = kcf_pkg::KCF_CFG,
    parameter int unsigned       INDEX      = 0,
    parameter type               start_t    = kcf_pkg::kcf_start_t,
    parameter type               pulse_wr_t = kcf_pkg::kcf_pulse_wr_t
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic                                                en,
    /* verilator lint_off UNUSEDSIGNAL */  // the window tag of a start is not needed here
    input  start_t                                              start,
    /* verilator lint_on UNUSEDSIGNAL */
    input  pulse_wr_t                                           pulse_wr,
    output logic signed [CFG.lanes-1:0][kcf_pkg::GEN_SUM_W-1:0] g_i,
    output logic signed [CFG.lanes-1:0][kcf_pkg::GEN_SUM_W-1:0] g_q,
    output logic                                                busy
);

  import kcf_pkg::*;

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------

  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned LAST_BEAT = gen_busy_beats(CFG) - 1;
  localparam int unsigned BEAT_W = $clog2(LAST_BEAT + 1);
  localparam int unsigned TAP_ADDR_W = PULSE_ADDR_W - 1;
  localparam int unsigned PHASE_TAPS = 2 ** TAP_ADDR_W;
  localparam int unsigned WORD_W = 2 * COEF_W;
  localparam int unsigned PROD_W = COEF_W + CORR_W;
  localparam int unsigned SUM_W = PROD_W + 1;
  localparam int unsigned ROUND_SHIFT = SUM_W - GEN_SUM_W;

  if (ROUND_SHIFT != 13) begin : g_round_check
    $error("generator output must drop exactly 13 bits");
  end

  if (LANES != 1 && LANES != 2) begin : g_lane_check
    $error("one or two lanes per beat");
  end

  // ---------------------------------------------------------------------------
  // Pulse state
  // ---------------------------------------------------------------------------

  logic                     start_hit;
  logic        [BEAT_W-1:0] beat_q;
  logic                     lane_q;
  logic                     phase_q;
  logic                     bank_q;
  logic signed [CORR_W-1:0] c_start_i;
  logic signed [CORR_W-1:0] c_start_q;

  assign start_hit = start.valid && (start.gen == GEN_IDX_W'(INDEX));

  // Beat 0 is read on the start beat itself, so the counter resumes at 1
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy    <= 1'b0;
      beat_q  <= '0;
      lane_q  <= 1'b0;
      phase_q <= 1'b0;
      bank_q  <= 1'b0;
    end else if (en) begin
      if (start_hit) begin
        busy    <= 1'b1;
        beat_q  <= BEAT_W'(1);
        lane_q  <= start.pos[1];
        phase_q <= start.pos[0];
        bank_q  <= start.bank;
      end else if (busy) begin
        busy   <= (beat_q != BEAT_W'(LAST_BEAT));
        beat_q <= beat_q + BEAT_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (en && start_hit) begin
      c_start_i <= start.c_i;
      c_start_q <= start.c_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Tap addressing
  // ---------------------------------------------------------------------------

  logic                                read_active;
  logic [BEAT_W-1:0]                   read_beat;
  logic                                read_lane;
  logic                                read_phase;
  logic                                read_bank;
  logic [       1:0]                   mem_read;
  logic [       1:0][PULSE_ADDR_W-1:0] mem_addr;
  logic [ LANES-1:0]                   lane_odd;
  logic [ LANES-1:0]                   lane_ok;

  always_comb begin
    read_active = start_hit || busy;
    read_beat   = start_hit ? '0 : beat_q;
    read_lane   = start_hit ? start.pos[1] : lane_q;
    read_phase  = start_hit ? start.pos[0] : phase_q;
    read_bank   = start_hit ? start.bank : bank_q;
  end

  if (LANES == 2) begin : g_addr_two
    // Lane k of beat n carries tap 2n-1-l+k. The even tap is word n-l and the
    // odd tap word n-1 of the phase. Words outside 0 to 127 are zero taps, and
    // so is odd word 127, which is never written.
    logic [BEAT_W:0] even_word;
    logic [BEAT_W:0] odd_word;
    logic            even_ok;
    logic            odd_ok;

    always_comb begin
      even_word = {1'b0, read_beat} - (BEAT_W + 1)'(read_lane);
      odd_word  = {1'b0, read_beat} - (BEAT_W + 1)'(1);
      even_ok   = (read_beat >= BEAT_W'(read_lane)) && (even_word < (BEAT_W + 1)'(PHASE_TAPS));
      odd_ok    = (read_beat != '0) && (odd_word < (BEAT_W + 1)'(PHASE_TAPS - 1));

      mem_read    = {odd_ok, even_ok};
      mem_addr[0] = {read_phase, even_word[TAP_ADDR_W-1:0]};
      mem_addr[1] = {read_phase, odd_word[TAP_ADDR_W-1:0]};

      for (int lane = 0; lane < LANES; lane++) begin
        lane_odd[lane] = (read_lane == lane[0]);
        lane_ok[lane]  = lane_odd[lane] ? odd_ok : even_ok;
      end
    end
  end else begin : g_addr_one
    // Beat n carries tap n, from the memory of its parity
    always_comb begin
      mem_read[0] = !read_beat[0];
      mem_read[1] = read_beat[0];
      mem_addr[0] = {read_phase, read_beat[TAP_ADDR_W:1]};
      mem_addr[1] = {read_phase, read_beat[TAP_ADDR_W:1]};
      lane_odd[0] = read_beat[0];
      lane_ok[0]  = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Pulse memories
  // ---------------------------------------------------------------------------

  // Writes come from the control path and do not wait for en. The writer
  // only targets a bank that no reservation holds, so reads never meet them.
  logic [1:0][1:0][WORD_W-1:0] rdata;

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    for (genvar parity = 0; parity < 2; parity++) begin : g_parity
      logic                    write_hit;
      logic                    read_hit;
      logic [PULSE_ADDR_W-1:0] addr;

      always_comb begin
        write_hit = pulse_wr.valid && (pulse_wr.bank == bank[0]) && (pulse_wr.odd == parity[0]);
        read_hit  = en && read_active && (read_bank == bank[0]) && mem_read[parity];
        addr      = write_hit ? pulse_wr.addr : mem_addr[parity];
      end

      kcf_ram_1p #(
          .DEPTH(2 ** PULSE_ADDR_W),
          .WIDTH(WORD_W)
      ) u_ram (
          .clk  (clk),
          .en   (write_hit || read_hit),
          .we   (write_hit),
          .addr (addr),
          .wdata({pulse_wr.p_q, pulse_wr.p_i}),
          .rdata(rdata[bank][parity])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Read tracking
  // ---------------------------------------------------------------------------

  logic [LANES-1:0] read_ok_q;
  logic [LANES-1:0] read_odd_q;
  logic             read_bank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ok_q   <= '0;
      read_odd_q  <= '0;
      read_bank_q <= 1'b0;
    end else if (en) begin
      read_ok_q   <= read_active ? lane_ok : '0;
      read_odd_q  <= lane_odd;
      read_bank_q <= read_bank;
    end
  end

  // ---------------------------------------------------------------------------
  // Coefficient register
  // ---------------------------------------------------------------------------

  logic signed [ LANES-1:0][COEF_W-1:0] coef_i;
  logic signed [ LANES-1:0][COEF_W-1:0] coef_q;
  logic        [ LANES-1:0]             coef_ok;
  logic signed [CORR_W-1:0]             c_i;
  logic signed [CORR_W-1:0]             c_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coef_ok <= '0;
    end else if (en) begin
      coef_ok <= read_ok_q;
    end
  end

  // The correction trails the start register by one beat, so the last beat of
  // a pulse still meets its own correction when a new start follows at once.
  always_ff @(posedge clk) begin
    if (en) begin
      for (int lane = 0; lane < LANES; lane++) begin
        {coef_q[lane], coef_i[lane]} <= rdata[read_bank_q][read_odd_q[lane]];
      end
      c_i <= c_start_i;
      c_q <= c_start_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Complex multiply and rounding
  // ---------------------------------------------------------------------------

  logic signed [LANES-1:0][PROD_W-1:0] prod_ii;
  logic signed [LANES-1:0][PROD_W-1:0] prod_qq;
  logic signed [LANES-1:0][PROD_W-1:0] prod_iq;
  logic signed [LANES-1:0][PROD_W-1:0] prod_qi;
  logic        [LANES-1:0]             prod_ok;
  logic signed [LANES-1:0][ SUM_W-1:0] sum_i;
  logic signed [LANES-1:0][ SUM_W-1:0] sum_q;
  logic        [LANES-1:0]             sum_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prod_ok <= '0;
      sum_ok  <= '0;
    end else if (en) begin
      prod_ok <= coef_ok;
      sum_ok  <= prod_ok;
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      for (int lane = 0; lane < LANES; lane++) begin
        prod_ii[lane] <= $signed(coef_i[lane]) * c_i;
        prod_qq[lane] <= $signed(coef_q[lane]) * c_q;
        prod_iq[lane] <= $signed(coef_i[lane]) * c_q;
        prod_qi[lane] <= $signed(coef_q[lane]) * c_i;

        sum_i[lane]   <= SUM_W'($signed(prod_ii[lane])) - SUM_W'($signed(prod_qq[lane]));
        sum_q[lane]   <= SUM_W'($signed(prod_iq[lane])) + SUM_W'($signed(prod_qi[lane]));
      end
    end
  end

  // Rounding by half an output LSB is the carry from the highest dropped bit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      g_i <= '0;
      g_q <= '0;
    end else if (en) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (sum_ok[lane]) begin
          g_i[lane] <= sum_i[lane][SUM_W-1:ROUND_SHIFT] + GEN_SUM_W'(sum_i[lane][ROUND_SHIFT-1]);
          g_q[lane] <= sum_q[lane][SUM_W-1:ROUND_SHIFT] + GEN_SUM_W'(sum_q[lane][ROUND_SHIFT-1]);
        end else begin
          g_i[lane] <= '0;
          g_q[lane] <= '0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // reset also disables the assertions

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) en && start_hit |-> !busy);

  a_bank_kept :
  assert property (@(posedge clk) disable iff (!rst_n) busy && !start_hit |=> $stable(bank_q));

  a_write_busy_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    pulse_wr.valid && busy |-> pulse_wr.bank != bank_q);

  a_write_pending_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    pulse_wr.valid && read_ok_q != '0 |-> pulse_wr.bank != read_bank_q);

  a_write_start_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    pulse_wr.valid && en && start_hit |-> pulse_wr.bank != start.bank);

  if (LANES == 1) begin : g_lane_assert
    a_one_lane :
    assert property (@(posedge clk) disable iff (!rst_n) en && read_active |-> !read_lane);
  end

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
