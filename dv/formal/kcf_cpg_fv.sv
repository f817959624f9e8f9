// =============================================================================
// kcf_cpg_fv.sv
// Formal harness of the generator bank
// =============================================================================

module kcf_cpg_fv #(
    parameter int unsigned GENERATORS  = kcf_pkg::KCF_CFG.generators,
    parameter int unsigned PULSE_BEATS = kcf_pkg::KCF_CFG.pulse_beats
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   en,
    input kcf_pkg::kcf_start_t    start_in,
    input kcf_pkg::kcf_pulse_wr_t pulse_wr
);

  import kcf_pkg::*;

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------

  // The build's configuration, with the generator count and pulse length
  // open to a reduced proof
  localparam kcf_cfg_t CFG = '{
      lanes: KCF_CFG.lanes,
      carriers: KCF_CFG.carriers,
      iterations: KCF_CFG.iterations,
      generators: GENERATORS,
      pulse_beats: PULSE_BEATS,
      slots: KCF_CFG.slots
  };

  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned GENS = CFG.generators;
  localparam int unsigned BUSY_BEATS = gen_busy_beats(CFG);
  localparam int unsigned SINCE_W = $clog2(BUSY_BEATS);

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------

  // Starts come from a register that moves on the enable, like the last stage
  // of the correction pipeline.
  kcf_start_t start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start <= '0;
    end else if (en) begin
      start <= start_in;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */  // the sums are not part of the proof
  logic signed [LANES-1:0][PSUM_W-1:0] psum_i;
  logic signed [LANES-1:0][PSUM_W-1:0] psum_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [ GENS-1:0]             gen_busy;

  kcf_cpg #(
      .CFG(CFG)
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
  // Reset in the first cycle
  // ---------------------------------------------------------------------------

  // The only initial value in the proof, so every other register starts from
  // any value and is set by the reset in the first cycle
  /* verilator lint_off PROCASSINIT */
  logic started = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // The cover runs hold the reset released and the enable high after the
  // first cycle, because their long traces take minutes with both inputs free.
  // This only removes traces, and the proofs leave both inputs free.
`ifdef KCF_COVER_STEADY
  always_comb begin
    if (started) begin
      assume (rst_n);
      assume (en);
    end
  end
`endif

  // ---------------------------------------------------------------------------
  // Reservations seen from the starts
  // ---------------------------------------------------------------------------

  logic [GENS-1:0][SINCE_W-1:0] since_start;
  logic [GENS-1:0]              start_bank;
  logic [GENS-1:0]              running;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int g = 0; g < GENS; g++) begin
        since_start[g] <= SINCE_W'(BUSY_BEATS - 1);
      end
      start_bank <= '0;
    end else if (en) begin
      for (int g = 0; g < GENS; g++) begin
        if (start.valid && start.gen == GEN_IDX_W'(g)) begin
          since_start[g] <= '0;
          start_bank[g]  <= start.bank;
        end else if (since_start[g] < SINCE_W'(BUSY_BEATS - 1)) begin
          since_start[g] <= since_start[g] + SINCE_W'(1);
        end
      end
    end
  end

  always_comb begin
    for (int g = 0; g < GENS; g++) begin
      running[g] = since_start[g] < SINCE_W'(BUSY_BEATS - 1);
    end
  end

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------

  // The allocator spaces the starts of one generator by the busy length, and
  // a bank is written only while no reservation holds it. A reservation holds
  // its bank from its assignment, well ahead of the start, to past the last
  // tap, so a write meets no running pulse and no start in flight.
  always_comb begin
    if (start_in.valid) begin
      assume (32'(start_in.gen) < GENS);
      if (LANES == 1) begin
        assume (!start_in.pos[1]);
      end
    end

    if (start.valid) begin
      assume (!running[start.gen]);
    end

    if (pulse_wr.valid) begin
      assume (!(start_in.valid && start_in.bank == pulse_wr.bank));
      assume (!(start.valid && start.bank == pulse_wr.bank));
      for (int g = 0; g < GENS; g++) begin
        assume (!(running[g] && start_bank[g] == pulse_wr.bank));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Induction lemmas
  // ---------------------------------------------------------------------------

  /* verilator lint_off SYNCASYNCNET */  // reset also disables the lemmas

  // The lemmas tie each generator's beat counter and bank to the checker's
  // count from its start. Every lemma is proved as well.
  if (GENS < 2 ** GEN_IDX_W) begin : g_index_lemma
    l_start_index :
    assert property (@(posedge clk) disable iff (!rst_n) !start.valid || 32'(start.gen) < GENS);
  end

  for (genvar g = 0; g < GENS; g++) begin : g_gen_lemma
    l_gen_busy :
    assert property (@(posedge clk) disable iff (!rst_n) gen_busy[g] == running[g]);

    l_since :
    assert property (@(posedge clk) disable iff (!rst_n)
      u_cpg.g_gen[g].u_gen.u_gen_props.run_since == since_start[g]
        && u_cpg.g_gen[g].u_gen.u_gen_props.run_bank == start_bank[g]);

    l_since_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      since_start[g] <= SINCE_W'(BUSY_BEATS - 1));

    l_beat :
    assert property (@(posedge clk) disable iff (!rst_n)
      !u_cpg.g_gen[g].u_gen.busy
        || (32'(u_cpg.g_gen[g].u_gen.beat_q) == 32'(since_start[g]) + 1
         && u_cpg.g_gen[g].u_gen.bank_q == start_bank[g]));
  end

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------

  logic [GENS-1:0] busy_before;
  logic [GENS-1:0] restart_at_end;
  logic [GENS-1:0] write_beside_pulse;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_before <= '0;
    end else if (en) begin
      busy_before <= gen_busy;
    end
  end

  for (genvar g = 0; g < GENS; g++) begin : g_gen_cover
    assign restart_at_end[g] = u_cpg.g_gen[g].u_gen.start_hit && busy_before[g];
    assign write_beside_pulse[g] = gen_busy[g] && u_cpg.g_gen[g].u_gen.pulse_wr.valid;
  end

  c_start :
  cover property (@(posedge clk) disable iff (!rst_n) en && start.valid);

  c_restart_at_end :
  cover property (@(posedge clk) disable iff (!rst_n) en && restart_at_end != '0);

  c_write_beside_pulse :
  cover property (@(posedge clk) disable iff (!rst_n) write_beside_pulse != '0);

  c_all_busy :
  cover property (@(posedge clk) disable iff (!rst_n) &gen_busy);

  /* verilator lint_on SYNCASYNCNET */

endmodule
